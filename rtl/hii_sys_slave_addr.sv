// System slave address channel: burst register and the address of every beat.
`include "hii_assert.svh"

module hii_sys_slave_addr
  import hii_pkg::*;
  import hii_axi_pkg::*;
  import hii_sys_slave_pkg::*;
#(
    parameter int unsigned CORES      = 1,
    parameter int unsigned ITCM_WORDS = 8192,  // 32-bit words
    parameter int unsigned DTCM_WORDS = 32768  // 16-bit words
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // AXI address channel
    input  hii_axi_pkg::axi_id_t            ax_id_i,
    input  logic                     [31:0] ax_addr_i,
    input  logic                     [ 7:0] ax_len_i,
    input  logic                     [ 2:0] ax_size_i,
    input  logic                     [ 1:0] ax_burst_i,
    input  logic                            ax_valid_i,
    output logic                            ax_ready_o,
    // beats in order
    output logic                            beat_valid_o,
    output hii_sys_slave_pkg::beat_t        beat_o,
    input  logic                            beat_take_i
);

  localparam int unsigned ItcmBits = $clog2(ITCM_WORDS * 4);
  localparam int unsigned DtcmBits = $clog2(DTCM_WORDS * 2);
  localparam int unsigned MmrBits = $clog2(SlvMmrBytes);
  localparam int unsigned WrapBits = 6;  // 16 beats of 4 bytes
  localparam logic [2:0] MaxSize = 3'd2;
  localparam int unsigned CoreRegBytes = 2 * (int'(MmrUnitBase) - int'(MmrBase));

  typedef struct packed {
    axi_id_t     id;
    logic [31:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
  } ax_t;

  typedef struct packed {
    beat_kind_e kind;
    logic       core;
  } target_t;

  // Every target is at least as large as the register window. Core 1's ranges exist only in
  // the cluster build.
  function automatic target_t target_of(logic [31:MmrBits] page);
    if (page[31:ItcmBits] == SlvItcmBase[31:ItcmBits]) begin
      return '{kind: BeatItcm, core: 1'b0};
    end
    if (CORES > 1 && page[31:ItcmBits] == SlvItcm1Base[31:ItcmBits]) begin
      return '{kind: BeatItcm, core: 1'b1};
    end
    if (page[31:DtcmBits] == SlvDtcmBase[31:DtcmBits]) begin
      return '{kind: BeatDtcm, core: 1'b0};
    end
    if (page == SlvMmrBase[31:MmrBits]) begin
      return '{kind: BeatMmr, core: 1'b0};
    end
    if (CORES > 1 && page == SlvMmr1Base[31:MmrBits]) begin
      return '{kind: BeatMmr, core: 1'b1};
    end
    return '{kind: BeatDecErr, core: 1'b0};
  endfunction

  // ---------------------------------------------------------------------------
  // PENDING REQUEST
  // ---------------------------------------------------------------------------
  // A request goes straight into the burst register when that is free and waits in the
  // pending register otherwise. Ready is registered and falls while a request waits.
  logic pend_valid_q, pend_valid_d;
  logic ready_q;
  logic ax_take;
  logic load;
  ax_t  ax_in;
  ax_t  pend_q;
  ax_t  next_req;  // request the burst register loads

  assign ax_ready_o = ready_q;
  assign ax_take = ax_valid_i && ready_q;
  assign ax_in = '{
          id: ax_id_i,
          addr: ax_addr_i,
          len: ax_len_i,
          size: ax_size_i,
          burst: ax_burst_i
      };
  assign next_req = pend_valid_q ? pend_q : ax_in;

  always_comb begin
    pend_valid_d = pend_valid_q;
    if (load) begin
      pend_valid_d = 1'b0;
    end else if (ax_take) begin
      pend_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      pend_valid_q <= pend_valid_d;
      ready_q      <= !pend_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ax_take) begin
      pend_q <= ax_in;
    end
  end

  // ---------------------------------------------------------------------------
  // BURST CHECK
  // ---------------------------------------------------------------------------
  // A burst of a size or shape the slave does not serve answers SLVERR on every beat,
  // unless its first address is unmapped.
  logic                   next_wrap_len;
  logic                   next_aligned;
  logic                   next_bad_shape;
  logic    [WrapBits-1:0] next_wrap_mask;
  target_t                next_target;

  always_comb begin
    logic [1:0] size;
    size = next_req.size[1:0];
    next_wrap_len = next_req.len == 8'd1 || next_req.len == 8'd3 || next_req.len == 8'd7 ||
        next_req.len == 8'd15;
    next_aligned = !(next_req.addr[0] && size != 2'd0) && !(next_req.addr[1] && size == 2'd2);
    next_wrap_mask = {next_req.len[3:0], 2'b11} >> (MaxSize[1:0] - size);
    next_bad_shape = next_req.size > MaxSize || next_req.burst == 2'b11 ||
        (next_req.burst == BurstWrap && !(next_wrap_len && next_aligned));
    next_target = target_of(next_req.addr[31:MmrBits]);
    if (next_bad_shape && next_target.kind != BeatDecErr) begin
      next_target.kind = BeatSlvErr;
    end
  end

  // ---------------------------------------------------------------------------
  // BEAT SEQUENCE
  // ---------------------------------------------------------------------------
  logic                      active_q;
  logic                      first_q;
  axi_id_t                   id_q;
  logic       [        31:0] addr_q;
  logic       [         7:0] left_q;  // beats after the current one
  logic       [         2:0] size_q;
  logic       [         1:0] burst_q;
  logic       [WrapBits-1:0] wrap_mask_q;
  target_t                   target_q;
  logic                      last_beat;
  logic       [        31:0] next_addr;
  beat_kind_e                beat_kind;

  assign last_beat = left_q == 8'd0;
  assign load = (pend_valid_q || ax_take) && (!active_q || (beat_take_i && last_beat));

  // INCR steps from the aligned address, WRAP stays inside its total size
  always_comb begin
    logic [31:0] step;
    logic [31:0] incr;
    step = 32'd1 << size_q[1:0];
    incr = (addr_q & ~(step - 32'd1)) + step;
    unique case (burst_q)
      BurstFixed: next_addr = addr_q;
      BurstWrap: begin
        next_addr = addr_q;
        next_addr[WrapBits-1:0] = (addr_q[WrapBits-1:0] & ~wrap_mask_q) |
            (incr[WrapBits-1:0] & wrap_mask_q);
      end
      default: next_addr = incr;
    endcase
  end

  // A beat outside the first beat's target answers DECERR, and the core registers SLVERR
  always_comb begin
    beat_kind = target_q.kind;
    if (target_q.kind == BeatItcm || target_q.kind == BeatDtcm || target_q.kind == BeatMmr) begin
      if (target_of(addr_q[31:MmrBits]) != target_q) begin
        beat_kind = BeatDecErr;
      end else if (target_q.kind == BeatMmr && 32'(addr_q[MmrBits-1:0]) < CoreRegBytes) begin
        beat_kind = BeatSlvErr;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (load) begin
      active_q <= 1'b1;
    end else if (beat_take_i && last_beat) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      first_q     <= 1'b1;
      id_q        <= next_req.id;
      addr_q      <= next_req.addr;
      left_q      <= next_req.len;
      size_q      <= next_req.size;
      burst_q     <= next_req.burst;
      wrap_mask_q <= next_wrap_mask;
      target_q    <= next_target;
    end else if (beat_take_i) begin
      first_q <= 1'b0;
      addr_q  <= next_addr;
      left_q  <= left_q - 8'd1;
    end
  end

  assign beat_valid_o = active_q;

  always_comb begin
    beat_o = '0;
    unique case (target_q.kind)
      BeatItcm: beat_o.word = 24'(addr_q[ItcmBits-1:2]);
      BeatDtcm: beat_o.word = 24'({addr_q[DtcmBits-1:2], 1'b0});
      BeatMmr:  beat_o.word = 24'(MmrBase) | 24'({addr_q[MmrBits-1:2], 1'b0});
      default:  beat_o.word = '0;
    endcase
    beat_o.id    = id_q;
    beat_o.addr  = addr_q;
    beat_o.size  = size_q;
    beat_o.kind  = beat_kind;
    beat_o.core  = target_q.core;
    beat_o.first = first_q;
    beat_o.last  = last_beat;
  end

  // ---------------------------------------------------------------------------
  // INVARIANTS
  // ---------------------------------------------------------------------------
  `HII_ASSERT_INIT(TargetsCoverWindow_A, ItcmBits >= MmrBits && DtcmBits >= MmrBits)
  `HII_ASSERT_INIT(DtcmAligned_A, SlvDtcmBase[DtcmBits-1:0] == '0)
  `HII_ASSERT_INIT(MmrAligned_A, SlvMmrBase[MmrBits-1:0] == '0)
  `HII_ASSERT_INIT(Itcm1Aligned_A, SlvItcm1Base[ItcmBits-1:0] == '0)
  `HII_ASSERT_INIT(Mmr1Aligned_A, SlvMmr1Base[MmrBits-1:0] == '0)
  `HII_ASSERT_INIT(CoresRange_A, CORES >= 1 && CORES <= MaxCores)
  `HII_ASSERT(TakeOnlyValid_A, beat_take_i |-> active_q, clk_i, rst_ni)
  `HII_ASSERT(ReadyWhileFree_A, ready_q |-> !pend_valid_q, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(ReadyKnown_A, ax_ready_o, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(BeatKnown_A, beat_valid_o, clk_i, rst_ni)
  `HII_COVER(BurstFixed_C, ax_take && ax_burst_i == BurstFixed && ax_len_i != 8'd0, clk_i, rst_ni)
  `HII_COVER(BurstIncr_C, ax_take && ax_burst_i == BurstIncr && ax_len_i == 8'd255, clk_i, rst_ni)
  `HII_COVER(BurstWrap_C, ax_take && ax_burst_i == BurstWrap && ax_len_i == 8'd15, clk_i, rst_ni)
  `HII_COVER(BadShape_C, load && next_target.kind == BeatSlvErr, clk_i, rst_ni)
  `HII_COVER(LeavesTarget_C, beat_take_i && beat_kind == BeatDecErr && target_q.kind != BeatDecErr,
             clk_i, rst_ni)

endmodule
