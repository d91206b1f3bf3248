// JTAG host model: drives the TAP pins of the complex and runs scans and debug commands.
/* verilator lint_off ZERODLY */
module jtag_host (
    output logic tck_o,
    output logic tms_o,
    output logic tdi_o,
    output logic trst_no,
    input  logic tdo_i,
    input  logic tdo_oe_i
);

  // ---------------------------------------------------------------------------
  // TAP STATES AND CODES
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    TestLogicReset,
    RunTestIdle,
    SelectDr,
    CaptureDr,
    ShiftDr,
    Exit1Dr,
    PauseDr,
    Exit2Dr,
    UpdateDr,
    SelectIr,
    CaptureIr,
    ShiftIr,
    Exit1Ir,
    PauseIr,
    Exit2Ir,
    UpdateIr
  } tap_state_e;

  localparam int unsigned IrBits = 5;
  localparam int unsigned CmdBits = 41;
  localparam logic [IrBits-1:0] IrIdcode = 5'h01;
  localparam logic [IrBits-1:0] IrDebug = 5'h08;
  localparam logic [IrBits-1:0] IrBypass = 5'h1F;

  localparam logic [2:0] OpNop = 3'd0;
  localparam logic [2:0] StatusDone = 3'd0;
  localparam logic [2:0] StatusBusy = 3'd1;

  localparam int unsigned CorePeriod = 10;  // clk_i period of the bench, in time units
  localparam int unsigned MinPeriod = 64;  // 10 MHz against the 64 MHz core clock
  localparam int unsigned PollLimit = 64;  // busy answers before a command counts as stuck
  localparam int unsigned TrstSettle = 4;  // TCK clocks after the trst_ni release

  tap_state_e state = TestLogicReset;
  logic [IrBits-1:0] ir_loaded = IrIdcode;  // instruction the host last updated
  int unsigned period = 97;
  int unsigned rng_state = 32'h7A3D_11C5;
  int unsigned oe_errors = 0;
  int unsigned capture_errors = 0;
  string first_error = "";
  int unsigned updates = 0;  // entries into Update-DR
  int unsigned last_polls = 0;  // busy answers of the last command
  int unsigned trst_resets = 0;

  // trst_ni falls after time zero, as rst_ni does, so that the asynchronous resets of the TAP
  // and of the TCK side of the crossing see its edge. Held low from time zero, it resets
  // nothing in simulation, and those flops keep their random start values.
  initial begin
    tck_o   = 1'b0;
    tms_o   = 1'b1;
    tdi_o   = 1'b0;
    trst_no = 1'b1;
    #1 trst_no = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // RANDOM NUMBERS AND SETUP
  // ---------------------------------------------------------------------------
  function automatic int unsigned random_below(int unsigned limit);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return (limit == 0) ? 0 : rng_state % limit;
  endfunction

  function automatic void error(string text);
    if (oe_errors + capture_errors == 0) first_error = text;
    $display("JTAG-ERROR %s at time %0t", text, $time);
  endfunction

  // A period that is never a multiple of the core clock's, so the phase keeps moving
  function automatic void set_seed(int unsigned seed);
    rng_state = seed * 32'h2545_F491 + 32'h9E37_79B9;
    if (rng_state == 0) rng_state = 1;
    period = MinPeriod + random_below(3 * MinPeriod);
    if (period % CorePeriod == 0) period++;
  endfunction

  // Random phase against clk_i before the first edge
  task automatic start();
    #(random_below(period) + 1);
  endtask

  // ---------------------------------------------------------------------------
  // TAP CONTROLLER OF THE HOST
  // ---------------------------------------------------------------------------
  function automatic tap_state_e next_state(tap_state_e now, logic tms);
    case (now)
      TestLogicReset: return tms ? TestLogicReset : RunTestIdle;
      RunTestIdle: return tms ? SelectDr : RunTestIdle;
      SelectDr: return tms ? SelectIr : CaptureDr;
      CaptureDr: return tms ? Exit1Dr : ShiftDr;
      ShiftDr: return tms ? Exit1Dr : ShiftDr;
      Exit1Dr: return tms ? UpdateDr : PauseDr;
      PauseDr: return tms ? Exit2Dr : PauseDr;
      Exit2Dr: return tms ? UpdateDr : ShiftDr;
      UpdateDr: return tms ? SelectDr : RunTestIdle;
      SelectIr: return tms ? TestLogicReset : CaptureIr;
      CaptureIr: return tms ? Exit1Ir : ShiftIr;
      ShiftIr: return tms ? Exit1Ir : ShiftIr;
      Exit1Ir: return tms ? UpdateIr : PauseIr;
      PauseIr: return tms ? Exit2Ir : PauseIr;
      Exit2Ir: return tms ? UpdateIr : ShiftIr;
      default: return tms ? SelectDr : RunTestIdle;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // PIN DRIVER
  // ---------------------------------------------------------------------------
  // Every TCK period runs in this one process, and the tasks below only queue TMS and TDI bits
  // and wait for their TDO bits, because the simulator copies a task with delays into each
  // of its callers. TMS and TDI change with TCK low, and TDO is taken just before the rising
  // edge. The TAP drives TDO from the falling edge after it enters a shift state, so the
  // enable is checked against the state the host holds at that moment.
  logic queue_tms[$];
  logic queue_tdi[$];
  logic queue_tdo[$];
  bit driving = 0;

  initial begin
    forever begin
      wait (queue_tms.size() != 0);
      driving = 1;
      while (queue_tms.size() != 0) begin
        logic tms;
        logic shifting;
        tms   = queue_tms.pop_front();
        tms_o = tms;
        tdi_o = queue_tdi.pop_front();
        #(period - period / 2);
        shifting = state == ShiftDr || state == ShiftIr;
        if (trst_no && tdo_oe_i !== shifting) begin
          error($sformatf("tdo_oe_o is %b in state %s", tdo_oe_i, state.name()));
          oe_errors++;
        end
        if (trst_no && shifting && $isunknown(tdo_i)) begin
          error($sformatf("tdo_o is %b in state %s", tdo_i, state.name()));
          oe_errors++;
        end
        queue_tdo.push_back(tdo_i);
        tck_o = 1'b1;
        state = next_state(state, tms);
        if (state == UpdateDr) updates++;
        #(period / 2);
        tck_o = 1'b0;
      end
      driving = 0;
    end
  end

  // Runs the bits in order and returns TDO of each; trst_ni ends the run early with TDO unknown
  task automatic run_bits(input logic tms[$], input logic tdi[$], output logic tdo[$]);
    int unsigned resets_before;
    resets_before = trst_resets;
    queue_tdo.delete();
    queue_tdi = tdi;
    queue_tms = tms;
    wait (queue_tdo.size() == tms.size() || trst_resets != resets_before);
    tdo = queue_tdo;
    while (tdo.size() < tms.size()) tdo.push_back(1'bx);
  endtask

  task automatic clocks(input logic tms, input int unsigned count);
    logic tms_bits[$];
    logic tdi_bits[$];
    logic tdo_bits[$];
    repeat (count) begin
      tms_bits.push_back(tms);
      tdi_bits.push_back(1'b0);
    end
    run_bits(tms_bits, tdi_bits, tdo_bits);
  endtask

  // ---------------------------------------------------------------------------
  // RESETS
  // ---------------------------------------------------------------------------
  // Asserted at once, not aligned to TCK; bits not yet driven are dropped and runs end
  task automatic assert_trst();
    trst_no = 1'b0;
    queue_tms.delete();
    queue_tdi.delete();
    trst_resets++;
  endtask

  // trst_ni low for cycles TCK periods without clocking, then released with TCK low. The
  // release passes a synchronizer in the TAP, so settle TMS-high clocks follow it.
  task automatic reset_trst(input int unsigned cycles = 2, input int unsigned settle = TrstSettle);
    assert_trst();
    wait (!driving);
    tms_o = 1'b1;
    #(cycles * period + random_below(period));
    trst_no = 1'b1;
    state = TestLogicReset;
    ir_loaded = IrIdcode;
    #(period / 2);
    if (settle != 0) clocks(1'b1, settle);
  endtask

  // Five TMS high clocks from any state
  task automatic reset_tms();
    clocks(1'b1, 5);
    if (state != TestLogicReset) error("host TAP state not Test-Logic-Reset after five TMS clocks");
    ir_loaded = IrIdcode;
  endtask

  task automatic idle(input int unsigned count);
    clocks(1'b0, count + (state == TestLogicReset ? 1 : 0));
  endtask

  // ---------------------------------------------------------------------------
  // SCANS
  // ---------------------------------------------------------------------------
  // From Run-Test/Idle (or Test-Logic-Reset) through Capture and Shift, bits of data in LSB
  // first, Update and back to Run-Test/Idle, as one run of the driver. Scans are served by one
  // process for the same reason as the pins.
  bit scan_request = 0;
  bit scan_instruction;
  int unsigned scan_bits;
  logic [63:0] scan_in;
  logic [63:0] scan_out;

  initial begin
    forever begin
      logic tms_bits[$];
      logic tdi_bits[$];
      logic tdo_bits[$];
      int unsigned first;
      wait (scan_request);
      tms_bits.delete();
      tdi_bits.delete();
      if (state == TestLogicReset) tms_bits.push_back(1'b0);
      if (state != TestLogicReset && state != RunTestIdle)
        error($sformatf("scan from state %s", state.name()));
      tms_bits.push_back(1'b1);  // Select-DR
      if (scan_instruction) tms_bits.push_back(1'b1);  // Select-IR
      tms_bits.push_back(1'b0);  // Capture
      tms_bits.push_back(1'b0);  // Shift
      first = tms_bits.size();
      for (int unsigned i = 0; i < scan_bits; i++) tms_bits.push_back(i == scan_bits - 1);
      tms_bits.push_back(1'b1);  // Update
      tms_bits.push_back(1'b0);  // Run-Test/Idle
      foreach (tms_bits[i])
      tdi_bits.push_back((i >= first && i < first + scan_bits) ? scan_in[i-first] : 1'b0);
      run_bits(tms_bits, tdi_bits, tdo_bits);
      scan_out = '0;
      for (int unsigned i = 0; i < scan_bits; i++) scan_out[i] = tdo_bits[first+i];
      scan_request = 0;
    end
  end

  task automatic scan(input bit instruction, input int unsigned bits, input logic [63:0] data,
                      output logic [63:0] out);
    scan_instruction = instruction;
    scan_bits = bits;
    scan_in = data;
    scan_request = 1;
    wait (!scan_request);
    out = scan_out;
  endtask

  task automatic ir_scan(input logic [IrBits-1:0] code, output logic [IrBits-1:0] captured);
    logic [63:0] out;
    scan(1'b1, IrBits, 64'(code), out);
    captured  = out[IrBits-1:0];
    ir_loaded = code;
    // IEEE 1149.1 fixes the two low bits captured into the instruction register
    if (captured[1:0] !== 2'b01) begin
      error($sformatf("Capture-IR gave %b, low bits must be 01", captured));
      capture_errors++;
    end
  endtask

  task automatic dr_scan(input int unsigned bits, input logic [63:0] data, output logic [63:0] out);
    scan(1'b0, bits, data, out);
  endtask

  // Selects an instruction unless it is loaded already
  task automatic select(input logic [IrBits-1:0] code);
    logic [IrBits-1:0] captured;
    if (ir_loaded != code) ir_scan(code, captured);
  endtask

  // ---------------------------------------------------------------------------
  // DEBUG COMMANDS
  // ---------------------------------------------------------------------------
  function automatic logic [CmdBits-1:0] command_word(logic [2:0] op, logic [21:0] addr,
                                                      logic [15:0] data);
    return {op, addr, data};
  endfunction

  // One scan of the command register: starts the command at Update-DR and returns the
  // capture, which holds the status and data of the command before it
  task automatic command_scan(input logic [2:0] op, input logic [21:0] addr,
                              input logic [15:0] data, output logic [2:0] status,
                              output logic [15:0] result);
    logic [63:0] out;
    select(IrDebug);
    dr_scan(CmdBits, 64'(command_word(op, addr, data)), out);
    status = out[CmdBits-1-:3];
    result = out[15:0];
    if (out[37:16] !== '0) begin
      error(
          $sformatf(
          "Capture-DR of the command register gave %011h, bits 37:16 must be zero", out[CmdBits-1:0]
          ));
      capture_errors++;
    end
  endtask

  // Waits with TCK running, then polls with nop scans while the command reports busy
  task automatic poll(input int unsigned wait_clocks, output logic [2:0] status,
                      output logic [15:0] result);
    last_polls = 0;
    idle(wait_clocks);
    forever begin
      command_scan(OpNop, '0, '0, status, result);
      if (status !== StatusBusy) break;
      last_polls++;
      if (last_polls == PollLimit) begin
        error($sformatf("command busy after %0d polls", PollLimit));
        capture_errors++;
        break;
      end
      idle(4 + random_below(8));
    end
  endtask

  // A whole command: start, wait and poll; returns the command's own status and data. Whole
  // commands are served by one process, so that a caller holds only the request.
  bit command_request = 0;
  logic [2:0] request_op;
  logic [21:0] request_addr;
  logic [15:0] request_data;
  logic [2:0] answer_status;
  logic [15:0] answer_data;
  longint unsigned command_update;  // time of the last command's Update-DR, one TCK late

  initial begin
    forever begin
      logic [ 2:0] before_status;
      logic [15:0] before_data;
      wait (command_request);
      command_scan(request_op, request_addr, request_data, before_status, before_data);
      command_update = $time;
      poll(2 + random_below(6), answer_status, answer_data);
      command_request = 0;
    end
  end

  task automatic command(input logic [2:0] op, input logic [21:0] addr, input logic [15:0] data,
                         output logic [2:0] status, output logic [15:0] result);
    request_op = op;
    request_addr = addr;
    request_data = data;
    command_request = 1;
    wait (!command_request);
    status = answer_status;
    result = answer_data;
  endtask

  function automatic bit errors_seen();
    return oe_errors + capture_errors != 0;
  endfunction

  // Debug status codes by name, for messages
  function automatic string status_name(logic [2:0] status);
    /*verilator no_inline_task*/
    case (status)
      StatusDone: return "done";
      StatusBusy: return "busy";
      3'd2: return "error";
      3'd3: return "core in reset";
      3'd4: return "not halted";
      default: return $sformatf("status %0d", status);
    endcase
  endfunction

endmodule
/* verilator lint_on ZERODLY */
