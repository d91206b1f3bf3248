// DTCM scrubber and the scrub registers.
`include "hii_assert.svh"

module hii_dmem_scrub #(
    parameter  int unsigned BANKS      = 16,
    parameter  int unsigned ADDR_WIDTH = 15,
    parameter  int unsigned CORES      = 1,
    localparam int unsigned BankWidth  = $clog2(BANKS),
    localparam int unsigned RowWidth   = ADDR_WIDTH - BankWidth,
    localparam int unsigned CodeWidth  = hii_pkg::WordWidth + hii_pkg::DmemCheckWidth
) (
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    // registers
    input  hii_pkg::mmr_req_t   [                  CORES-1:0]                mmr_req_i,
    output hii_pkg::mmr_rsp_t   [                  CORES-1:0]                mmr_rsp_o,
    output logic                                                             itcm_scrub_en_o,
    // arbiter
    input  logic                                                             read_gate_i,
    output logic                                                             req_valid_o,
    output logic                                                             req_write_o,
    output logic                [              BankWidth-1:0]                req_bank_o,
    output logic                [               RowWidth-1:0]                req_row_o,
    output logic                [              CodeWidth-1:0]                req_code_o,
    input  logic                                                             grant_i,
    // granted write to the word
    input  logic                                                             hit_i,
    // banks
    input  logic                [                  BANKS-1:0][CodeWidth-1:0] sram_rdata_i,
    // error report
    output logic                                                             reading_o,
    output hii_pkg::err_event_t                                              cfg_event_o,
    output logic                                                             err_valid_o,
    output logic                                                             err_uncorr_o,
    output logic                [              BankWidth-1:0]                err_bank_o,
    output logic                [               RowWidth-1:0]                err_row_o,
    output logic                [hii_pkg::DmemCheckWidth-1:0]                err_syndrome_o
);

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  // Word offsets from hii_pkg::MmrDmemBase (0x8320); every register is 16 bits.
  //
  //   offset  name         reset   access  fields
  //   0x0     SCRUB_CTRL   0x0000  rw      bit 0 DTCM scrub enable, bit 1 ITCM scrub enable
  //   0x1     SCRUB_RATE   0x0100  rw      cycles from the start of one DTCM scrub step to the
  //                                        start of the next (0 and 1: back to back)
  //   0x2     SCRUB_ADDR   0x0000  ro      next DTCM word address to scrub
  //   0x3     SCRUB_FIXED  0x0000  rw      DTCM words corrected and written back by the
  //                                        scrubber, saturating at 0xFFFF; a write clears it
  //   0x4-0xF              0x0000  ro      read as zero, writes ignored
  //
  // A step reads one word when its bank is free, writes the corrected word back when it had
  // one flipped bit and no other write reached the word meanwhile, and then moves to the next
  // word address, wrapping at the top of the DTCM. Words with two flipped bits are reported
  // to the error unit and left as they are.
  localparam int unsigned RegCtrl = 0;
  localparam int unsigned RegRate = 1;
  localparam int unsigned RegAddr = 2;
  localparam int unsigned RegFixed = 3;
  localparam hii_pkg::word_t RateReset = 16'h0100;
  localparam int unsigned CtrlWidth = 2;
  localparam int unsigned CtrlDtcm = 0;
  localparam int unsigned CtrlItcm = 1;

  logic [CtrlWidth-1:0] ctrl_q;
  hii_pkg::word_t rate_q;
  hii_pkg::word_t fixed_q;
  logic [ADDR_WIDTH-1:0] addr_q;
  logic [CORES-1:0] selected;
  logic [CORES-1:0][3:0] offset;
  logic [CORES-1:0] reg_write;
  logic [CORES-1:0] ctrl_port_write;
  logic [CORES-1:0] rate_port_write;
  logic [CORES-1:0] fixed_port_write;
  hii_pkg::word_t [CORES-1:0] rate_port_wdata;
  logic ctrl_write;
  logic rate_write;
  logic [CtrlWidth-1:0] ctrl_wdata;
  hii_pkg::word_t rate_wdata;
  logic fixed_inc;
  logic [CORES-1:0] unused_user;

  function automatic logic reg_hit(input logic [3:0] at, input logic pair,
                                   input int unsigned reg_offset);
    return 32'(at[3:1]) == reg_offset >> 1 && (32'(at[0]) == (reg_offset & 1) || pair);
  endfunction

  // A pair reads and writes the even register and the odd one above it
  for (genvar core = 0; core < CORES; core++) begin : gen_port
    hii_pkg::word_t [1:0] rdata;

    // Privilege is checked by the MPU
    assign unused_user[core] = mmr_req_i[core].user;

    assign selected[core] = mmr_req_i[core].valid &&
        mmr_req_i[core].addr[15:4] == hii_pkg::MmrDmemBase[15:4];
    assign offset[core] = mmr_req_i[core].addr[3:0];
    assign reg_write[core] = selected[core] && mmr_req_i[core].write;

    always_comb begin
      for (int unsigned half = 0; half < 2; half++) begin
        unique case (32'(offset[core] | 4'(half)))
          RegCtrl:  rdata[half] = hii_pkg::word_t'(ctrl_q);
          RegRate:  rdata[half] = rate_q;
          RegAddr:  rdata[half] = hii_pkg::word_t'(addr_q);
          RegFixed: rdata[half] = fixed_q;
          default:  rdata[half] = '0;
        endcase
      end
      mmr_rsp_o[core] = '0;
      if (selected[core]) begin
        mmr_rsp_o[core].rdata = rdata[0];
        if (mmr_req_i[core].pair) begin
          mmr_rsp_o[core].rdata_hi = rdata[1];
        end
      end
    end

    assign ctrl_port_write[core] = reg_write[core] && reg_hit(
        offset[core], mmr_req_i[core].pair, RegCtrl
    );
    assign rate_port_write[core] = reg_write[core] && reg_hit(
        offset[core], mmr_req_i[core].pair, RegRate
    );
    assign fixed_port_write[core] = reg_write[core] && reg_hit(
        offset[core], mmr_req_i[core].pair, RegFixed
    );
    assign rate_port_wdata[core] = mmr_req_i[core].pair ? mmr_req_i[core].wdata_hi :
        mmr_req_i[core].wdata;
  end

  // Writes of both cores in one cycle take effect in core order, so the higher core's value
  // stands
  always_comb begin
    ctrl_wdata = mmr_req_i[0].wdata[CtrlWidth-1:0];
    rate_wdata = rate_port_wdata[0];
    for (int unsigned core = 1; core < CORES; core++) begin
      if (ctrl_port_write[core]) begin
        ctrl_wdata = mmr_req_i[core].wdata[CtrlWidth-1:0];
      end
      if (rate_port_write[core]) begin
        rate_wdata = rate_port_wdata[core];
      end
    end
  end

  assign ctrl_write = |ctrl_port_write;
  assign rate_write = |rate_port_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q  <= '0;
      rate_q  <= RateReset;
      fixed_q <= '0;
    end else begin
      if (ctrl_write) begin
        ctrl_q <= ctrl_wdata;
      end
      if (rate_write) begin
        rate_q <= rate_wdata;
      end
      if (|fixed_port_write) begin
        fixed_q <= '0;
      end else if (fixed_inc && fixed_q != '1) begin
        fixed_q <= fixed_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SETUP PARITY
  // ---------------------------------------------------------------------------
  // A bad SCRUB_CTRL stops both scrubbers as after reset, and a bad SCRUB_RATE gives the reset
  // rate
  localparam int unsigned EntryCtrl = 0;
  localparam int unsigned EntryRate = 1;
  localparam int unsigned Entries = 2;

  logic ctrl_par_q;
  logic rate_par_q;
  logic [Entries-1:0] entry_write;
  logic [Entries-1:0] entry_error;
  logic [Entries-1:0] entry_bad;
  logic [CtrlWidth-1:0] ctrl_used;
  hii_pkg::word_t rate_used;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_par_q <= 1'b0;
      rate_par_q <= ^RateReset;
    end else begin
      if (ctrl_write) begin
        ctrl_par_q <= ^ctrl_wdata;
      end
      if (rate_write) begin
        rate_par_q <= ^rate_wdata;
      end
    end
  end

  assign entry_write[EntryCtrl] = ctrl_write;
  assign entry_write[EntryRate] = rate_write;
  assign entry_error[EntryCtrl] = hii_pkg::config_parity_error(
      hii_pkg::word_t'(ctrl_q), ctrl_par_q
  );
  assign entry_error[EntryRate] = hii_pkg::config_parity_error(rate_q, rate_par_q);

  hii_cfg_check #(
      .ENTRIES(Entries),
      .ARRAY  (hii_pkg::ArrScrub),
      .BASE   (hii_pkg::MmrDmemBase)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .parity_error_i(entry_error),
      .write_i       (entry_write),
      .bad_o         (entry_bad),
      .event_o       (cfg_event_o)
  );

  assign ctrl_used = entry_bad[EntryCtrl] ? '0 : ctrl_q;
  assign rate_used = entry_bad[EntryRate] ? RateReset : rate_q;

  assign itcm_scrub_en_o = ctrl_used[CtrlItcm];

  // ---------------------------------------------------------------------------
  // STEPS
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    StIdle,
    StRead,
    StWait,
    StCheck,
    StWrite
  } state_e;

  state_e state_q, state_d;
  hii_pkg::word_t timer_q, timer_d;
  logic [ADDR_WIDTH-1:0] addr_d;
  logic stale_q, stale_d;
  logic [CodeWidth-1:0] raw_q;
  logic [CodeWidth-1:0] code_q;
  logic [BankWidth-1:0] bank;
  logic [RowWidth-1:0] row;
  logic hit;
  logic start;
  logic [hii_pkg::WordWidth-1:0] corrected;
  logic [CodeWidth-1:0] corrected_code;
  logic single;
  logic double;

  assign bank  = {addr_q[ADDR_WIDTH-1:RowWidth+1], addr_q[0]};
  assign row   = addr_q[RowWidth:1];
  assign hit   = hit_i;
  assign start = state_q == StIdle && ctrl_used[CtrlDtcm] && timer_q == '0;

  hii_secded_dec #(
      .DATA_WIDTH (hii_pkg::WordWidth),
      .CHECK_WIDTH(hii_pkg::DmemCheckWidth)
  ) u_dec (
      .code_i    (raw_q),
      .data_o    (corrected),
      .syndrome_o(err_syndrome_o),
      .single_o  (single),
      .double_o  (double)
  );

  hii_secded_enc #(
      .DATA_WIDTH (hii_pkg::WordWidth),
      .CHECK_WIDTH(hii_pkg::DmemCheckWidth)
  ) u_enc (
      .data_i(corrected),
      .code_o(corrected_code)
  );

  always_comb begin
    state_d   = state_q;
    addr_d    = addr_q;
    stale_d   = stale_q || hit;
    timer_d   = timer_q != '0 ? timer_q - 1'b1 : '0;
    fixed_inc = 1'b0;
    unique case (state_q)
      StIdle: begin
        if (start) begin
          state_d = StRead;
          timer_d = rate_used != '0 ? rate_used - 1'b1 : '0;
        end
      end
      StRead: begin
        stale_d = 1'b0;
        if (grant_i) begin
          state_d = StWait;
        end
      end
      StWait: begin
        state_d = StCheck;
      end
      StCheck: begin
        if (single && !stale_q && !hit) begin
          state_d = StWrite;
        end else begin
          state_d = StIdle;
          addr_d  = addr_q + 1'b1;
        end
      end
      StWrite: begin
        if (stale_q || grant_i) begin
          state_d   = StIdle;
          addr_d    = addr_q + 1'b1;
          fixed_inc = grant_i;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      timer_q <= '0;
      addr_q  <= '0;
      stale_q <= 1'b0;
    end else begin
      state_q <= state_d;
      timer_q <= timer_d;
      addr_q  <= addr_d;
      stale_q <= stale_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StWait) begin
      raw_q <= sram_rdata_i[bank];
    end
    if (state_q == StCheck) begin
      code_q <= corrected_code;
    end
  end

  assign req_valid_o = (state_q == StRead && read_gate_i) || (state_q == StWrite && !stale_q);
  assign req_write_o = state_q == StWrite;
  assign req_bank_o  = bank;
  assign req_row_o   = row;
  assign req_code_o  = code_q;

  assign reading_o    = state_q == StWait || state_q == StCheck;
  assign err_valid_o  = state_q == StCheck && (single || double);
  assign err_uncorr_o = double;
  assign err_bank_o   = bank;
  assign err_row_o    = row;

  // INVARIANTS
  `HII_ASSERT(GrantOnRequest_A, grant_i |-> req_valid_o, clk_i, rst_ni)
  `HII_ASSERT(NoWriteAfterNewer_A, grant_i && req_write_o |-> !stale_q, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(StateKnown_A, state_q, clk_i, rst_ni)

  // The setup changes only by a write, or by an upset that its parity shows
  `HII_ASSERT(SetupChangeOnWrite_A, $changed({ctrl_q, rate_q}) |-> $past(ctrl_write || rate_write)
                                    || |entry_error, clk_i, rst_ni)
  `HII_ASSERT(BadSetupStopsStart_A, entry_bad[EntryCtrl] |-> !start && !itcm_scrub_en_o, clk_i,
              rst_ni)
  `HII_COVER(BadRate_C, entry_bad[EntryRate] && start, clk_i, rst_ni)

endmodule
