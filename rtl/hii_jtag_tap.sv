// IEEE 1149.1 test access port with the IDCODE, DEBUG and BYPASS registers.
`include "hii_assert.svh"

module hii_jtag_tap
  import hii_dbg_pkg::*;
#(
    parameter int unsigned CORES = 1
) (
    input  logic                               tck_i,
    input  logic                               trst_ni,
    input  logic                               tms_i,
    input  logic                               tdi_i,
    output logic                               tdo_o,
    output logic                               tdo_oe_o,
    // debug command register of each core
    input  logic     [CORES-1:0][CmdWidth-1:0] dbg_capture_i,
    output logic     [CORES-1:0]               dbg_update_o,
    output dbg_cmd_t                           dbg_cmd_o
);

  typedef enum logic [3:0] {
    TestLogicReset = 4'h0,
    RunTestIdle    = 4'h1,
    SelectDr       = 4'h2,
    CaptureDr      = 4'h3,
    ShiftDr        = 4'h4,
    Exit1Dr        = 4'h5,
    PauseDr        = 4'h6,
    Exit2Dr        = 4'h7,
    UpdateDr       = 4'h8,
    SelectIr       = 4'h9,
    CaptureIr      = 4'hA,
    ShiftIr        = 4'hB,
    Exit1Ir        = 4'hC,
    PauseIr        = 4'hD,
    Exit2Ir        = 4'hE,
    UpdateIr       = 4'hF
  } tap_state_e;

  // ---------------------------------------------------------------------------
  // CONTROLLER
  // ---------------------------------------------------------------------------
  tap_state_e state_d, state_q;

  always_comb begin
    unique case (state_q)
      TestLogicReset: state_d = tms_i ? TestLogicReset : RunTestIdle;
      RunTestIdle:    state_d = tms_i ? SelectDr : RunTestIdle;
      SelectDr:       state_d = tms_i ? SelectIr : CaptureDr;
      CaptureDr:      state_d = tms_i ? Exit1Dr : ShiftDr;
      ShiftDr:        state_d = tms_i ? Exit1Dr : ShiftDr;
      Exit1Dr:        state_d = tms_i ? UpdateDr : PauseDr;
      PauseDr:        state_d = tms_i ? Exit2Dr : PauseDr;
      Exit2Dr:        state_d = tms_i ? UpdateDr : ShiftDr;
      UpdateDr:       state_d = tms_i ? SelectDr : RunTestIdle;
      SelectIr:       state_d = tms_i ? TestLogicReset : CaptureIr;
      CaptureIr:      state_d = tms_i ? Exit1Ir : ShiftIr;
      ShiftIr:        state_d = tms_i ? Exit1Ir : ShiftIr;
      Exit1Ir:        state_d = tms_i ? UpdateIr : PauseIr;
      PauseIr:        state_d = tms_i ? Exit2Ir : PauseIr;
      Exit2Ir:        state_d = tms_i ? UpdateIr : ShiftIr;
      UpdateIr:       state_d = tms_i ? SelectDr : RunTestIdle;
      default:        state_d = TestLogicReset;
    endcase
  end

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      state_q <= TestLogicReset;
    end else begin
      state_q <= state_d;
    end
  end

  // ---------------------------------------------------------------------------
  // INSTRUCTION REGISTER
  // ---------------------------------------------------------------------------
  logic [IrWidth-1:0] ir_shift_q;
  logic [IrWidth-1:0] ir_q;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      ir_shift_q <= IrCapture;
      ir_q       <= IrIdcode;
    end else begin
      unique case (state_q)
        CaptureIr: ir_shift_q <= IrCapture;
        ShiftIr:   ir_shift_q <= {tdi_i, ir_shift_q[IrWidth-1:1]};
        default:   ;
      endcase
      if (state_q == UpdateIr) begin
        ir_q <= ir_shift_q;
      end else if (state_q == TestLogicReset) begin
        ir_q <= IrIdcode;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DATA REGISTERS
  // ---------------------------------------------------------------------------
  // One shift register serves every data register, which shifts in at its own length. The
  // command registers of the cores share it, so the capture loads the selected core's one.
  logic [CORES-1:0] sel_core;
  logic sel_debug;
  logic sel_idcode;
  logic [CmdWidth-1:0] capture;
  logic [CmdWidth-1:0] dr_d, dr_q;

  assign sel_core[0] = ir_q == IrDebug;
  if (CORES > 1) begin : gen_debug1
    assign sel_core[1] = ir_q == IrDebug1;
  end

  assign sel_debug  = |sel_core;
  assign sel_idcode = ir_q == IrIdcode;

  always_comb begin
    capture = dbg_capture_i[0];
    for (int unsigned core = 1; core < CORES; core++) begin
      if (sel_core[core]) begin
        capture = dbg_capture_i[core];
      end
    end
  end

  always_comb begin
    dr_d = dr_q;
    if (state_q == CaptureDr) begin
      if (sel_debug) begin
        dr_d = capture;
      end else if (sel_idcode) begin
        dr_d = CmdWidth'(Idcode);
      end else begin
        dr_d = '0;
      end
    end else if (state_q == ShiftDr) begin
      if (sel_debug) begin
        dr_d = {tdi_i, dr_q[CmdWidth-1:1]};
      end else if (sel_idcode) begin
        dr_d = CmdWidth'({tdi_i, dr_q[IdcodeWidth-1:1]});
      end else begin
        dr_d = CmdWidth'(tdi_i);
      end
    end
  end

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      dr_q <= '0;
    end else begin
      dr_q <= dr_d;
    end
  end

  assign dbg_update_o = state_q == UpdateDr ? sel_core : '0;
  assign dbg_cmd_o    = dbg_cmd_t'(dr_q);

  // ---------------------------------------------------------------------------
  // TDO
  // ---------------------------------------------------------------------------
  // TDO and its enable change on the falling edge of TCK, as 1149.1 requires
  logic tdo_q;
  logic tdo_oe_q;

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tdo_q    <= 1'b0;
      tdo_oe_q <= 1'b0;
    end else begin
      tdo_q    <= state_q == ShiftIr ? ir_shift_q[0] : dr_q[0];
      tdo_oe_q <= state_q == ShiftIr || state_q == ShiftDr;
    end
  end

  assign tdo_o    = tdo_q;
  assign tdo_oe_o = tdo_oe_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HII_ASSERT_KNOWN(StateKnown_A, state_q, tck_i, trst_ni)
  `HII_ASSERT(FiveOnesReset_A, tms_i && $past(tms_i) && $past(tms_i, 2) && $past(tms_i, 3) && $past
                               (tms_i, 4) |=> state_q == TestLogicReset, tck_i, trst_ni)
  `HII_ASSERT_INIT(CoresRange_A, CORES >= 1 && CORES <= hii_pkg::MaxCores)
  `HII_ASSERT(UpdateOnePulse_A, |dbg_update_o |=> dbg_update_o == '0, tck_i, trst_ni)
  `HII_ASSERT(UpdateOneCore_A, $onehot0(dbg_update_o), tck_i, trst_ni)
  `HII_COVER(DebugUpdate_C, |dbg_update_o, tck_i, trst_ni)
  `HII_COVER(PauseDr_C, state_q == PauseDr, tck_i, trst_ni)

endmodule
