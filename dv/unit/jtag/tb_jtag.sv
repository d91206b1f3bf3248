// TAP controller, instruction register and data registers against IEEE 1149.1.
module tb_jtag #(
    parameter int unsigned CORES = 1
);

  // Values of the specification
  localparam int unsigned IrBits = 5;
  localparam logic [IrBits-1:0] IrIdcode = 5'h01;
  localparam logic [IrBits-1:0] IrDebug = 5'h08;
  localparam logic [IrBits-1:0] IrDebug1 = 5'h09;  // core 1, cluster build only
  localparam logic [IrBits-1:0] IrBypass = 5'h1F;
  localparam logic [IrBits-1:0] IrCaptured = 5'b00001;
  localparam logic [31:0] IdcodeValue = 32'h10D5_F001;
  localparam int unsigned DebugBits = 41;
  localparam int unsigned HalfPeriod = 48500;  // 97 ns TCK

  typedef enum int {
    Tlr,
    Rti,
    SelDr,
    CapDr,
    ShDr,
    Ex1Dr,
    PauDr,
    Ex2Dr,
    UpdDr,
    SelIr,
    CapIr,
    ShIr,
    Ex1Ir,
    PauIr,
    Ex2Ir,
    UpdIr
  } tap_e;

  // State names of the controller under test, in the order above
  string rtl_name[16] = '{
      "TestLogicReset",
      "RunTestIdle",
      "SelectDr",
      "CaptureDr",
      "ShiftDr",
      "Exit1Dr",
      "PauseDr",
      "Exit2Dr",
      "UpdateDr",
      "SelectIr",
      "CaptureIr",
      "ShiftIr",
      "Exit1Ir",
      "PauseIr",
      "Exit2Ir",
      "UpdateIr"
  };

  logic tck = 1'b0;
  logic trst_n;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic tdo;
  logic tdo_oe;
  logic [CORES-1:0][DebugBits-1:0] capture;
  logic [CORES-1:0] update;
  hii_dbg_pkg::dbg_cmd_t cmd;

  int unsigned passed = 0;
  int unsigned failed = 0;
  tap_e model = Tlr;
  time last_fall = 0;
  int unsigned updates = 0;
  int unsigned core_updates[CORES];
  logic [DebugBits-1:0] last_update_cmd;

  hii_jtag_tap #(
      .CORES(CORES)
  ) u_dut (
      .tck_i        (tck),
      .trst_ni      (trst_n),
      .tms_i        (tms),
      .tdi_i        (tdi),
      .tdo_o        (tdo),
      .tdo_oe_o     (tdo_oe),
      .dbg_capture_i(capture),
      .dbg_update_o (update),
      .dbg_cmd_o    (cmd)
  );

  task automatic expect_true(logic condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("ERROR: %0t: %s", $time, what);
      end
    end
  endtask

  // IEEE 1149.1 state diagram
  function automatic tap_e next_state(tap_e state, logic tms_value);
    case (state)
      Tlr:     return tms_value ? Tlr : Rti;
      Rti:     return tms_value ? SelDr : Rti;
      SelDr:   return tms_value ? SelIr : CapDr;
      CapDr:   return tms_value ? Ex1Dr : ShDr;
      ShDr:    return tms_value ? Ex1Dr : ShDr;
      Ex1Dr:   return tms_value ? UpdDr : PauDr;
      PauDr:   return tms_value ? Ex2Dr : PauDr;
      Ex2Dr:   return tms_value ? UpdDr : ShDr;
      UpdDr:   return tms_value ? SelDr : Rti;
      SelIr:   return tms_value ? Tlr : CapIr;
      CapIr:   return tms_value ? Ex1Ir : ShIr;
      ShIr:    return tms_value ? Ex1Ir : ShIr;
      Ex1Ir:   return tms_value ? UpdIr : PauIr;
      PauIr:   return tms_value ? Ex2Ir : PauIr;
      Ex2Ir:   return tms_value ? UpdIr : ShIr;
      default: return tms_value ? SelDr : Rti;
    endcase
  endfunction

  // MONITORS
  always @(negedge tck) last_fall = $time;

  always @(tdo) begin
    if (trst_n === 1'b1) begin
      expect_true(tck == 1'b0 && $time == last_fall, "TDO changes only on a falling TCK edge");
    end
  end

  always @(tdo_oe) begin
    if (trst_n === 1'b1) begin
      expect_true(tck == 1'b0 && $time == last_fall,
                  "TDO enable changes only on a falling TCK edge");
    end
  end

  always @(posedge tck) begin
    if (update !== '0) begin
      updates++;
      last_update_cmd = cmd;
      for (int core = 0; core < CORES; core++) begin
        if (update[core] === 1'b1) core_updates[core]++;
      end
    end
  end

  // One TCK period: TMS and TDI change after the falling edge, TDO is taken before the rising
  // edge, and the state and TDO enable are checked after the next falling edge.
  task automatic clock(input logic tms_value, input logic tdi_value, output logic tdo_value);
    tms = tms_value;
    tdi = tdi_value;
    #(HalfPeriod);
    tdo_value = tdo;
    tck = 1'b1;
    model = next_state(model, tms_value);
    #(HalfPeriod);
    tck = 1'b0;
    #1;
    expect_true(u_dut.state_q.name() == rtl_name[model], $sformatf(
                "state %s, expected %s", u_dut.state_q.name(), rtl_name[model]));
    expect_true(tdo_oe == (model == ShDr || model == ShIr), $sformatf(
                "TDO enable %b in %s", tdo_oe, rtl_name[model]));
  endtask

  task automatic step(input logic tms_value);
    logic unused;
    clock(tms_value, 1'b0, unused);
  endtask

  task automatic reset_by_tms();
    repeat (5) step(1'b1);
    expect_true(model == Tlr, "five TMS ones reach Test-Logic-Reset");
  endtask

  task automatic reset_by_trst();
    #(HalfPeriod / 3);
    trst_n = 1'b0;
    #(HalfPeriod / 3);
    model = Tlr;
    expect_true(u_dut.state_q.name() == rtl_name[Tlr], "trst_ni resets the controller at once");
    expect_true(tdo_oe == 1'b0, "no TDO enable in reset");
    trst_n = 1'b1;
    #(HalfPeriod / 3);
  endtask

  // Shortest TMS path from Test-Logic-Reset to a state
  task automatic go_to(tap_e target);
    tap_e parent[16];
    logic prev_tms[16];
    bit seen[16];
    tap_e queue[$];
    logic path[$];
    tap_e node;

    reset_by_tms();
    seen[Tlr] = 1'b1;
    queue.push_back(Tlr);
    while (queue.size() != 0) begin
      node = queue.pop_front();
      for (int value = 0; value < 2; value++) begin
        tap_e child = next_state(node, logic'(value));
        if (!seen[child]) begin
          seen[child]     = 1'b1;
          parent[child]   = node;
          prev_tms[child] = logic'(value);
          queue.push_back(child);
        end
      end
    end
    node = target;
    while (node != Tlr) begin
      path.push_front(prev_tms[node]);
      node = parent[node];
    end
    foreach (path[i]) step(path[i]);
    expect_true(model == target, $sformatf("reached %s", rtl_name[target]));
  endtask

  // Shift n bits through the current shift state and leave it to Exit1 on the last bit
  task automatic shift(input int unsigned bits, input logic [63:0] data_in,
                       output logic [63:0] data_out);
    data_out = '0;
    for (int unsigned bit_index = 0; bit_index < bits; bit_index++) begin
      logic out;
      clock(bit_index == bits - 1, data_in[bit_index], out);
      data_out[bit_index] = out;
    end
  endtask

  task automatic load_ir(input logic [IrBits-1:0] ir, output logic [IrBits-1:0] captured);
    logic [63:0] out;
    go_to(CapIr);
    step(1'b0);
    shift(IrBits, 64'(ir), out);
    captured = out[IrBits-1:0];
    step(1'b1);
    step(1'b0);
    expect_true(model == Rti, "back in Run-Test/Idle after Update-IR");
  endtask

  task automatic scan_dr(input int unsigned bits, input logic [63:0] data_in,
                         output logic [63:0] data_out);
    step(1'b1);
    step(1'b0);
    step(1'b0);
    expect_true(model == ShDr, "in Shift-DR");
    shift(bits, data_in, data_out);
    step(1'b1);
    step(1'b0);
  endtask

  // STATE WALK
  task automatic check_walk();
    for (int state = 0; state < 16; state++) begin
      for (int value = 0; value < 2; value++) begin
        go_to(tap_e'(state));
        step(logic'(value));
      end
      go_to(tap_e'(state));
      reset_by_tms();
    end
  endtask

  // IDCODE AND INSTRUCTION CAPTURE
  task automatic check_idcode();
    logic [63:0] out;
    logic [IrBits-1:0] captured;

    reset_by_trst();
    step(1'b0);
    scan_dr(32, 64'h0, out);
    expect_true(out[31:0] == IdcodeValue, $sformatf("IDCODE after trst_ni: %h", out[31:0]));
    expect_true(IdcodeValue[0] == 1'b1, "IDCODE bit 0 is one");

    load_ir(IrBypass, captured);
    expect_true(captured == IrCaptured, $sformatf("IR capture %b", captured));
    expect_true(captured[1:0] == 2'b01, "IR capture bits 1:0 are 01");
    reset_by_tms();
    step(1'b0);
    scan_dr(32, 64'h0, out);
    expect_true(out[31:0] == IdcodeValue, $sformatf("IDCODE after Test-Logic-Reset: %h", out[31:0]
                ));

    load_ir(IrDebug, captured);
    reset_by_trst();
    step(1'b0);
    scan_dr(32, 64'hFFFF_FFFF, out);
    expect_true(out[31:0] == IdcodeValue, "IDCODE after trst_ni with DEBUG loaded");

    load_ir(IrIdcode, captured);
    expect_true(captured == IrCaptured, "IR capture again");
    scan_dr(64, 64'h0000_0000_DEAD_BEEF, out);
    expect_true(out == {32'hDEAD_BEEF, IdcodeValue}, $sformatf(
                "IDCODE, then TDI after 32 bits: %h", out));
  endtask

  // BYPASS
  task automatic check_bypass();
    logic [63:0] out;
    logic [63:0] pattern;
    logic [IrBits-1:0] captured;

    for (int code = 0; code < 32; code++) begin
      if (IrBits'(code) == IrIdcode || IrBits'(code) == IrDebug ||
          (CORES > 1 && IrBits'(code) == IrDebug1)) begin
        continue;
      end
      load_ir(IrBits'(code), captured);
      pattern = {$urandom(), $urandom()};
      scan_dr(24, pattern, out);
      expect_true(out[0] == 1'b0, $sformatf("BYPASS captures 0 under code %h", code));
      expect_true(out[23:1] == pattern[22:0], $sformatf(
                  "one-bit BYPASS under code %h: %h for %h", code, out[23:0], pattern[23:0]));
    end
  endtask

  // DEBUG REGISTER
  task automatic check_debug();
    logic [63:0] out;
    logic [63:0] command;
    logic [IrBits-1:0] captured;
    int unsigned updates_before;

    load_ir(IrDebug, captured);
    for (int run = 0; run < 20; run++) begin
      capture[0] = DebugBits'({$urandom(), $urandom()});
      command = {$urandom(), $urandom()} & ((64'd1 << DebugBits) - 1);
      updates_before = updates;
      scan_dr(DebugBits, command, out);
      expect_true(out[DebugBits-1:0] == capture[0], "DEBUG captures its input");
      expect_true(updates == updates_before + 1, "one update per Update-DR");
      expect_true(last_update_cmd == command[DebugBits-1:0], "DEBUG update carries the command");
    end
    expect_true(core_updates[0] == updates, "DEBUG updates core 0's register only");

    // Shift in two parts with a pause between them
    capture[0] = DebugBits'({$urandom(), $urandom()});
    command = {$urandom(), $urandom()} & ((64'd1 << DebugBits) - 1);
    updates_before = updates;
    step(1'b1);
    step(1'b0);
    step(1'b0);
    begin
      logic [63:0] first;
      logic [63:0] second;
      shift(20, command, first);
      step(1'b0);
      step(1'b0);
      expect_true(model == PauDr, "in Pause-DR");
      step(1'b1);
      step(1'b0);
      expect_true(model == ShDr, "back in Shift-DR");
      shift(DebugBits - 20, command >> 20, second);
      step(1'b1);
      step(1'b0);
      expect_true({second[DebugBits-21:0], first[19:0]} == capture[0],
                  "capture read across a pause");
    end
    expect_true(updates == updates_before + 1, "one update after a pause");
    expect_true(last_update_cmd == command[DebugBits-1:0], "command shifted across a pause");

    // Other instructions update nothing
    updates_before = updates;
    load_ir(IrBypass, captured);
    scan_dr(8, 64'hA5, out);
    load_ir(IrIdcode, captured);
    scan_dr(32, 64'h0, out);
    expect_true(updates == updates_before, "no debug update under BYPASS or IDCODE");
  endtask

  // SECOND CORE
  // 0x09 selects core 1's register: it captures core 1's input and updates core 1 only, and
  // DEBUG still selects core 0 after it
  task automatic check_debug1();
    logic [63:0] out;
    logic [63:0] command;
    logic [IrBits-1:0] captured;
    int unsigned core0_before;
    int unsigned core1_before;

    for (int run = 0; run < 20; run++) begin
      int unsigned core;
      core = $urandom_range(1);
      load_ir(core == 1 ? IrDebug1 : IrDebug, captured);
      expect_true(captured == IrCaptured, "IR capture before a debug register");
      capture[0] = DebugBits'({$urandom(), $urandom()});
      capture[CORES-1] = DebugBits'({$urandom(), $urandom()});
      command = {$urandom(), $urandom()} & ((64'd1 << DebugBits) - 1);
      core0_before = core_updates[0];
      core1_before = core_updates[CORES-1];
      scan_dr(DebugBits, command, out);
      expect_true(out[DebugBits-1:0] == (core == 1 ? capture[CORES-1] : capture[0]), $sformatf(
                  "core %0d's register captures its own input", core));
      expect_true(core_updates[0] == core0_before + (core == 0 ? 1 : 0) &&
                      core_updates[CORES-1] == core1_before + (core == 1 ? 1 : 0), $sformatf(
                  "update of core %0d only", core));
      expect_true(last_update_cmd == command[DebugBits-1:0], "the update carries the command");
    end

    // Test-Logic-Reset leaves IDCODE, not a debug register
    load_ir(IrDebug1, captured);
    reset_by_tms();
    step(1'b0);
    core1_before = core_updates[CORES-1];
    scan_dr(32, 64'h0, out);
    expect_true(out[31:0] == IdcodeValue && core_updates[CORES-1] == core1_before,
                "IDCODE after Test-Logic-Reset from core 1's register");
  endtask

  initial begin
    for (int core = 0; core < CORES; core++) core_updates[core] = 0;
    trst_n  = 1'b0;
    capture = '0;
    #(HalfPeriod);
    trst_n = 1'b1;
    #(HalfPeriod);

    check_walk();
    check_idcode();
    check_bypass();
    check_debug();
    if (CORES > 1) check_debug1();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "TAP checks failed");
    end
    $finish;
  end

endmodule
