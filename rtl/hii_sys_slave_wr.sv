// System slave write channel: write-data buffer, beat requests and burst responses.
`include "hii_assert.svh"

module hii_sys_slave_wr
  import hii_pkg::*;
  import hii_axi_pkg::*;
  import hii_sys_slave_pkg::*;
#(
    parameter int unsigned CORES = 1
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // beats
    input  logic                                   beat_valid_i,
    input  hii_sys_slave_pkg::beat_t               beat_i,
    output logic                                   beat_take_o,
    // AXI write data
    input  logic                         [   31:0] w_data_i,
    input  logic                         [    3:0] w_strb_i,
    input  logic                                   w_valid_i,
    output logic                                   w_ready_o,
    // downstream
    output hii_sys_slave_pkg::chan_req_t           req_o,
    input  logic                                   req_ready_i,
    input  hii_sys_slave_pkg::chan_rsp_t [CORES:0] tcm_rsp_i,
    // AXI write response
    output hii_axi_pkg::axi_id_t                   b_id_o,
    output logic                         [    1:0] b_resp_o,
    output logic                                   b_valid_o,
    input  logic                                   b_ready_i
);

  localparam int unsigned DataDepth = 2;
  localparam int unsigned DataCountWidth = $clog2(DataDepth + 1);
  localparam int unsigned BurstWidth = $clog2(WriteBursts);
  localparam int unsigned CountWidth = 4;  // beats of a burst at a memory

  typedef logic [BurstWidth-1:0] burst_t;
  typedef logic [CountWidth-1:0] count_t;

  function automatic logic [1:0] worse(logic [1:0] resp_a, logic [1:0] resp_b);
    return resp_a > resp_b ? resp_a : resp_b;
  endfunction

  // ---------------------------------------------------------------------------
  // WRITE DATA BUFFER
  // ---------------------------------------------------------------------------
  logic [DataDepth-1:0][31:0] wbuf_data_q;
  logic [DataDepth-1:0][3:0] wbuf_strb_q;
  logic wbuf_push_ptr_q;
  logic wbuf_pop_ptr_q;
  logic [DataCountWidth-1:0] wbuf_count_q, wbuf_count_d;
  logic w_ready_q;
  logic w_push;
  logic [31:0] head_data;
  logic [3:0] head_strb;

  assign w_ready_o = w_ready_q;
  assign w_push    = w_valid_i && w_ready_q;
  assign head_data = wbuf_data_q[wbuf_pop_ptr_q];
  assign head_strb = wbuf_strb_q[wbuf_pop_ptr_q];

  always_comb begin
    wbuf_count_d = wbuf_count_q;
    if (w_push) begin
      wbuf_count_d = wbuf_count_d + 1'b1;
    end
    if (beat_take_o) begin
      wbuf_count_d = wbuf_count_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbuf_count_q    <= '0;
      wbuf_push_ptr_q <= 1'b0;
      wbuf_pop_ptr_q  <= 1'b0;
      w_ready_q       <= 1'b0;
    end else begin
      wbuf_count_q <= wbuf_count_d;
      w_ready_q    <= 32'(wbuf_count_d) < DataDepth;
      if (w_push) begin
        wbuf_push_ptr_q <= !wbuf_push_ptr_q;
      end
      if (beat_take_o) begin
        wbuf_pop_ptr_q <= !wbuf_pop_ptr_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_push) begin
      wbuf_data_q[wbuf_push_ptr_q] <= w_data_i;
      wbuf_strb_q[wbuf_push_ptr_q] <= w_strb_i;
    end
  end

  // ---------------------------------------------------------------------------
  // BEAT
  // ---------------------------------------------------------------------------
  // A single strobe on a DTCM or register half fails the whole beat, which writes nothing
  logic [WriteBursts-1:0] trk_busy_q;
  burst_t trk_alloc_q;
  logic req_free;
  logic beat_access;
  logic [1:0] beat_halves;
  logic [1:0] beat_split;
  port_e beat_port;
  axi_resp_e beat_resp;

  assign beat_halves = {&head_strb[3:2], &head_strb[1:0]};
  assign beat_split  = {|head_strb[3:2], |head_strb[1:0]} & ~beat_halves;

  always_comb begin
    beat_access = 1'b0;
    beat_port   = PortItcm;
    beat_resp   = RespOkay;
    unique case (beat_i.kind)
      BeatItcm: beat_access = head_strb != 4'h0;
      BeatDtcm, BeatMmr: begin
        beat_port = beat_i.kind == BeatDtcm ? PortDtcm : PortMmr;
        if (beat_split != 2'b00) begin
          beat_resp = RespSlverr;
        end else begin
          beat_access = beat_halves != 2'b00;
        end
      end
      BeatSlvErr: beat_resp = RespSlverr;
      default:    beat_resp = RespDecerr;
    endcase
  end

  assign beat_take_o = beat_valid_i && wbuf_count_q != '0 && req_free &&
      !(beat_i.first && trk_busy_q[trk_alloc_q]);

  // Strobes, not the address and size, select the bytes of a write
  logic unused_beat;

  assign unused_beat = ^{beat_i.addr, beat_i.size};

  // ---------------------------------------------------------------------------
  // REQUEST
  // ---------------------------------------------------------------------------
  logic          req_valid_q;
  port_e         req_port_q;
  logic          req_core_q;
  logic   [23:0] req_word_q;
  logic   [31:0] req_data_q;
  logic   [ 3:0] req_strb_q;
  logic   [ 1:0] req_halves_q;  // register halves still to write
  burst_t        req_burst_q;
  logic          req_half;
  logic          req_mmr_take;
  logic          req_done;

  assign req_half = !req_halves_q[0];
  assign req_mmr_take = req_valid_q && req_port_q == PortMmr && req_ready_i;
  assign req_done = req_valid_q && req_ready_i && (req_port_q != PortMmr || req_halves_q != 2'b11);
  assign req_free = !req_valid_q || req_done;

  always_comb begin
    req_o       = '0;
    req_o.valid = req_valid_q;
    req_o.port  = req_port_q;
    req_o.core  = req_core_q;
    req_o.write = 1'b1;
    req_o.addr  = req_word_q;
    req_o.wdata = req_data_q;
    req_o.strb  = req_strb_q;
    req_o.tag   = tag_t'(req_burst_q);
    if (req_port_q == PortMmr) begin
      req_o.addr[0]     = req_half;
      req_o.wdata[15:0] = req_half ? req_data_q[31:16] : req_data_q[15:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (req_free) begin
      req_valid_q <= beat_take_o && beat_access;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take_o) begin
      req_port_q   <= beat_port;
      req_core_q   <= beat_i.core;
      req_word_q   <= beat_i.word;
      req_data_q   <= head_data;
      req_strb_q   <= head_strb;
      req_halves_q <= beat_port == PortMmr ? beat_halves : 2'b01;
      req_burst_q  <= trk_alloc_q;
    end else if (req_mmr_take) begin
      req_halves_q <= 2'b10;
    end
  end

  // ---------------------------------------------------------------------------
  // BURSTS IN FLIGHT
  // ---------------------------------------------------------------------------
  // A burst is answered once its last beat is taken and every access has finished. Two
  // entries let the next burst issue while the previous one waits for its accesses.
  logic [WriteBursts-1:0] trk_busy_d;
  logic [WriteBursts-1:0] trk_issued_q, trk_issued_d;
  logic [WriteBursts-1:0][1:0] trk_resp_q, trk_resp_d;
  axi_id_t [WriteBursts-1:0] trk_id_q;
  count_t [WriteBursts-1:0] trk_count_q, trk_count_d;
  burst_t trk_b_q;
  logic   trk_done;
  logic   b_load;
  logic   b_valid_q;

  assign trk_done = trk_busy_q[trk_b_q] && trk_issued_q[trk_b_q] && trk_count_q[trk_b_q] == '0;
  assign b_load   = trk_done && (!b_valid_q || b_ready_i);

  always_comb begin
    trk_busy_d   = trk_busy_q;
    trk_issued_d = trk_issued_q;
    trk_resp_d   = trk_resp_q;
    trk_count_d  = trk_count_q;
    if (beat_take_o) begin
      if (beat_i.first) begin
        trk_busy_d[trk_alloc_q]   = 1'b1;
        trk_issued_d[trk_alloc_q] = 1'b0;
        trk_resp_d[trk_alloc_q]   = beat_resp;
      end else begin
        trk_resp_d[trk_alloc_q] = worse(trk_resp_q[trk_alloc_q], beat_resp);
      end
      if (beat_i.last) begin
        trk_issued_d[trk_alloc_q] = 1'b1;
      end
      if (beat_access) begin
        trk_count_d[trk_alloc_q] = trk_count_d[trk_alloc_q] + 1'b1;
      end
    end
    for (int unsigned port = 0; port <= CORES; port++) begin
      if (tcm_rsp_i[port].valid) begin
        trk_count_d[burst_t'(tcm_rsp_i[port].tag)] =
            trk_count_d[burst_t'(tcm_rsp_i[port].tag)] - 1'b1;
        if (tcm_rsp_i[port].error) begin
          trk_resp_d[burst_t'(tcm_rsp_i[port].tag)] =
              worse(trk_resp_d[burst_t'(tcm_rsp_i[port].tag)], RespSlverr);
        end
      end
    end
    if (req_mmr_take && req_done) begin
      trk_count_d[req_burst_q] = trk_count_d[req_burst_q] - 1'b1;
    end
    if (b_load) begin
      trk_busy_d[trk_b_q] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_busy_q   <= '0;
      trk_issued_q <= '0;
      trk_count_q  <= '0;
      trk_alloc_q  <= '0;
      trk_b_q      <= '0;
    end else begin
      trk_busy_q   <= trk_busy_d;
      trk_issued_q <= trk_issued_d;
      trk_count_q  <= trk_count_d;
      if (beat_take_o && beat_i.last) begin
        trk_alloc_q <= trk_alloc_q + 1'b1;
      end
      if (b_load) begin
        trk_b_q <= trk_b_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    trk_resp_q <= trk_resp_d;
    if (beat_take_o && beat_i.first) begin
      trk_id_q[trk_alloc_q] <= beat_i.id;
    end
  end

  // ---------------------------------------------------------------------------
  // B REGISTER
  // ---------------------------------------------------------------------------
  axi_id_t    b_id_q;
  logic [1:0] b_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (b_load) begin
      b_valid_q <= 1'b1;
    end else if (b_ready_i) begin
      b_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_load) begin
      b_id_q   <= trk_id_q[trk_b_q];
      b_resp_q <= trk_resp_q[trk_b_q];
    end
  end

  assign b_valid_o = b_valid_q;
  assign b_id_o    = b_id_q;
  assign b_resp_o  = b_resp_q;

  // ---------------------------------------------------------------------------
  // INVARIANTS
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port <= CORES; port++) begin : gen_rsp_check
    `HII_ASSERT(ResponseHasBurst_A,
                tcm_rsp_i[port].valid |->
                    trk_busy_q[burst_t'(tcm_rsp_i[port].tag)] &&
                    trk_count_q[burst_t'(tcm_rsp_i[port].tag)] != '0,
                clk_i, rst_ni)
  end

  `HII_ASSERT(BufferBound_A, 32'(wbuf_count_q) <= DataDepth, clk_i, rst_ni)
  `HII_ASSERT(TakeWithData_A, beat_take_o |-> wbuf_count_q != '0, clk_i, rst_ni)
  `HII_ASSERT(CountBound_A, beat_take_o && beat_access |-> trk_count_q[trk_alloc_q] != '1, clk_i,
              rst_ni)
  `HII_ASSERT(RequestHeld_A, req_o.valid && !req_ready_i |=> $stable(req_o), clk_i, rst_ni)
  `HII_ASSERT(BHeld_A, b_valid_o && !b_ready_i |=> b_valid_o && $stable({b_id_o, b_resp_o}), clk_i,
              rst_ni)
  `HII_ASSERT_KNOWN(ReadyKnown_A, {w_ready_o, b_valid_o}, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(BPayloadKnown_A, b_valid_o ? {b_id_o, b_resp_o} : '0, clk_i, rst_ni)
  `HII_COVER(BBackpressure_C, b_valid_o && !b_ready_i && trk_done, clk_i, rst_ni)
  `HII_COVER(TwoBursts_C, &trk_busy_q, clk_i, rst_ni)
  `HII_COVER(SplitHalf_C, beat_take_o && beat_split != 2'b00, clk_i, rst_ni)
  `HII_COVER(WriteSlvErr_C, b_valid_o && b_ready_i && b_resp_o == RespSlverr, clk_i, rst_ni)
  `HII_COVER(WriteDecErr_C, b_valid_o && b_ready_i && b_resp_o == RespDecerr, clk_i, rst_ni)
  `HII_COVER(MergeError_C, tcm_rsp_i[PortItcm].valid && tcm_rsp_i[PortItcm].error, clk_i, rst_ni)

endmodule
