// Debug over JTAG, run beside the programs of dv/jtag/ and beside random programs.
module tb_jtag_cases #(
    parameter int unsigned ITCM_KB    = 32,
    parameter int unsigned DTCM_KB    = 64,
    parameter int unsigned DTCM_BANKS = 16
);

  import hii_pkg::*;
  import hii_iss_pkg::*;

  // ---------------------------------------------------------------------------
  // SPECIFICATION CONSTANTS
  // ---------------------------------------------------------------------------
  localparam logic [4:0] IrIdcode = 5'h01;
  localparam logic [4:0] IrDebug = 5'h08;
  localparam logic [4:0] IrBypass = 5'h1F;

  localparam logic [2:0] OpNop = 3'd0;
  localparam logic [2:0] OpHalt = 3'd1;
  localparam logic [2:0] OpResume = 3'd2;
  localparam logic [2:0] OpStep = 3'd3;
  localparam logic [2:0] OpReadReg = 3'd4;
  localparam logic [2:0] OpWriteReg = 3'd5;
  localparam logic [2:0] OpReadMem = 3'd6;
  localparam logic [2:0] OpWriteMem = 3'd7;

  localparam logic [2:0] StatusDone = 3'd0;
  localparam logic [2:0] StatusBusy = 3'd1;
  localparam logic [2:0] StatusError = 3'd2;
  localparam logic [2:0] StatusInReset = 3'd3;
  localparam logic [2:0] StatusNotHalted = 3'd4;

  localparam logic [21:0] ProgramSpace = 22'h20_0000;  // addr bit 21

  // debug-only register indices
  localparam int unsigned FirstDbg = 'h39;
  localparam int unsigned LastDbg = 'h3F;
  localparam logic [5:0] IdxDbgCtrl = 6'h39;
  localparam logic [5:0] IdxBp0 = 6'h3A;
  localparam logic [5:0] IdxWp0 = 6'h3E;
  localparam logic [5:0] IdxWp1 = 6'h3F;
  localparam logic [15:0] CtrlHaltOnReset = 16'h0001;
  localparam logic [15:0] CtrlBp0 = 16'h0002;
  localparam logic [15:0] CtrlWp0 = 16'h0020;
  localparam logic [15:0] CtrlWp1 = 16'h0040;

  // unit registers
  localparam int unsigned FeStatus = 'h8200;
  localparam int unsigned CntItcmC = 'h8210;
  localparam int unsigned CntReg = 'h8214;
  localparam int unsigned WdtCtrl = 'h8240;
  localparam int unsigned WdtLoad = 'h8241;
  localparam int unsigned NmiStatus = 'h8243;
  localparam int unsigned CycLo = 'h8280;
  localparam int unsigned CycHi = 'h8281;
  localparam int unsigned StallLo = 'h8282;
  localparam int unsigned StallHi = 'h8283;
  localparam int unsigned IcCtrl = 'h8310;
  localparam int unsigned ScrubCtrl = 'h8320;
  localparam int unsigned ScrubRate = 'h8321;

  // ---------------------------------------------------------------------------
  // BENCH CONSTANTS
  // ---------------------------------------------------------------------------
  localparam int unsigned Stop = 'h3F00;  // programs loop until debug writes it non-zero
  localparam int unsigned CoreUnits = 10;  // clk_i period in time units
  localparam int unsigned HaltLimit = 400;  // cycles from a done halt or step to halted_o
  localparam int unsigned QuietCycles = 200;  // cycles that show a halted core stays halted
  localparam int unsigned StarvationBound = 8;  // cycles a DMA or debug request waits at most
  localparam int unsigned DebugWriteBase = 32'hD000_0000;  // numbers of debug writes
  localparam longint unsigned SettleCycles = 128;  // done to the model taking a debug write

  int unsigned failures = 0;
  string first_failure;
  int unsigned rng_state = 32'h51C3_0A77;
  int unsigned debug_writes = 0;
  int unsigned commands = 0;
  string previous = "none";  // the command before the last, for messages
  string current = "none";
  bit hold_watchdog = 0;  // the core is halted on purpose, so no packet retires
  logic [15:0] unit_shadow[int unsigned];

  // last retired packets
  typedef struct {
    logic [23:0] pc;
    bit entry;
    fault_e fault;
    longint unsigned cycle;
  } retired_t;

  retired_t retired_log[$];  // every record since the case last cleared it
  logic [23:0] recent_pc[$];
  logic [23:0] last_pc = '0;
  bit last_entry = 0;
  bit last_wrote[int unsigned];


  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic int unsigned random_below(int unsigned limit);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return (limit == 0) ? 0 : rng_state % limit;
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) return;
    if (failures == 0) first_failure = what;
    failures++;
    $display("FAIL-CHECK %s at cycle %0d", what, tb_top.bus_cycle);
  endfunction

  function automatic string status_name(logic [2:0] status);
    return tb_top.u_jtag.status_name(status);
  endfunction

  function automatic logic [21:0] data_addr(int unsigned word);
    return 22'(word & 'hFFFF);
  endfunction

  function automatic logic [21:0] prog_addr(int unsigned byte_addr);
    return ProgramSpace | 22'(byte_addr & 'h1F_FFFF);
  endfunction

  // TCK period in core cycles, rounded down
  function automatic int unsigned tck_cycles();
    return tb_top.u_jtag.period / CoreUnits;
  endfunction

  task automatic core_cycles(int unsigned count);
    repeat (count) @(negedge tb_top.clk);
  endtask

  task automatic command(input logic [2:0] op, input logic [21:0] addr, input logic [15:0] data,
                         output logic [2:0] status, output logic [15:0] result);
    commands++;
    previous = current;
    tb_top.u_jtag.command(op, addr, data, status, result);
    current = $sformatf(
        "op %0d at %06h answered %s data %04h after %0d busy polls, Update-DR at cycle %0d",
        op,
        addr,
        status_name(
            status
        ),
        result,
        tb_top.u_jtag.last_polls,
        tb_top.u_jtag.command_update / 64'(CoreUnits)
    );
    check(((op == OpReadMem || op == OpReadReg) && status === StatusDone) || result === 16'h0000,
          $sformatf(
          "op %0d at %06h answered %s with data %04h, expected zero",
          op,
          addr,
          status_name(
              status
          ),
          result
          ));
  endtask

  task automatic expect_status(input logic [2:0] op, input logic [21:0] addr,
                               input logic [15:0] data, input logic [2:0] expected,
                               input string what);
    logic [ 2:0] status;
    logic [15:0] result;
    command(op, addr, data, status, result);
    check(status === expected, $sformatf(
          "%s: status %s, expected %s", what, status_name(status), status_name(expected)));
  endtask

  // ---------------------------------------------------------------------------
  // MEMORY ACCESS WITH THE MODEL FOLLOWING
  // ---------------------------------------------------------------------------
  // A debug write to the DTCM is pending in the bench from before its scan, like a DMA write,
  // and the model takes it a while after the command reports done
  task automatic write_dtcm(input int unsigned word, input logic [15:0] value);
    logic [2:0] status;
    logic [15:0] result;
    int unsigned number;
    number = DebugWriteBase + debug_writes++;
    // word, value, beat, write, accepted, settle, answered, orphan
    tb_top.dtcm_pending.push_back('{word, value, tb_top.beat_count, number, tb_top.bus_cycle, 0, 0,
                                  0});
    tb_top.beat_count++;
    command(OpWriteMem, data_addr(word), value, status, result);
    check(status === StatusDone, $sformatf(
          "debug write of DTCM word %04h: status %s", word, status_name(status)));
    foreach (tb_top.dtcm_pending[i]) begin
      if (tb_top.dtcm_pending[i].write == number) begin
        tb_top.dtcm_pending[i].answered = 1;
        tb_top.dtcm_pending[i].settle   = tb_top.bus_cycle + SettleCycles;
      end
    end
  endtask

  // Any value the word held from the start of the command to its result is accepted. The
  // bench keeps only the last few changes of a word, and a word that the program stores every
  // hundred cycles changes more often than that during one command, so the values are
  // gathered every cycle while the command runs.
  task automatic read_dtcm(input int unsigned word, output logic [15:0] value);
    logic [2:0] status;
    logic [15:0] values[$];
    bit held[logic [15:0]];
    bit running;
    longint unsigned from;
    bit ok;
    tb_top.u_jtag.select(IrDebug);
    from = tb_top.bus_cycle;
    running = 1;
    fork
      begin
        command(OpReadMem, data_addr(word), 16'h0000, status, value);
        running = 0;
      end
      while (running) begin
        tb_top.dtcm_read_values(word, from, values);
        foreach (values[v]) held[values[v]] = 1;
        @(negedge tb_top.clk);
      end
    join
    check(status === StatusDone, $sformatf(
          "debug read of DTCM word %04h: status %s", word, status_name(status)));
    if (status !== StatusDone) return;
    tb_top.dtcm_read_values(word, from, values);
    foreach (values[v]) held[values[v]] = 1;
    ok = held.exists(value);
    if (!ok) $display("  this command: %s\n  the one before: %s", current, previous);
    check(ok, $sformatf(
          "debug read of DTCM word %04h gave %04h, model %04h (values since cycle %0d: %p)",
          word,
          value,
          tb_top.model_word(
              word
          ),
          from,
          held
          ));
  endtask

  // ITCM words are taken by the model when the write is done; programs never run them
  task automatic write_itcm(input int unsigned byte_addr, input logic [15:0] value);
    logic [ 2:0] status;
    logic [15:0] result;
    command(OpWriteMem, prog_addr(byte_addr), value, status, result);
    check(status === StatusDone, $sformatf(
          "debug write of ITCM word %06h: status %s", byte_addr, status_name(status)));
    if (status !== StatusDone) return;
    tb_top.iss.load_byte(byte_addr, value[7:0]);
    tb_top.iss.load_byte(byte_addr + 1, value[15:8]);
  endtask

  task automatic read_itcm(input int unsigned byte_addr);
    logic [ 2:0] status;
    logic [15:0] value;
    logic [15:0] expected;
    command(OpReadMem, prog_addr(byte_addr), 16'h0000, status, value);
    expected = {tb_top.iss.pbyte(24'(byte_addr + 1)), tb_top.iss.pbyte(24'(byte_addr))};
    check(status === StatusDone, $sformatf(
          "debug read of ITCM word %06h: status %s", byte_addr, status_name(status)));
    check(status !== StatusDone || value === expected, $sformatf(
          "debug read of ITCM word %06h gave %04h, model %04h", byte_addr, value, expected));
  endtask

  // Unit registers that hold what is written, with the bits that hold state
  function automatic logic [15:0] unit_mask(int unsigned register);
    case (register)
      IcCtrl:  return 16'h0003;
      default: return 16'hFFFF;
    endcase
  endfunction

  task automatic write_unit(input int unsigned register, input logic [15:0] value);
    logic [ 2:0] status;
    logic [15:0] result;
    command(OpWriteMem, data_addr(register), value, status, result);
    check(status === StatusDone, $sformatf(
          "debug write of register %04h: status %s", register, status_name(status)));
    if (status === StatusDone) unit_shadow[register] = value & unit_mask(register);
  endtask

  task automatic read_unit(input int unsigned register, input logic [15:0] expected,
                           input string name);
    logic [ 2:0] status;
    logic [15:0] value;
    command(OpReadMem, data_addr(register), 16'h0000, status, value);
    check(status === StatusDone, $sformatf(
          "debug read of %s (%04h): status %s", name, register, status_name(status)));
    check(status !== StatusDone || value === expected, $sformatf(
          "debug read of %s (%04h) gave %04h, expected %04h", name, register, value, expected));
  endtask

  // FE_CLEAR clears valid and overflow and leaves the other fields
  task automatic read_fe_valid(input bit valid, input string what);
    logic [ 2:0] status;
    logic [15:0] value;
    command(OpReadMem, data_addr(FeStatus), 16'h0000, status, value);
    check(status === StatusDone && value[15:14] == {valid, 1'b0}, $sformatf(
          "%s: status %s, FE_STATUS %04h, expected valid %0b and no overflow",
          what,
          status_name(
              status
          ),
          value,
          valid
          ));
  endtask

  task automatic read_counter(input int unsigned low, output logic [31:0] value,
                              output longint unsigned at);
    logic [ 2:0] status;
    logic [15:0] half;
    command(OpReadMem, data_addr(low), 16'h0000, status, half);
    at = 64'(tb_top.u_jtag.command_update / 64'(CoreUnits));
    value[15:0] = half;
    check(status === StatusDone, $sformatf("debug read of %04h: status %s", low, status_name(status)
          ));
    command(OpReadMem, data_addr(low + 1), 16'h0000, status, half);
    value[31:16] = half;
    check(status === StatusDone, $sformatf(
          "debug read of %04h: status %s", low + 1, status_name(status)));
  endtask

  // Ends the program's loop; the model takes STOP like any debug write
  task automatic stop_program();
    write_dtcm(Stop, 16'h0001);
  endtask

  // ---------------------------------------------------------------------------
  // RUN CONTROL
  // ---------------------------------------------------------------------------
  task automatic wait_halted(input string what, output bit seen);
    seen = 0;
    for (int unsigned n = 0; n < HaltLimit; n++) begin
      @(negedge tb_top.clk);
      if (tb_top.halted === 1'b1) begin
        seen = 1;
        break;
      end
    end
    check(seen, $sformatf("%s: halted_o not high %0d cycles after the command", what, HaltLimit));
  endtask

  // Nothing retires while the core stays halted
  task automatic expect_quiet(input int unsigned cycles_count, input string what);
    int unsigned packets_before;
    packets_before = tb_top.packets;
    repeat (cycles_count) begin
      @(negedge tb_top.clk);
      check(tb_top.halted === 1'b1, $sformatf("%s: halted_o fell without a command", what));
    end
    check(tb_top.packets == packets_before, $sformatf(
          "%s: %0d packets retired while halted", what, tb_top.packets - packets_before));
  endtask

  task automatic halt_core(output bit seen);
    hold_watchdog = 1;
    expect_status(OpHalt, '0, '0, StatusDone, "halt");
    wait_halted("halt", seen);
  endtask

  task automatic resume_core();
    expect_status(OpResume, '0, '0, StatusDone, "resume");
    core_cycles(4);
    tb_top.last_retire = tb_top.cycle;
    hold_watchdog = 0;
    core_cycles(HaltLimit);
    check(tb_top.halted === 1'b0 || tb_top.finished, "halted_o still high after resume");
  endtask

  // One packet per step
  task automatic step_core(input string what);
    int unsigned packets_before;
    bit seen;
    packets_before = tb_top.packets;
    expect_status(OpStep, '0, '0, StatusDone, what);
    wait_halted(what, seen);
    core_cycles(QuietCycles);
    // a stepped packet that faults or traps brings its entry along
    check(
        tb_top.packets == packets_before + 1 || (tb_top.packets == packets_before + 2 &&
          last_entry),
        $sformatf(
        "%s: %0d packets retired, expected 1 (2 with an entry)",
        what,
        tb_top.packets - packets_before
        ));
  endtask

  // Register commands: index in addr bits 5:0, part in bits 7:6 (15:0, 31:16, 39:32)
  function automatic logic [21:0] reg_addr(logic [5:0] idx, int unsigned part);
    return {14'h0000, 2'(part), idx};
  endfunction

  task automatic read_reg(input logic [5:0] idx, input int unsigned part, output logic [2:0] status,
                          output logic [15:0] value);
    command(OpReadReg, reg_addr(idx, part), 16'h0000, status, value);
  endtask

  // A narrow register's upper parts read as zero, as its window half does
  task automatic check_reg_part(input logic [5:0] idx, input int unsigned part, input string what);
    logic [ 2:0] status;
    logic [15:0] value;
    logic [39:0] model;
    logic [15:0] expected;
    read_reg(idx, part, status, value);
    model = tb_top.iss.get_reg(idx) & reg_mask(idx);
    expected = 16'(model >> (16 * part));
    check(status === StatusDone, $sformatf(
          "%s: read of %s part %0d: status %s", what, reg_name(idx), part, status_name(status)));
    check(status !== StatusDone || value === expected, $sformatf(
          "%s: %s part %0d reads %04h over JTAG, model %04h",
          what,
          reg_name(
              idx
          ),
          part,
          value,
          expected
          ));
  endtask

  task automatic check_reg(input logic [5:0] idx, input string what);
    check_reg_part(idx, (reg_width(idx) > 16) ? random_below(3) : 0, what);
  endtask

  // A 16-bit register written while halted; the model and the trace shadow follow
  task automatic write_reg16(input logic [5:0] idx, input logic [15:0] value, input string what);
    logic [ 2:0] status;
    logic [15:0] result;
    command(OpWriteReg, reg_addr(idx, 0), value, status, result);
    check(status === StatusDone, $sformatf(
          "%s: write of %s: status %s", what, reg_name(idx), status_name(status)));
    if (status !== StatusDone) return;
    tb_top.iss.regs[idx] = 40'(value) & reg_mask(idx);
    tb_top.shadow_regs[idx] = tb_top.iss.regs[idx];
  endtask

  // Debug registers 0x39 to 0x3F, with the bits each one holds
  logic [31:0] dbg_shadow[7] = '{default: '0};

  function automatic logic [31:0] dbg_mask(logic [5:0] idx);
    if (idx == IdxDbgCtrl) return 32'h0000_007F;
    if (idx < IdxWp0) return 32'h00FF_FFFF;
    return 32'hFFFF_FFFF;
  endfunction

  task automatic write_dbg(input logic [5:0] idx, input int unsigned part, input logic [15:0] value,
                           input string what);
    logic [ 2:0] status;
    logic [15:0] result;
    logic [31:0] word;
    command(OpWriteReg, reg_addr(idx, part), value, status, result);
    check(
        status === StatusDone, $sformatf(
        "%s: write of debug register %02h part %0d: status %s", what, idx, part, status_name(status)
        ));
    if (status !== StatusDone || part > 1) return;
    word = dbg_shadow[3'(idx-IdxDbgCtrl)];
    word[16*part+:16] = value;
    dbg_shadow[3'(idx-IdxDbgCtrl)] = word & dbg_mask(idx);
  endtask

  task automatic check_dbg(input logic [5:0] idx, input string what);
    logic [ 2:0] status;
    logic [15:0] value;
    for (int unsigned part = 0; part < 3; part++) begin
      read_reg(idx, part, status, value);
      check(
          status === StatusDone && value === ((part < 2) ? dbg_shadow[3'(idx-IdxDbgCtrl)][16*part+:16] :
                                                16'h0000),
          $sformatf(
          "%s: debug register %02h part %0d: status %s data %04h, expected %04h",
          what,
          idx,
          part,
          status_name(
              status
          ),
          value,
          (part < 2) ? dbg_shadow[3'(idx-IdxDbgCtrl)][16*part+:16] : 16'h0000
          ));
    end
  endtask

  // Registers a random read picks from
  function automatic logic [5:0] random_reg();
    logic [5:0] idx;
    do idx = 6'(random_below(64)); while (!reg_exists(idx));
    return idx;
  endfunction

  // ---------------------------------------------------------------------------
  // jtag_tap: IDCODE, BYPASS, unknown instructions, TAP resets beside a running program
  // ---------------------------------------------------------------------------
  localparam logic [31:0] IdcodeValue = 32'h10D5_F001;
  localparam logic [4:0] CaptureIr = 5'b00001;
  localparam int TrstSettleMax = 4;

  task automatic check_idcode(input string what, output logic [31:0] idcode);
    logic [63:0] pattern;
    logic [63:0] out;
    pattern = {32'hC3A5_0F96, 32'h5A5A_F00F};
    tb_top.u_jtag.dr_scan(64, pattern, out);
    idcode = out[31:0];
    check(out[0] === 1'b1, $sformatf("%s: IDCODE %08h has bit 0 clear", what, idcode));
    check(idcode === IdcodeValue, $sformatf(
          "%s: IDCODE %08h, specified %08h", what, idcode, IdcodeValue));
    check(out[63:32] === pattern[31:0], $sformatf(
          "%s: bits after the IDCODE are %08h, expected TDI %08h", what, out[63:32], pattern[31:0]
          ));
  endtask

  task automatic check_bypass(input logic [4:0] code, input string what);
    logic [4:0] captured;
    logic [63:0] pattern;
    logic [63:0] out;
    int unsigned bits;
    tb_top.u_jtag.ir_scan(code, captured);
    bits = 8 + random_below(40);
    pattern = {random_below(1 << 31), random_below(1 << 31)};
    tb_top.u_jtag.dr_scan(bits, pattern, out);
    check(out[0] === 1'b0, $sformatf("%s (IR %02h): bypass captured %b", what, code, out[0]));
    for (int unsigned i = 1; i < bits; i++) begin
      if (out[i] !== pattern[i-1]) begin
        check(0, $sformatf(
              "%s (IR %02h): bit %0d out is %b, TDI one bit earlier was %b",
              what,
              code,
              i,
              out[i],
              pattern[i-1]
              ));
        break;
      end
    end
  endtask

  task automatic tap_case();
    logic [31:0] first;
    logic [31:0] again;
    logic [ 4:0] captured;
    logic [ 4:0] unknown       [$];
    logic [63:0] scan_out;
    int          settle_needed;

    // IEEE 1149.1 lets the first TCK edge after trst_ni move the TAP; the synchronizer of the
    // release may take some, so the clocks it needs are counted as well
    settle_needed = -1;
    for (int settle = TrstSettleMax; settle >= 0; settle--) begin
      int unsigned oe_errors;
      int unsigned capture_errors;
      oe_errors = tb_top.u_jtag.oe_errors;
      capture_errors = tb_top.u_jtag.capture_errors;
      tb_top.u_jtag.reset_trst(2, settle);
      tb_top.u_jtag.dr_scan(32, 64'h0, scan_out);
      if (scan_out[31:0] !== IdcodeValue) begin
        // the host is out of step with the TAP here, which is this check's finding alone
        tb_top.u_jtag.oe_errors = oe_errors;
        tb_top.u_jtag.capture_errors = capture_errors;
        break;
      end
      settle_needed = settle;
    end
    $display("jtag_tap: IDCODE read from %0d TMS-high clocks after the trst_ni release on",
             settle_needed);
    check(settle_needed == 0, $sformatf(
          "the TAP takes TCK clocks after the trst_ni release before it follows TMS (%0d work)",
          settle_needed
          ));

    // IDCODE is the reset instruction after trst_ni and after a TMS reset
    tb_top.u_jtag.reset_trst();
    check_idcode("IDCODE after trst_ni", first);
    $display("jtag_tap: IDCODE %08h, TCK period %0d time units", first, tb_top.u_jtag.period);
    check_bypass(IrBypass, "BYPASS");
    tb_top.u_jtag.reset_tms();
    check_idcode("IDCODE after a TMS reset", again);
    check(again === first, $sformatf(
          "IDCODE %08h after a TMS reset, %08h after trst_ni", again, first));

    // IDCODE selected by its code, and every code the specification does not list as BYPASS
    tb_top.u_jtag.ir_scan(IrBypass, captured);
    check(captured === CaptureIr, $sformatf("Capture-IR gave %b, expected %b", captured, CaptureIr
          ));
    tb_top.u_jtag.ir_scan(IrIdcode, captured);
    check(captured === CaptureIr, $sformatf("Capture-IR gave %b, expected %b", captured, CaptureIr
          ));
    check_idcode("IDCODE selected", again);
    unknown = '{5'h00, 5'h02, 5'h07, 5'h09, 5'h10, 5'h1E};
    repeat (4) begin
      logic [4:0] code;
      code = 5'(random_below(32));
      if (!(code inside {IrIdcode, IrDebug, IrBypass})) unknown.push_back(code);
    end
    foreach (unknown[i]) check_bypass(unknown[i], "unknown instruction");

    // trst_ni alone, many times in the middle of the core's run
    repeat (6) begin
      core_cycles(50 + random_below(400));
      tb_top.u_jtag.assert_trst();
      core_cycles(1 + random_below(40));
      tb_top.u_jtag.reset_trst(1);
      check_idcode("IDCODE after trst_ni in a run", again);
      check(tb_top.halted === 1'b0, "halted_o high after trst_ni");
    end

    // trst_ni in the middle of a scan of the debug register, before its Update-DR
    tb_top.u_jtag.ir_scan(IrDebug, captured);
    fork
      begin
        logic [63:0] out;
        tb_top.u_jtag.dr_scan(41, 64'({OpWriteMem, data_addr(Stop), 16'h0001}), out);
      end
      begin
        /* verilator lint_off ZERODLY */
        #(tb_top.u_jtag.period * (3 + random_below(30)));
        /* verilator lint_on ZERODLY */
        tb_top.u_jtag.assert_trst();
      end
    join_any
    disable fork;
    tb_top.u_jtag.reset_trst(2);
    core_cycles(HaltLimit);
    check(!tb_top.finished, "a write cut by trst_ni packets_before Update-DR ended the program");
    check_idcode("IDCODE after trst_ni in a scan", again);
    stop_program();
  endtask

  // ---------------------------------------------------------------------------
  // jtag_mem: memory and unit registers over JTAG while the program runs
  // ---------------------------------------------------------------------------
  localparam int unsigned MemScratch = 'h2000;  // 256 DTCM words only debug writes
  localparam int unsigned MemTable = 'h1000;  // 16 words the program reads
  localparam int unsigned MemSums = 'h1100;  // words the program stores
  localparam int unsigned MemRing = 'h1200;  // 32 words the program stores round and round
  localparam int unsigned ItcmScratch = 'h6000;  // ITCM bytes no program runs
  localparam int unsigned MemCommands = 120;

  task automatic unit_registers();
    // reset values, then written values read back
    read_unit(FeStatus, 16'h0000, "FE_STATUS");
    read_unit(NmiStatus, 16'h0000, "NMI_STATUS");
    read_unit(CntItcmC, 16'h0000, "CNT_ITCM_C");
    read_unit(CntReg, 16'h0000, "CNT_REG");
    read_unit(WdtCtrl, 16'h0000, "WDT_CTRL");
    read_unit(WdtLoad, 16'hFFFF, "WDT_LOAD");
    read_unit(ScrubCtrl, 16'h0000, "SCRUB_CTRL");
    read_unit(ScrubRate, 16'h0100, "SCRUB_RATE");
    read_unit(IcCtrl, 16'h0000, "ICCTRL");
    unit_shadow[WdtLoad]   = 16'hFFFF;
    unit_shadow[ScrubRate] = 16'h0100;
    unit_shadow[IcCtrl]    = 16'h0000;
  endtask

  task automatic counters();
    logic [31:0] cycles_first;
    logic [31:0] cycles_second;
    logic [31:0] stalls;
    longint unsigned at_first;
    longint unsigned at_second;
    longint unsigned at_stall;
    int unsigned slack;
    longint unsigned elapsed;
    read_counter(CycLo, cycles_first, at_first);
    read_counter(StallLo, stalls, at_stall);
    read_counter(CycLo, cycles_second, at_second);
    slack = 2 * tck_cycles() + 16;
    check(stalls <= cycles_second, $sformatf("STALL %0d above CYC %0d", stalls, cycles_second));
    elapsed = 64'(cycles_second - cycles_first);
    check(
        cycles_second > cycles_first && elapsed + 64'(slack) >= at_second - at_first &&
          elapsed <= at_second - at_first + 64'(slack),
        $sformatf(
        "CYC went from %0d to %0d in %0d bus cycles",
        cycles_first,
        cycles_second,
        at_second - at_first
        ));
    $display("jtag_mem: CYC %0d, then %0d after %0d cycles, STALL %0d", cycles_first,
             cycles_second, at_second - at_first, stalls);
  endtask

  // Addresses outside the memory command map answer error and touch nothing
  task automatic unmapped();
    logic [15:0] value;
    int unsigned word;
    int unsigned byte_addr;
    logic [21:0] reads[$];
    reads = '{
        data_addr('h8000),
        data_addr('h80FF),
        data_addr('h8400),
        data_addr('hBFFF),
        data_addr('hC000),
        data_addr('hFFFF),
        22'h01_0000 | data_addr(MemTable),
        22'h1F_0000 | data_addr(MemTable),
        prog_addr(ItcmScratch + 1),
        prog_addr(tb_top.ItcmBytes),
        prog_addr(tb_top.ItcmBytes + ItcmScratch),
        prog_addr('h10_0000),
        prog_addr('h1F_FFFE)
    };
    foreach (reads[i])
      expect_status(OpReadMem, reads[i], 16'h0000, StatusError, $sformatf(
                    "memory read at %06h", reads[i]));

    // writes that would land on a mapped word if address bits were dropped
    expect_status(OpWriteMem, data_addr('h8008), 16'hDEAD, StatusError, "memory write of t0");
    word = MemScratch + random_below(256);
    expect_status(OpWriteMem, 22'h01_0000 | data_addr(word), 16'hDEAD, StatusError, $sformatf(
                  "memory write at data %06h", 22'h01_0000 | data_addr(word)));
    read_dtcm(word, value);
    byte_addr = ItcmScratch + 2 * random_below(128);
    expect_status(OpWriteMem, prog_addr(byte_addr + 1), 16'hDEAD, StatusError, $sformatf(
                  "memory write at odd program byte %06h", byte_addr + 1));
    expect_status(OpWriteMem, prog_addr(tb_top.ItcmBytes + byte_addr), 16'hDEAD, StatusError,
                  $sformatf("memory write at program byte %06h", tb_top.ItcmBytes + byte_addr));
    read_itcm(byte_addr);
    read_itcm(byte_addr + 2);
  endtask

  task automatic mem_case();
    logic [15:0] value;
    logic [15:0] table_values[16];
    int unsigned register;
    int unsigned word;
    int unsigned byte_addr;
    int unsigned written_itcm[$];

    tb_top.u_jtag.reset_trst();
    foreach (table_values[i]) table_values[i] = tb_top.model_word(MemTable + i);
    unit_registers();
    unmapped();
    for (int unsigned n = 0; n < MemCommands; n++) begin
      case (random_below(
          9
      ))
        0, 1: write_dtcm(MemScratch + random_below(256), 16'(random_below(1 << 16)));
        2: read_dtcm(MemScratch + random_below(256), value);
        3: read_dtcm(MemTable + random_below(16), value);
        4: begin
          word = (random_below(2) != 0) ? MemSums + random_below(2) : MemRing + random_below(32);
          read_dtcm(word, value);
        end
        5: begin
          byte_addr = ItcmScratch + 2 * random_below(128);
          write_itcm(byte_addr, 16'(random_below(1 << 16)));
          written_itcm.push_back(byte_addr);
        end
        6: begin
          if (written_itcm.size() != 0 && random_below(2) != 0)
            byte_addr = written_itcm[random_below(written_itcm.size())];
          else byte_addr = 2 * random_below(32);  // program bytes
          read_itcm(byte_addr);
        end
        7: begin
          case (random_below(
              3
          ))
            0: register = WdtLoad;
            1: register = ScrubRate;
            default: register = IcCtrl;
          endcase
          write_unit(register, 16'(random_below(1 << 16)));
        end
        default: begin
          case (random_below(
              3
          ))
            0: register = WdtLoad;
            1: register = ScrubRate;
            default: register = IcCtrl;
          endcase
          read_unit(register, unit_shadow[register], $sformatf("register %04h", register));
        end
      endcase
      if (random_below(8) == 0) tb_top.u_jtag.idle(random_below(64));
    end
    counters();

    // the scratch words read back after the model has taken every write
    for (int unsigned w = 0; w < 8; w++) read_dtcm(MemScratch + random_below(256), value);
    stop_program();
  endtask

  // ---------------------------------------------------------------------------
  // jtag_dma: debug and a DMA burst on the bank the core reads
  // ---------------------------------------------------------------------------
  localparam int unsigned DmaHot = 'h2010;  // the word the core reads
  localparam int unsigned DmaArea = 'h2100;  // DMA burst words, same bank pair
  localparam int unsigned DebugArea = 'h2300;  // debug words, same bank pair
  localparam int unsigned DmaBeats = 128;
  localparam int unsigned DmaCommands = 12;  // debug writes, and as many reads

  longint unsigned w_gap_max = 0;
  bit w_watch = 0;

  // Longest wait of a W beat with WVALID high, from the bus monitor's sampling point
  initial begin
    longint unsigned waiting;
    waiting = 0;
    forever begin
      @(negedge tb_top.clk);
      #1;
      if (!w_watch || !tb_top.rst_n) begin
        waiting = 0;
        continue;
      end
      if (tb_top.s_axi_wvalid && !tb_top.s_axi_wready) waiting++;
      else waiting = 0;
      if (waiting > w_gap_max) w_gap_max = waiting;
    end
  end

  task automatic dma_case();
    logic [31:0] data[$];
    logic [3:0] strb[$];
    logic [15:0] value;
    int unsigned polls_max;
    int unsigned bursts;
    longint unsigned started;
    bit debug_done;

    tb_top.u_jtag.reset_trst();
    tb_top.u_dma.configure(0, 0, 0, 1'b1);
    for (int unsigned n = 0; n < DmaBeats; n++) begin
      data.push_back({16'(32'hB000 + 2 * n + 1), 16'(32'hA000 + 2 * n)});
      strb.push_back(4'b1111);
    end
    polls_max = 0;
    bursts = 0;
    debug_done = 0;
    started = tb_top.bus_cycle;
    fork
      // back-to-back bursts into the bank pair for as long as debug runs
      while (!debug_done) begin
        int unsigned tag;
        w_watch = 1;
        tag =
            tb_top.u_dma.start_write(4'd1, SlvDtcmBase + 32'(2 * DmaArea), 3'd2, 2'b01, data, strb);
        tb_top.u_dma.wait_tag(tag);
        check(!tb_top.u_dma.tag_aborted(tag) && tb_top.u_dma.tag_resp(tag, 0) == 2'b00,
              "DMA burst beside debug failed");
        bursts++;
      end
      begin
        for (int unsigned n = 0; n < DmaCommands; n++) begin
          write_dtcm(DebugArea + random_below(64), 16'(random_below(1 << 16)));
          if (tb_top.u_jtag.last_polls > polls_max) polls_max = tb_top.u_jtag.last_polls;
          read_dtcm(DebugArea + random_below(64), value);
          if (tb_top.u_jtag.last_polls > polls_max) polls_max = tb_top.u_jtag.last_polls;
        end
        debug_done = 1;
      end
    join
    w_watch = 0;
    // one debug access may go ahead of a DMA beat that has waited out the bound
    check(w_gap_max <= 64'(StarvationBound + 2), $sformatf(
          "a DMA beat waited %0d cycles beside the core and debug, bound %0d plus one debug access",
          w_gap_max,
          StarvationBound
          ));
    check(polls_max <= 2, $sformatf("a debug command stayed busy over %0d polls", polls_max));
    $display("jtag_dma: %0d bursts of %0d beats in %0d cycles beside %0d debug commands, %s",
             bursts, DmaBeats, tb_top.bus_cycle - started, 2 * DmaCommands,
             $sformatf("longest W wait %0d cycles, most busy polls %0d", w_gap_max, polls_max));
    for (int unsigned n = 0; n < 8; n++) read_dtcm(DebugArea + random_below(64), value);
    stop_program();
  endtask

  // ---------------------------------------------------------------------------
  // jtag_reset: rst_ni and trst_ni in the middle of debug commands
  // ---------------------------------------------------------------------------
  localparam int unsigned ResetScratch = 'h2400;
  localparam int unsigned ResetOut = 'h1400;

  // A write whose outcome is open: read back over JTAG and taken into the model as found
  task automatic settle_open_write(input int unsigned word, input logic [15:0] old_value,
                                   input logic [15:0] new_value, input string what);
    logic [ 2:0] status;
    logic [15:0] value;
    command(OpReadMem, data_addr(word), 16'h0000, status, value);
    check(status === StatusDone, $sformatf("%s: read back: status %s", what, status_name(status)));
    if (status !== StatusDone) return;
    check(value === old_value || value === new_value, $sformatf(
          "%s: word %04h reads %04h, neither old %04h nor new %04h",
          what,
          word,
          value,
          old_value,
          new_value
          ));
    if (value === new_value && new_value !== old_value) begin
      tb_top.iss.load_word(word, value);
      tb_top.note_change(word, value, tb_top.bus_cycle);
    end
  endtask

  task automatic reset_case();
    logic [2:0] status;
    logic [15:0] result;
    logic [15:0] old_value;
    logic [15:0] new_value;
    int unsigned word;
    int unsigned offset;
    int unsigned done_count;
    int unsigned reset_count;
    int unsigned updates_seen;

    tb_top.u_jtag.reset_trst();

    // a command wholly inside rst_ni
    fork
      tb_top.core_reset(300 * tck_cycles());
      begin
        wait (!tb_top.rst_n);
        command(OpReadMem, data_addr(ResetOut), 16'h0000, status, result);
        check(status === StatusInReset, $sformatf(
              "read in rst_ni: status %s, expected core in reset", status_name(status)));
        command(OpHalt, '0, '0, status, result);
        check(status === StatusInReset, $sformatf(
              "halt in rst_ni: status %s, expected core in reset", status_name(status)));
      end
    join
    core_cycles(100);
    check(tb_top.halted === 1'b0, "halted_o high after a halt answered core in reset");

    // rst_ni a few cycles after Update-DR, or the command's request landing on the release
    done_count  = 0;
    reset_count = 0;
    for (int unsigned n = 0; n < 12; n++) begin
      logic [ 2:0] before_status;
      logic [15:0] before_data;
      word = ResetScratch + n;
      old_value = tb_top.model_word(word);
      new_value = 16'(16'h6000 + 16'h0101 * n);
      offset = random_below(6 * tck_cycles());
      updates_seen = tb_top.u_jtag.updates;
      fork
        begin
          tb_top.u_jtag.command_scan(OpWriteMem, data_addr(word), new_value, before_status,
                                     before_data);
          tb_top.u_jtag.poll(2 + random_below(6), status, result);
        end
        begin
          if (n % 2 == 0) begin
            // reset after Update-DR
            wait (tb_top.u_jtag.updates != updates_seen);
            core_cycles(offset);
            tb_top.core_reset(4 + random_below(8));
          end else begin
            // reset released from about seven TCK clocks before Update-DR to seven after
            tb_top.core_reset((40 + random_below(15)) * tck_cycles());
          end
        end
      join
      if (status === StatusDone) done_count++;
      else if (status === StatusInReset) reset_count++;
      else
        check(0, $sformatf(
              "write %0d cut by rst_ni: status %s, expected done or core in reset",
              n,
              status_name(
                  status
              )
              ));
      // a write that answered core in reset may still have been written; either is read back
      settle_open_write(word, old_value, new_value, $sformatf("write %0d cut by rst_ni", n));
      if (status === StatusDone && tb_top.iss.get_mem(word) !== new_value)
        check(0, $sformatf("write %0d cut by rst_ni answered done but wrote nothing", n));
      core_cycles(random_below(200));
    end
    $display("jtag_reset: %0d writes around rst_ni answered done, %0d core in reset", done_count,
             reset_count);

    // trst_ni in the middle of a write, after its Update-DR
    for (int unsigned n = 0; n < 8; n++) begin
      logic [ 2:0] before_status;
      logic [15:0] before_data;
      word = ResetScratch + 'h40 + n;
      old_value = tb_top.model_word(word);
      new_value = 16'(16'h7100 + n);
      tb_top.u_jtag.command_scan(OpWriteMem, data_addr(word), new_value, before_status,
                                 before_data);
      core_cycles(random_below(2 * tck_cycles() + 4));
      tb_top.u_jtag.assert_trst();
      core_cycles(random_below(20));
      tb_top.u_jtag.reset_trst(1 + random_below(3));
      settle_open_write(word, old_value, new_value, $sformatf("write %0d cut by trst_ni", n));
      check(tb_top.halted === 1'b0, "halted_o high after trst_ni");
    end

    // the first command after trst_ni, from the first TCK edge
    tb_top.u_jtag.reset_trst(1);
    word = ResetScratch + 'h80;
    write_dtcm(word, 16'h4C4C);
    read_dtcm(word, result);
    stop_program();
  endtask

  // ---------------------------------------------------------------------------
  // jtag_run: halt, step, resume, registers, breakpoints, watchpoints, halt-on-reset
  // ---------------------------------------------------------------------------
  localparam int unsigned RunWatch = 'h1680;
  localparam int unsigned RunFrame = 'h1690;  // frame of a ccall that falls through

  // Memory commands do not reach the core registers, which register commands serve
  task automatic check_window(input string what);
    logic [5:0] idx;
    idx = random_reg();
    expect_status(OpReadMem, data_addr(int'(MmrCoreBase) + 2 * idx), 16'h0000, StatusError,
                  $sformatf("%s: memory read of %s in the window", what, reg_name(idx)));
  endtask

  // Last retired packets, seen one cycle after their W stage like the bench's monitor
  initial begin
    forever begin
      @(negedge tb_top.clk);
      if (tb_top.rst_n && tb_top.trace.valid) begin
        last_pc = tb_top.trace.pc;
        last_entry = tb_top.trace.entry;
        retired_log.push_back('{tb_top.trace.pc, tb_top.trace.entry, tb_top.trace.fault,
                                tb_top.cycle});
        if (retired_log.size() > 4096) void'(retired_log.pop_front());
        last_wrote.delete();
        for (int i = 0; i < TraceMemWrites; i++) begin
          if (tb_top.trace.mems[i].valid) last_wrote[int'(tb_top.trace.mems[i].addr)] = 1;
        end
        if (!tb_top.trace.entry && tb_top.trace.fault == FaultNone) begin
          recent_pc.push_back(tb_top.trace.pc);
          if (recent_pc.size() > 16) void'(recent_pc.pop_front());
        end
      end
    end
  end

  task automatic run_case();
    logic            [ 2:0] status;
    logic            [15:0] value;
    logic            [23:0] bp_pc;
    logic            [31:0] cycles_first;
    logic            [31:0] cycles_second;
    longint unsigned        at_first;
    longint unsigned        at_second;
    bit                     seen;

    tb_top.u_jtag.reset_trst();
    core_cycles(300);

    // register access needs the core halted
    read_reg(6'h04, 0, status, value);
    check(status === StatusNotHalted, $sformatf(
          "register read while running: status %s, expected not halted", status_name(status)));
    expect_status(OpWriteReg, reg_addr(6'h04, 0), 16'h1234, StatusNotHalted,
                  "register write while running");
    expect_status(OpWriteReg, reg_addr(IdxDbgCtrl, 0), CtrlHaltOnReset, StatusNotHalted,
                  "DBG_CTRL write while running");

    // halt, every register part against the model, some written, steps, resume
    halt_core(seen);
    if (!seen) return;
    expect_quiet(QuietCycles, "after halt");
    for (int unsigned idx = 0; idx < 64; idx++) begin
      if (!reg_exists(6'(idx))) continue;
      for (int unsigned part = 0; part < 3; part++) check_reg_part(6'(idx), part, "halted");
    end
    expect_status(OpReadReg, reg_addr(6'h04, 3), 16'h0000, StatusError, "register part 3");
    repeat (4) check_window("halted");

    // the debug counters stand still while halted
    read_counter(CycLo, cycles_first, at_first);
    read_counter(CycLo, cycles_second, at_second);
    check(cycles_second == cycles_first, $sformatf(
          "CYC went from %0d to %0d while halted", cycles_first, cycles_second));

    // debug registers hold their bits and read zero elsewhere
    for (int unsigned idx = FirstDbg; idx <= LastDbg; idx++) check_dbg(6'(idx), "reset value");
    write_dbg(IdxDbgCtrl, 0, 16'hFF80, "DBG_CTRL unheld bits");
    for (int unsigned idx = FirstDbg + 1; idx <= LastDbg; idx++) begin
      write_dbg(6'(idx), 0, 16'(random_below(1 << 16)), "debug register low part");
      write_dbg(6'(idx), 1, 16'(random_below(1 << 16)), "debug register high part");
    end
    for (int unsigned idx = FirstDbg; idx <= LastDbg; idx++) check_dbg(6'(idx), "written");

    write_reg16(6'h05, 16'h0F0F, "halted");
    write_reg16(6'h06, 16'h2233, "halted");
    for (int unsigned n = 0; n < 12; n++) begin
      step_core($sformatf("step %0d", n));
      check_reg(6'h04, $sformatf("step %0d", n));
      check_reg(6'h05, $sformatf("step %0d", n));
      check_reg(6'h06, $sformatf("step %0d", n));
      check_reg(random_reg(), $sformatf("step %0d", n));
    end
    expect_status(OpHalt, '0, '0, StatusDone, "halt while halted");
    expect_quiet(QuietCycles, "after a second halt");

    // breakpoint at a loop packet that retired lately, other than the one the core halts at
    bp_pc = tb_top.iss.pc;
    foreach (recent_pc[i]) if (recent_pc[i] != tb_top.iss.pc) bp_pc = recent_pc[i];
    write_dbg(IdxBp0, 0, bp_pc[15:0], "breakpoint");
    write_dbg(IdxBp0, 1, 16'(bp_pc[23:16]), "breakpoint");
    write_dbg(IdxDbgCtrl, 0, CtrlBp0, "breakpoint on");
    resume_core_for_event("breakpoint", seen);
    if (seen)
      check(tb_top.iss.pc == bp_pc, $sformatf(
            "breakpoint at %06h: halted with the next packet at %06h", bp_pc, tb_top.iss.pc));

    // watchpoint on the word that one store of the loop writes, exact compare, and one on the
    // frame of the loop's ccall, which falls through and so never matches
    write_dbg(IdxWp0, 0, 16'(RunWatch), "watchpoint");
    write_dbg(IdxWp0, 1, 16'h0000, "watchpoint mask");
    write_dbg(IdxWp1, 0, 16'(RunFrame), "frame watchpoint");
    write_dbg(IdxWp1, 1, 16'h0000, "frame watchpoint mask");
    write_dbg(IdxDbgCtrl, 0, CtrlWp0 | CtrlWp1, "watchpoints on");
    resume_core_for_event("watchpoint", seen);
    if (seen) begin
      step_core("step after the watchpoint");
      check(
          last_wrote.exists(RunWatch), $sformatf(
          "the packet at %06h after the watchpoint halt did not store word %04h", last_pc, RunWatch
          ));
    end

    // halt-on-reset: the core halts before the first packet after rst_ni, and the debug
    // registers keep their values through it
    write_dbg(IdxDbgCtrl, 0, CtrlHaltOnReset, "halt-on-reset");
    tb_top.core_reset(10);
    core_cycles(100);
    check(tb_top.halted === 1'b1, "halt-on-reset: halted_o low after rst_ni");
    if (tb_top.halted === 1'b1) begin
      expect_quiet(QuietCycles, "halt-on-reset");
      for (int unsigned idx = FirstDbg; idx <= LastDbg; idx++) check_dbg(6'(idx), "after rst_ni");
      step_core("first step after reset");
      check(last_pc == 24'h000000, $sformatf(
            "halt-on-reset: first packet at %06h, expected the boot address", last_pc));
      write_dbg(IdxDbgCtrl, 0, 16'h0000, "halt-on-reset off");
      resume_core();
    end

    // trst_ni clears the debug registers
    tb_top.u_jtag.reset_trst();
    halt_core(seen);
    if (seen) begin
      dbg_shadow = '{default: '0};
      for (int unsigned idx = FirstDbg; idx <= LastDbg; idx++) check_dbg(6'(idx), "after trst_ni");
      resume_core();
    end
    hold_watchdog = 0;
    core_cycles(2000);
    stop_program();
  endtask

  // Resumes and waits for a halt that a breakpoint or watchpoint causes
  task automatic resume_core_for_event(input string what, output bit seen);
    expect_status(OpResume, '0, '0, StatusDone, $sformatf("resume to the %s", what));
    tb_top.last_retire = tb_top.cycle;
    seen = 0;
    for (int unsigned n = 0; n < 20000; n++) begin
      @(negedge tb_top.clk);
      if (tb_top.halted === 1'b1 && n > 8) begin
        seen = 1;
        break;
      end
    end
    check(seen, $sformatf("%s: no halt within 20000 cycles of resuming", what));
    if (seen) expect_quiet(QuietCycles, what);
  endtask

  // ---------------------------------------------------------------------------
  // jtag_regs: DU and AGU registers written at a breakpoint, read right behind the resume
  // ---------------------------------------------------------------------------
  localparam int unsigned RegsRounds = 6;
  localparam int unsigned RegsData = 'h1500;  // 16 words that the program initializes

  // One part of a register written while halted; the model and the trace shadow follow
  task automatic write_reg_part(input logic [5:0] idx, input int unsigned part,
                                input logic [15:0] value, input string what);
    logic [ 2:0] status;
    logic [15:0] result;
    logic [47:0] word;
    command(OpWriteReg, reg_addr(idx, part), value, status, result);
    check(status === StatusDone, $sformatf(
          "%s: write of %s part %0d: status %s", what, reg_name(idx), part, status_name(status)));
    if (status !== StatusDone) return;
    word = 48'(tb_top.iss.regs[idx]);
    word[16*part+:16] = value;
    tb_top.iss.regs[idx] = 40'(word) & reg_mask(idx);
    tb_top.shadow_regs[idx] = tb_top.iss.regs[idx];
  endtask

  // Pointers stay inside their circular buffers within the program's 16 words, so every value
  // drawn keeps the loop's accesses on initialized words
  task automatic write_regs_round(input string what);
    int unsigned start;
    int unsigned size;
    for (int unsigned part = 0; part < 3; part++)
      write_reg_part(6'h00, part, 16'(random_below(1 << 16)), what);  // a0
    write_reg_part(6'h04, 0, 16'(1 + random_below(3)), what);  // t0, the step of r3
    write_reg_part(6'h13, 0, 16'(random_below(1 << 16)), what);  // trn0
    write_reg_part(6'h15, 0, 16'(random_below(1 << 16)), what);  // st0
    start = RegsData + random_below(4);
    size  = 4 + random_below(9);
    write_reg_part(6'h32, 0, 16'(start), what);  // bsa2
    write_reg_part(6'h22, 0, 16'(size), what);  // bk2
    write_reg_part(6'h0A, 0, 16'(start + random_below(size)), what);  // r2
    write_reg_part(6'h0B, 0, 16'(RegsData + 8 + random_below(8)), what);  // r3
    start = RegsData + random_below(4);
    size  = 4 + random_below(9);
    write_reg_part(6'h38, 0, 16'(start), what);  // bsac
    write_reg_part(6'h28, 0, 16'(size), what);  // bkc
    write_reg_part(6'h10, 0, 16'(start + random_below(size)), what);  // c
    write_reg_part(6'h17, 0, 16'(16'h0004 | 16'(random_below(2) << 3) | 16'(random_below(2) << 8)),
                   what);  // st2, r2 circular
  endtask

  // The registers that a round writes, with a1 and t2, which the loop writes from them
  localparam logic [5:0] RegsChecked[14] = '{
      6'h00,
      6'h01,
      6'h04,
      6'h06,
      6'h13,
      6'h15,
      6'h32,
      6'h22,
      6'h0A,
      6'h0B,
      6'h38,
      6'h28,
      6'h10,
      6'h17
  };

  task automatic check_regs_round(input string what);
    foreach (RegsChecked[i]) begin
      for (int unsigned part = 0; part < ((reg_width(RegsChecked[i]) > 16) ? 3 : 1); part++) begin
        check_reg_part(RegsChecked[i], part, what);
      end
    end
  endtask

  task automatic regs_case();
    logic [23:0] loop_pc;
    bit seen;
    tb_top.u_jtag.reset_trst();
    core_cycles(300);
    halt_core(seen);
    if (!seen) return;
    loop_pc = table_pc(0);
    set_breakpoint(0, loop_pc);
    write_dbg(IdxDbgCtrl, 0, CtrlBp0, "breakpoint on");
    resume_core_for_event("first breakpoint", seen);
    for (int unsigned round = 0; round < RegsRounds && seen; round++) begin
      check(tb_top.iss.pc == loop_pc, $sformatf(
            "round %0d: halted with the next packet at %06h", round, tb_top.iss.pc));
      write_regs_round($sformatf("round %0d", round));
      check_regs_round($sformatf("round %0d, written", round));
      // odd rounds step the first packet behind the writes, even ones resume into it
      if (round % 2 == 1) begin
        step_core($sformatf("round %0d step", round));
        check_regs_round($sformatf("round %0d, stepped", round));
      end
      resume_core_for_event($sformatf("breakpoint of round %0d", round), seen);
      if (seen) check_regs_round($sformatf("round %0d, one pass later", round));
    end
    write_dbg(IdxDbgCtrl, 0, 16'h0000, "breakpoint off");
    resume_core();
    stop_program();
  endtask

  // ---------------------------------------------------------------------------
  // jtag_step: a random program stepped, with registers read over JTAG against the model
  // ---------------------------------------------------------------------------
  localparam int unsigned StepRounds = 6;
  localparam int unsigned StepsPerRound = 8;

  task automatic step_case();
    bit seen;
    tb_top.u_jtag.reset_trst();
    for (int unsigned round = 0; round < StepRounds && !tb_top.finished; round++) begin
      core_cycles(random_below(600));
      if (tb_top.finished) break;
      halt_core(seen);
      if (!seen) return;
      for (int unsigned n = 0; n < StepsPerRound && !tb_top.finished; n++) begin
        step_core($sformatf("round %0d step %0d", round, n));
        repeat (3) check_reg(random_reg(), $sformatf("round %0d step %0d", round, n));
      end
      resume_core();
    end
    hold_watchdog = 0;
  endtask

  // ---------------------------------------------------------------------------
  // SHARED BY THE CASES BELOW
  // ---------------------------------------------------------------------------
  localparam int unsigned PcTable = 'h3F80;  // packet addresses a program leaves for the bench
  localparam int unsigned Vectors = 'h4000;  // vbr of the programs
  localparam int unsigned WatchLimit = 20000;  // cycles a case waits for the program
  localparam int unsigned FeAddrLo = 'h8201;
  localparam int unsigned FeAddrHi = 'h8202;
  localparam int unsigned FeClear = 'h8204;
  localparam int unsigned CntItcmU = 'h8211;
  localparam int unsigned CntTag = 'h8212;
  localparam int unsigned CntData = 'h8213;
  localparam int unsigned CntAxi = 'h8215;
  localparam int unsigned CntDtcmU = 'h8230;

  function automatic logic [23:0] table_pc(int unsigned n);
    return 24'(tb_top.model_word(PcTable + n));
  endfunction

  function automatic logic [23:0] vector(int unsigned slot);
    return 24'(Vectors + VectorSlotBytes * slot);
  endfunction

  task automatic set_breakpoint(input int unsigned n, input logic [23:0] pc);
    write_dbg(6'(IdxBp0 + n), 0, pc[15:0], $sformatf("BP%0d", n));
    write_dbg(6'(IdxBp0 + n), 1, 16'(pc[23:16]), $sformatf("BP%0d", n));
  endtask

  task automatic wait_packets(input int unsigned count);
    for (int unsigned n = 0; n < WatchLimit && tb_top.packets < count; n++) core_cycles(1);
    check(tb_top.packets >= count, $sformatf("the program retired only %0d of %0d packets",
                                             tb_top.packets, count));
  endtask

  // Waits for a DTCM word of the model, which follows the retired packets
  task automatic wait_model_word(input int unsigned word, input logic [15:0] value,
                                 input string what);
    for (int unsigned n = 0; n < WatchLimit && tb_top.model_word(word) != value; n++)
      core_cycles(1);
    check(tb_top.model_word(word) == value, $sformatf(
          "%s: word %04h holds %04h, expected %04h", what, word, tb_top.model_word(word), value));
  endtask

  function automatic string record_text(retired_t record);
    return $sformatf("%06h%s fault %0d", record.pc, record.entry ? " entry" : "", record.fault);
  endfunction

  // One step, with the records it retired; a packet that faults or traps brings its entry
  task automatic step_records(input string what, output retired_t records[$]);
    bit seen;
    retired_log.delete();
    expect_status(OpStep, '0, '0, StatusDone, what);
    wait_halted(what, seen);
    core_cycles(QuietCycles);
    records = retired_log;
  endtask

  localparam logic [23:0] AnyPc = 24'hFFFFFF;

  // A step that retires exactly one program packet, at pc unless AnyPc, with no fault and no
  // entry
  task automatic step_plain(input string what, input logic [23:0] pc = AnyPc);
    retired_t records[$];
    step_records(what, records);
    if (records.size() != 1 || records[0].entry || records[0].fault != FaultNone) begin
      string text;
      text = "";
      foreach (records[i]) text = {text, " ", record_text(records[i])};
      check(0, $sformatf("%s: retired%s, expected one program packet", what, text));
    end else if (pc != AnyPc) begin
      check(records[0].pc == pc, $sformatf(
            "%s: retired the packet at %06h, expected %06h", what, records[0].pc, pc));
    end
  endtask

  // Runs for a while after a resume and expects no halt
  task automatic run_without_halt(input int unsigned cycles_count, input string what);
    int unsigned packets_before;
    bit halted_seen;
    expect_status(OpResume, '0, '0, StatusDone, $sformatf("resume for %s", what));
    core_cycles(4);
    tb_top.last_retire = tb_top.cycle;
    hold_watchdog = 0;
    packets_before = tb_top.packets;
    halted_seen = 0;
    for (int unsigned n = 0; n < cycles_count && !halted_seen; n++) begin
      @(negedge tb_top.clk);
      halted_seen = tb_top.halted === 1'b1;
    end
    check(!halted_seen, $sformatf("%s: the core halted with the next packet at %06h", what,
                                  tb_top.iss.pc));
    check(tb_top.packets > packets_before + 100, $sformatf(
          "%s: only %0d packets retired", what, tb_top.packets - packets_before));
    if (halted_seen) resume_core();
  endtask

  // ---------------------------------------------------------------------------
  // jtag_irq: lines raised while the core is halted and while it steps
  // ---------------------------------------------------------------------------
  localparam int unsigned IrqEdge = 3;  // priority 3
  localparam int unsigned IrqLevel = 4;  // priority 5
  localparam int unsigned Ipend0 = 'h8140;
  localparam int unsigned Irun = 'h8144;
  localparam int unsigned IrqSteps = 4;

  task automatic check_entries(input int unsigned edge_count, input int unsigned level_count,
                               input string what);
    check(tb_top.u_irq_check.entries[IrqEdge] == edge_count && tb_top.u_irq_check.entries[
          IrqLevel] == level_count, $sformatf(
          "%s: line %0d entered %0d times and line %0d %0d times, expected %0d and %0d",
          what,
          IrqEdge,
          tb_top.u_irq_check.entries[IrqEdge],
          IrqLevel,
          tb_top.u_irq_check.entries[IrqLevel],
          edge_count,
          level_count
          ));
  endtask

  // A held line drops after a time-out of the source model, so it is raised again
  function automatic void hold_level();
    tb_top.u_irq_source.raise_line(IrqLevel, 0, 1'b0, 0);
  endfunction

  task automatic wait_entries(input int unsigned edge_count, input int unsigned level_count);
    for (int unsigned n = 0; n < WatchLimit; n++) begin
      if (tb_top.u_irq_check.entries[IrqEdge] >= edge_count &&
          tb_top.u_irq_check.entries[IrqLevel] >= level_count)
        break;
      core_cycles(1);
    end
    core_cycles(QuietCycles);
  endtask

  task automatic irq_case();
    bit seen;
    int unsigned level_first;
    int unsigned updates_seen;

    tb_top.u_jtag.reset_trst();
    wait_packets(20);
    for (int unsigned n = 0; n < WatchLimit && tb_top.iss.st1_bit(St1Intm); n++) core_cycles(1);

    // both lines raised while halted: pending, not entered, and not taken by steps
    halt_core(seen);
    if (!seen) return;
    tb_top.u_irq_source.raise_line(IrqEdge, 0, 1'b1, 3);
    hold_level();
    expect_quiet(QuietCycles, "lines raised while halted");
    read_unit(Ipend0, 16'((1 << IrqEdge) | (1 << IrqLevel)), "IPEND[0] while halted");
    read_unit(Irun, 16'h0000, "IRUN while halted");
    check_entries(0, 0, "halted");
    for (int unsigned n = 0; n < IrqSteps; n++) begin
      hold_level();
      step_plain($sformatf("step %0d with both lines pending", n));
    end
    check_entries(0, 0, "after the steps");

    // after the resume the level line goes first, by its priority
    hold_level();
    retired_log.delete();
    resume_core();
    wait_entries(1, 1);
    check_entries(1, 1, "after the resume");
    level_first = 0;
    foreach (retired_log[i]) begin
      if (!retired_log[i].entry) continue;
      if (retired_log[i].pc == vector(FirstIrqSlot + IrqLevel)) level_first = 1;
      break;
    end
    check(level_first == 1, $sformatf(
          "after the resume: the first entry is not line %0d, the higher priority", IrqLevel));

    // an edge that arrives while a step runs waits for the resume
    for (int unsigned round = 0; round < 3; round++) begin
      halt_core(seen);
      if (!seen) return;
      updates_seen = tb_top.u_jtag.updates;
      fork
        step_plain($sformatf("step %0d with an edge arriving", round));
        begin
          wait (tb_top.u_jtag.updates != updates_seen);
          core_cycles(random_below(12));
          tb_top.u_irq_source.raise_line(IrqEdge, 0, 1'b1, 3);
        end
      join
      step_plain($sformatf("step %0d after the edge", round));
      check_entries(1 + round, 1, $sformatf("step %0d with an edge arriving", round));
      read_unit(Ipend0, 16'(1 << IrqEdge), "IPEND[0] after the steps");
      resume_core();
      wait_entries(2 + round, 1);
      check_entries(2 + round, 1, $sformatf("resume %0d after an edge in a step", round));
    end
    hold_watchdog = 0;
    stop_program();
  endtask

  // ---------------------------------------------------------------------------
  // jtag_fault: steps of a faulting and a trapping packet, a breakpoint behind a fault
  // ---------------------------------------------------------------------------
  localparam int unsigned FaultCount = 'h0100;

  // A step of a packet that faults or traps runs its entry, and the core halts before the
  // handler's first packet
  task automatic step_into_entry(input logic [23:0] pc, input fault_e slot, input string what);
    retired_t records[$];
    string text;
    step_records(what, records);
    text = "";
    foreach (records[i]) text = {text, " ", record_text(records[i])};
    check(records.size() == 2 && records[0].pc == pc && !records[0].entry &&
          records[0].fault == slot && records[1].entry && records[1].pc == vector(int'(slot)),
          $sformatf(
          "%s: retired%s, expected %06h fault %0d and the entry at %06h",
          what,
          text,
          pc,
          slot,
          vector(int'(slot))
          ));
    check(tb_top.iss.pc == vector(int'(slot)), $sformatf(
          "%s: halted with the next packet at %06h, expected the handler at %06h",
          what,
          tb_top.iss.pc,
          vector(int'(slot))
          ));
    step_plain($sformatf("%s, the handler's first packet", what), vector(int'(slot)));
  endtask

  task automatic fault_case();
    bit seen;
    logic [23:0] fault_pc;
    logic [23:0] behind_pc;
    logic [23:0] resume_pc;
    logic [23:0] trap_pc;
    logic [15:0] faults_before;

    tb_top.u_jtag.reset_trst();
    wait_packets(40);
    fault_pc  = table_pc(0);
    behind_pc = table_pc(1);
    resume_pc = table_pc(2);
    trap_pc   = table_pc(3);
    halt_core(seen);
    if (!seen) return;

    // halted before the faulting packet, then one step
    set_breakpoint(0, fault_pc);
    write_dbg(IdxDbgCtrl, 0, CtrlBp0, "breakpoint on the faulting packet");
    resume_core_for_event("breakpoint on the faulting packet", seen);
    if (!seen) return;
    check(tb_top.iss.pc == fault_pc, $sformatf(
          "breakpoint at %06h: halted with the next packet at %06h", fault_pc, tb_top.iss.pc));
    step_into_entry(fault_pc, FaultDataAccess, "step of the faulting packet");

    // the same for the trap
    set_breakpoint(0, trap_pc);
    resume_core_for_event("breakpoint on the trap", seen);
    if (!seen) return;
    check(tb_top.iss.pc == trap_pc, $sformatf(
          "breakpoint at %06h: halted with the next packet at %06h", trap_pc, tb_top.iss.pc));
    step_into_entry(trap_pc, FaultTrap, "step of the trap");

    // the packet behind the fault never runs, so its breakpoint never halts
    set_breakpoint(0, behind_pc);
    faults_before = tb_top.model_word(FaultCount);
    run_without_halt(6000, "breakpoint behind the faulting packet");
    check(tb_top.model_word(FaultCount) > faults_before + 4, $sformatf(
          "breakpoint behind the faulting packet: %0d faults taken meanwhile",
          tb_top.model_word(FaultCount) - faults_before));

    // the handler's return target does halt
    halt_core(seen);
    if (!seen) return;
    set_breakpoint(1, resume_pc);
    write_dbg(IdxDbgCtrl, 0, CtrlBp0 | (CtrlBp0 << 1), "breakpoints behind the fault and after it");
    resume_core_for_event("breakpoint after the fault handler", seen);
    if (!seen) return;
    check(tb_top.iss.pc == resume_pc, $sformatf(
          "breakpoint at %06h: halted with the next packet at %06h", resume_pc, tb_top.iss.pc));
    write_dbg(IdxDbgCtrl, 0, 16'h0000, "breakpoints off");
    resume_core();
    hold_watchdog = 0;
    stop_program();
  endtask

  // ---------------------------------------------------------------------------
  // jtag_bp_path: breakpoints on the wrong paths of mispredicted branches
  // ---------------------------------------------------------------------------
  localparam int unsigned PathPasses = 'h0100;

  task automatic bp_path_case();
    bit seen;
    logic [23:0] over_pc;
    logic [15:0] passes_before;

    tb_top.u_jtag.reset_trst();
    wait_packets(20);
    halt_core(seen);
    if (!seen) return;
    set_breakpoint(0, table_pc(0));
    set_breakpoint(1, table_pc(1));
    write_dbg(IdxDbgCtrl, 0, CtrlBp0 | (CtrlBp0 << 1), "breakpoints on both wrong paths");
    passes_before = tb_top.model_word(PathPasses);
    run_without_halt(8000, "breakpoints on wrong paths");
    check(tb_top.model_word(PathPasses) > passes_before + 8, $sformatf(
          "breakpoints on wrong paths: only %0d passes meanwhile",
          tb_top.model_word(PathPasses) - passes_before));

    // a breakpoint on the right path of the forward branch halts
    halt_core(seen);
    if (!seen) return;
    over_pc = table_pc(2);
    set_breakpoint(2, over_pc);
    write_dbg(IdxDbgCtrl, 0, CtrlBp0 | (CtrlBp0 << 1) | (CtrlBp0 << 2), "breakpoint on the target");
    resume_core_for_event("breakpoint on the branch target", seen);
    if (!seen) return;
    check(tb_top.iss.pc == over_pc, $sformatf(
          "breakpoint at %06h: halted with the next packet at %06h", over_pc, tb_top.iss.pc));
    step_plain("step from the branch target", over_pc);
    write_dbg(IdxDbgCtrl, 0, 16'h0000, "breakpoints off");
    resume_core();
    hold_watchdog = 0;
    stop_program();
  endtask

  // ---------------------------------------------------------------------------
  // jtag_ecc: debug reads of uncorrectable DTCM and ITCM words
  // ---------------------------------------------------------------------------
  localparam int unsigned EccWord = 'h2234;  // even word of its pair, never read by the program
  localparam int unsigned EccItcmByte = 'h6800;  // ITCM word no packet runs
  localparam int unsigned EccNmiCount = 'h3F10;
  localparam logic [15:0] KindDmaDtcm = 16'h8601;  // valid, kind 6, source 1
  localparam logic [15:0] KindDmaItcm = 16'h8600;  // valid, kind 6, source 0
  localparam int unsigned BankBits = $clog2(DTCM_BANKS);
  localparam int unsigned AddrBits = $clog2(DTCM_KB * 512);
  localparam int unsigned ItcmAddrBits = $clog2(ITCM_KB * 256);
  localparam int unsigned ItcmWidth = ImemCheckWidth + 32;

  task automatic wait_nmi_entries(input int unsigned count, input string what);
    for (int unsigned n = 0; n < 4000 && (tb_top.nmi_entries < count || tb_top.err_nmi); n++)
      core_cycles(1);
    check(tb_top.nmi_entries == count, $sformatf(
          "%s: %0d error NMI entries, expected %0d", what, tb_top.nmi_entries, count));
    check(tb_top.err_nmi === 1'b0, $sformatf(
          "%s: err_nmi_o still high, the handler did not clear NMI_STATUS", what));
  endtask

  task automatic expect_error_read(input logic [21:0] addr, input string what);
    expect_status(OpReadMem, addr, 16'h0000, StatusError, what);
  endtask

`ifndef TB_GATE
  task automatic ecc_case();
    logic [BankBits-1:0] bank;
    int unsigned row;
    logic [15:0] value;
    logic [ItcmWidth-1:0] itcm_clean;
    logic [ItcmWidth-1:0] itcm_upset;
    int unsigned itcm_word;

    tb_top.u_jtag.reset_trst();
    wait_packets(20);

    // DTCM word with two flipped bits
    tb_top.dtcm_place(AddrBits'(EccWord), bank, row);
    tb_top.flip_dtcm_bits(EccWord, 22'(1 << 2 | 1 << 11));
    tb_top.dtcm_poisoned[EccWord] = 1;
    expect_error_read(data_addr(EccWord), "debug read of an uncorrectable DTCM word");
    wait_nmi_entries(1, "debug read of an uncorrectable DTCM word");
    read_unit(CntDtcmU + int'(bank), 16'h0001, $sformatf("CNT_DTCM_U[%0d]", bank));
    read_unit(FeStatus, KindDmaDtcm, "FE_STATUS (valid, kind 6, DTCM)");
    read_unit(FeAddrLo, 16'(EccWord), "FE_ADDR_LO");
    read_unit(FeAddrHi, 16'(bank) << 8, "FE_ADDR_HI");
    wait_model_word(EccNmiCount, 16'h0001, "NMI handler");

    // the other word of the pair answers error too, and the error is the upset word's
    write_unit(FeClear, 16'h0001);
    write_unit(CntDtcmU + int'(bank), 16'h0000);
    read_fe_valid(1'b0, "FE_STATUS after FE_CLEAR");
    expect_error_read(data_addr(EccWord + 1), "debug read of the word beside an uncorrectable one");
    wait_nmi_entries(2, "debug read of the word beside an uncorrectable one");
    read_unit(CntDtcmU + int'(bank), 16'h0001, $sformatf("CNT_DTCM_U[%0d] after the pair read",
                                                         bank));
    read_unit(FeStatus, KindDmaDtcm, "FE_STATUS after the pair read");
    read_unit(FeAddrLo, 16'(EccWord), "FE_ADDR_LO after the pair read");

    // a debug write repairs the word
    write_unit(FeClear, 16'h0001);
    write_unit(CntDtcmU + int'(bank), 16'h0000);
    write_dtcm(EccWord, 16'h6A6A);
    read_dtcm(EccWord, value);
    read_dtcm(EccWord + 1, value);
    read_unit(CntDtcmU + int'(bank), 16'h0000, "CNT_DTCM_U after the repair");
    read_fe_valid(1'b0, "FE_STATUS after the repair");

    // ITCM word with two flipped bits: both halves answer error, and a write over it is refused
    itcm_word  = EccItcmByte / 4;
    itcm_clean = tb_top.u_dut.gen_tile[0].u_tile.u_itcm.u_sram.peek(ItcmAddrBits'(itcm_word));
    itcm_upset = itcm_clean ^ ItcmWidth'(1 << 3 | 1 << 20);
    tb_top.u_dut.gen_tile[0].u_tile.u_itcm.u_sram.poke(ItcmAddrBits'(itcm_word), itcm_upset);
    expect_error_read(prog_addr(EccItcmByte), "debug read of an uncorrectable ITCM word");
    wait_nmi_entries(3, "debug read of an uncorrectable ITCM word");
    read_unit(CntItcmU, 16'h0001, "CNT_ITCM_U");
    read_unit(FeStatus, KindDmaItcm, "FE_STATUS (valid, kind 6, ITCM)");
    read_unit(FeAddrLo, 16'(itcm_word), "FE_ADDR_LO (ITCM word)");
    read_unit(FeAddrHi, 16'h0000, "FE_ADDR_HI (ITCM word)");
    write_unit(FeClear, 16'h0001);
    expect_error_read(prog_addr(EccItcmByte + 2), "debug read of the upper half");
    wait_nmi_entries(4, "debug read of the upper half");
    read_unit(CntItcmU, 16'h0002, "CNT_ITCM_U after the upper half");
    read_unit(FeStatus, KindDmaItcm, "FE_STATUS after the upper half");
    expect_status(OpWriteMem, prog_addr(EccItcmByte), 16'h1234, StatusError,
                  "debug write over an uncorrectable ITCM word");
    core_cycles(QuietCycles);
    check(tb_top.u_dut.gen_tile[0].u_tile.u_itcm.u_sram.peek(ItcmAddrBits'(itcm_word)) === itcm_upset,
          "a debug write over an uncorrectable ITCM word changed it");
    for (int unsigned n = 0; n < 4000 && tb_top.err_nmi; n++) core_cycles(1);
    tb_top.u_dut.gen_tile[0].u_tile.u_itcm.u_sram.poke(ItcmAddrBits'(itcm_word), itcm_clean);
    read_itcm(EccItcmByte);
    stop_program();
  endtask
`else
  // The gate netlist has no ITCM RAM instance to upset
  task automatic ecc_case();
    check(0, "jtag_ecc upsets the ITCM RAM by hierarchy, which the gate build does not have");
  endtask
`endif

  // ---------------------------------------------------------------------------
  // jtag_itcm: DMA against fetch and debug on the ITCM
  // ---------------------------------------------------------------------------
  localparam int unsigned ItcmDmaArea = 'h7000;  // DMA bytes, no packet runs them
  localparam int unsigned ItcmDebugArea = 'h6000;  // debug bytes, no packet runs them
  localparam int unsigned ItcmBeats = 32;
  localparam int unsigned ItcmCommands = 16;
  localparam int unsigned MergeCycles = 2;  // the read and write of a merge beyond one access

  // Back-to-back DMA bursts into the ITCM beside debug commands, the longest W wait returned
  task automatic itcm_phase(input bit dma_partial, input bit debug_writes, input string what,
                            output longint unsigned longest);
    logic [31:0] data[$];
    logic [3:0] strb[$];
    bit debug_done;
    int unsigned bursts;
    for (int unsigned n = 0; n < ItcmBeats; n++) begin
      data.push_back(32'(32'h5A00_0000 + 32'h0001_0203 * n));
      if (!dma_partial) strb.push_back(4'b1111);
      else strb.push_back((n % 2 == 0) ? 4'b0011 : 4'b1100);
    end
    debug_done = 0;
    bursts = 0;
    w_gap_max = 0;
    fork
      while (!debug_done) begin
        int unsigned tag;
        w_watch = 1;
        tag = tb_top.u_dma.start_write(4'd3, SlvItcmBase + 32'(ItcmDmaArea + 4 * ItcmBeats *
                                                                (bursts % 4)), 3'd2, 2'b01, data,
                                       strb);
        tb_top.u_dma.wait_tag(tag);
        check(!tb_top.u_dma.tag_aborted(tag) && tb_top.u_dma.tag_resp(tag, 0) == 2'b00,
              $sformatf("%s: DMA burst into the ITCM failed", what));
        bursts++;
      end
      begin
        for (int unsigned n = 0; n < ItcmCommands; n++) begin
          int unsigned byte_addr;
          byte_addr = ItcmDebugArea + 2 * random_below(128);
          if (debug_writes) write_itcm(byte_addr, 16'(random_below(1 << 16)));
          else read_itcm(byte_addr);
        end
        debug_done = 1;
      end
    join
    w_watch = 0;
    longest = w_gap_max;
    $display("jtag_itcm: %s: %0d bursts of %0d beats, longest W wait %0d cycles", what, bursts,
             ItcmBeats, longest);
  endtask

  task automatic itcm_case();
    longint unsigned longest;
    tb_top.u_jtag.reset_trst();
    tb_top.u_dma.configure(0, 0, 0, 1'b1);
    wait_packets(40);

    // the starvation bound plus one debug access ahead, as on the DTCM
    itcm_phase(1'b0, 1'b0, "word writes beside debug reads", longest);
    check(longest <= 64'(StarvationBound + 2), $sformatf(
          "a DMA beat into the ITCM waited %0d cycles beside fetch and debug reads, bound %0d %s",
          longest, StarvationBound, "plus one debug access"));

    // a debug write ahead is a read, merge and write
    itcm_phase(1'b0, 1'b1, "word writes beside debug writes", longest);
    check(longest <= 64'(StarvationBound) + 64'(2 + MergeCycles), $sformatf(
          "a DMA beat into the ITCM waited %0d cycles beside fetch and debug writes, bound %0d %s",
          longest, StarvationBound, "plus the merge of one debug write"));

    // each half-word beat is a merge of its own, and the next beat waits behind it
    itcm_phase(1'b1, 1'b0, "half-word writes beside debug reads", longest);
    check(longest <= 64'(StarvationBound) + 64'(2 + MergeCycles), $sformatf(
          "a DMA beat into the ITCM waited %0d cycles behind a merge, bound %0d %s",
          longest, StarvationBound, "plus one debug access and one merge"));
    stop_program();
  endtask

  // ---------------------------------------------------------------------------
  // jtag_fetch_error: a fetch bus error and cache code errors in the error unit
  // ---------------------------------------------------------------------------
  localparam int unsigned FetchGo = 'h3F01;
  localparam int unsigned FetchFaults = 'h0100;
  localparam logic [23:0] FetchBadPc = 24'h10_0200;  // first byte of the beat answering SLVERR
  localparam logic [23:0] CacheDataPc = 24'h10_0110;  // words of the second loop
  localparam logic [23:0] CacheTagPc = 24'h10_0124;
  localparam int unsigned CacheSets = 256;  // ICACHE_KB 8, 16-byte lines, two ways
  localparam int unsigned CacheLineWords = 4;

  bit nmi_watch = 0;
  bit nmi_seen = 0;

  initial begin
    forever begin
      @(negedge tb_top.clk);
      if (nmi_watch && tb_top.err_nmi === 1'b1) nmi_seen = 1;
    end
  end

  function automatic logic [31:0] program_word(logic [23:0] pc);
    return {tb_top.iss.pbyte(pc + 3), tb_top.iss.pbyte(pc + 2), tb_top.iss.pbyte(pc + 1),
            tb_top.iss.pbyte(pc)};
  endfunction

`ifndef TB_GATE
  // The way whose data RAM holds the word at pc, -1 if neither does. The layout (a row per
  // line word, data in the low 32 bits) is the one tb_upset assumes.
  function automatic int cache_way(logic [23:0] pc);
    int unsigned row;
    row = (int'(pc) / 4) % (CacheSets * CacheLineWords);
    if (tb_top.u_dut.gen_tile[0].u_tile.u_icache.gen_way[0].u_data.mem_q[row][31:0] == program_word(pc)) return 0;
    if (tb_top.u_dut.gen_tile[0].u_tile.u_icache.gen_way[1].u_data.mem_q[row][31:0] == program_word(pc)) return 1;
    return -1;
  endfunction

  function automatic bit flip_cache_data(logic [23:0] pc);
    int unsigned row;
    int way;
    row = (int'(pc) / 4) % (CacheSets * CacheLineWords);
    way = cache_way(pc);
    if (way == 0)
      tb_top.u_dut.gen_tile[0].u_tile.u_icache.gen_way[0].u_data.mem_q[row][5] =
          ~tb_top.u_dut.gen_tile[0].u_tile.u_icache.gen_way[0].u_data.mem_q[row][5];
    else if (way == 1)
      tb_top.u_dut.gen_tile[0].u_tile.u_icache.gen_way[1].u_data.mem_q[row][5] =
          ~tb_top.u_dut.gen_tile[0].u_tile.u_icache.gen_way[1].u_data.mem_q[row][5];
    return way >= 0;
  endfunction

  // Flips the lowest bit of the line's tag entry; the row holds both ways, way 0 low
  function automatic bit flip_cache_tag(logic [23:0] pc);
    int unsigned set;
    int unsigned width;
    int way;
    set = (int'(pc) / 16) % CacheSets;
    width = $bits(tb_top.u_dut.gen_tile[0].u_tile.u_icache.u_tag.mem_q[0]) / 2;
    way = cache_way(pc);
    if (way < 0) return 0;
    tb_top.u_dut.gen_tile[0].u_tile.u_icache.u_tag.mem_q[set][way*width] =
        ~tb_top.u_dut.gen_tile[0].u_tile.u_icache.u_tag.mem_q[set][way*width];
    return 1;
  endfunction

  task automatic read_fe_addr(output logic [23:0] addr);
    logic [ 2:0] status;
    logic [15:0] low;
    logic [15:0] high;
    command(OpReadMem, data_addr(FeAddrLo), 16'h0000, status, low);
    check(status === StatusDone, "debug read of FE_ADDR_LO failed");
    command(OpReadMem, data_addr(FeAddrHi), 16'h0000, status, high);
    check(status === StatusDone, "debug read of FE_ADDR_HI failed");
    check(high[15:8] == 8'h00, $sformatf("FE_ADDR_HI %04h names a DTCM bank", high));
    addr = {high[7:0], low};
  endtask

  // A cache code error found while the second loop runs: one refetched event of its array
  task automatic cache_upset(input bit tag, input logic [23:0] pc);
    string name;
    logic [23:0] addr;
    name = tag ? "tag" : "data";
    write_unit(FeClear, 16'h0001);
    write_unit(CntData, 16'h0000);
    write_unit(CntTag, 16'h0000);
    read_fe_valid(1'b0, "FE_STATUS after FE_CLEAR");
    core_cycles(400);
    check(tag ? flip_cache_tag(pc) : flip_cache_data(pc), $sformatf(
          "cache %s upset: no way holds the word at %06h", name, pc));
    core_cycles(1000);
    read_unit(tag ? CntTag : CntData, 16'h0001, tag ? "CNT_TAG" : "CNT_DATA");
    read_unit(tag ? CntData : CntTag, 16'h0000, tag ? "CNT_DATA" : "CNT_TAG");
    read_unit(FeStatus, tag ? 16'h8002 : 16'h8003, $sformatf(
              "FE_STATUS after a cache %s upset (valid, kind 0, source %0d)", name, tag ? 2 : 3));
    read_fe_addr(addr);
    if (tag)
      check(addr[23:4] == pc[23:4] && addr[1:0] == 2'b00, $sformatf(
            "FE_ADDR %06h after a tag upset, expected a word of the line at %06h", addr, pc));
    else
      check(addr == pc, $sformatf("FE_ADDR %06h after a data upset, expected %06h", addr, pc));
  endtask

  task automatic fetch_error_case();
    logic [23:0] addr;
    tb_top.u_jtag.reset_trst();
    nmi_watch = 1;

    // the error beat is read by the alternate fill in every pass, but no packet uses it
    wait_packets(600);
    check(tb_top.u_axi_mem.read_errors != 0, "the beat that answers SLVERR was never read");
    read_unit(FeStatus, 16'h0000, "FE_STATUS before the bad packet runs");
    read_unit(CntAxi, 16'h0000, "CNT_AXI before the bad packet runs");

    // the packet in the error beat runs: slot 7, kind 3, counted, no NMI
    retired_log.delete();
    write_dtcm(FetchGo, 16'h0001);
    wait_model_word(FetchFaults, 16'h0001, "fetch bus error handler");
    foreach (retired_log[i]) begin
      if (retired_log[i].fault == FaultFetchBus)
        $display("jtag_fetch_error: the packet at %06h faulted with slot 7 in cycle %0d",
                 retired_log[i].pc, retired_log[i].cycle);
    end
    read_unit(FeStatus, 16'h8307, "FE_STATUS after the fetch bus error (valid, kind 3, source 7)");
    read_fe_addr(addr);
    check(addr == FetchBadPc, $sformatf(
          "FE_ADDR %06h after the fetch bus error, expected %06h", addr, FetchBadPc));
    read_unit(CntAxi, 16'h0001, "CNT_AXI after the fetch bus error");
    read_unit(NmiStatus, 16'h0000, "NMI_STATUS after the fetch bus error");
    write_unit(CntAxi, 16'h0000);

    // code errors in resident lines of the second loop
    cache_upset(1'b0, CacheDataPc);
    cache_upset(1'b1, CacheTagPc);
    read_unit(CntAxi, 16'h0000, "CNT_AXI after the cache upsets");
    read_unit(NmiStatus, 16'h0000, "NMI_STATUS after the cache upsets");
    check(!nmi_seen, "err_nmi_o rose for an error that requests no NMI");
    nmi_watch = 0;
    stop_program();
  endtask
`else
  // The gate netlist has no cache RAM instances to upset
  task automatic fetch_error_case();
    check(0, "jtag_fetch_error upsets cache RAMs by hierarchy, which the gate build does not have");
  endtask
`endif

  // ---------------------------------------------------------------------------
  // jtag_mpu: an MPU map written over JTAG while the program polls, used after isync
  // ---------------------------------------------------------------------------
  localparam int unsigned MpuBase = 'h8180;
  localparam int unsigned MpuLoaded = 'h3F01;  // the program polls it

  // The model takes the write when the command is done, while the program still polls
  task automatic write_mpu(input int unsigned register, input logic [15:0] value);
    logic [ 2:0] status;
    logic [15:0] result;
    command(OpWriteMem, data_addr(register), value, status, result);
    check(status === StatusDone, $sformatf(
          "debug write of MPU register %04h: status %s", register, status_name(status)));
    if (status === StatusDone) tb_top.iss.port_write(16'(register), value);
  endtask

  task automatic mpu_case();
    logic [15:0] map[12];
    tb_top.u_jtag.reset_trst();
    core_cycles(200);

    // region 0: user code with supervisor and user execute, region 1: data with supervisor
    // read only, region 2: data with supervisor and user read
    map = '{
        16'h0600,
        16'h063F,
        16'h0000,
        16'h8009,
        16'h2000,
        16'h20FF,
        16'h0000,
        16'hC020,
        16'h2100,
        16'h21FF,
        16'h0000,
        16'hC024
    };
    foreach (map[i]) write_mpu(MpuBase + i, map[i]);
    foreach (map[i]) read_unit(MpuBase + i, map[i], $sformatf("MPU register %04h", MpuBase + i));
    write_dtcm(MpuLoaded, 16'h0001);
    core_cycles(3000);
    stop_program();
  endtask

  // ---------------------------------------------------------------------------
  // jtag_boot_nmi: the error NMI and a mode change before the first packet after reset
  // ---------------------------------------------------------------------------
  localparam logic [15:0] BootStack = 16'h7E00;
  localparam int unsigned BootEccWord = 'h2234;  // even word of its pair, never read
  localparam int unsigned BootNmiCount = 'h3F10;
  localparam int unsigned BootFetchFaults = 'h3F11;
  localparam int unsigned BootRecords = 4;

  trace_t boot_records[$];  // first records after the resume
  longint unsigned boot_record_cycles[$];
  longint unsigned boot_resumed;  // first cycle with halted_o low after the resume
  bit boot_watch = 0;

  initial begin
    forever begin
      @(negedge tb_top.clk);
      if (boot_watch && tb_top.halted === 1'b0 && boot_resumed == 0) boot_resumed = tb_top.cycle;
      if (boot_watch && tb_top.rst_n && tb_top.trace.valid && boot_records.size() < BootRecords)
      begin
        boot_records.push_back(tb_top.trace);
        boot_record_cycles.push_back(tb_top.cycle);
      end
    end
  end

  task automatic boot_watch_start();
    boot_records.delete();
    boot_record_cycles.delete();
    boot_resumed = 0;
    boot_watch = 1;
  endtask

  // vbr keeps its reset value 0 in this case
  function automatic logic [23:0] boot_vector(fault_e slot);
    return 24'(VectorSlotBytes * int'(slot));
  endfunction

  // Value a record wrote to a register, all X when it wrote none
  function automatic logic [39:0] record_reg(trace_t record, logic [5:0] idx);
    for (int i = 0; i < TraceRegWrites; i++) begin
      if (record.regs[i].valid && record.regs[i].idx == idx) return 40'(record.regs[i].value);
    end
    return 'x;
  endfunction

  function automatic string boot_text();
    string text;
    text = "";
    foreach (boot_records[i]) begin
      text = {
        text,
        $sformatf(
            " %06h%s%s fault %0d",
            boot_records[i].pc,
            boot_records[i].entry ? " entry" : "",
            boot_records[i].user ? " user" : "",
            boot_records[i].fault
        )
      };
    end
    return text;
  endfunction

  // Halts the running core, then resets it with halt-on-reset, so that it waits before its
  // first packet with a stack for entries
  task automatic halt_at_boot(input string what, output bit seen);
    halt_core(seen);
    if (!seen) return;
    write_dbg(IdxDbgCtrl, 0, CtrlHaltOnReset, what);
    tb_top.core_reset(10);
    core_cycles(100);
    seen = tb_top.halted === 1'b1;
    check(seen, $sformatf("%s: halted_o low after rst_ni", what));
    if (!seen) return;
    expect_quiet(QuietCycles, what);
    write_reg16(RegSsp, BootStack, what);
  endtask

`ifndef TB_GATE
  // While the core is halted, an uncorrectable debug read requests the error NMI, which must
  // retire first after the resume. Returns the cycles from the fall of halted_o to the entry.
  task automatic nmi_at_resume(input logic [15:0] count, input string what,
                               output longint unsigned latency);
    int unsigned entries_before;
    logic [15:0] value;
    latency = 0;
    entries_before = tb_top.nmi_entries;
    tb_top.flip_dtcm_bits(BootEccWord, 22'(1 << 2 | 1 << 11));
    tb_top.dtcm_poisoned[BootEccWord] = 1;
    expect_error_read(data_addr(BootEccWord), $sformatf(
                      "%s: debug read of an uncorrectable DTCM word", what));
    for (int unsigned n = 0; n < QuietCycles && tb_top.err_nmi !== 1'b1; n++) core_cycles(1);
    check(tb_top.err_nmi === 1'b1, $sformatf(
          "%s: err_nmi_o low after an uncorrectable debug read", what));
    expect_quiet(QuietCycles, what);
    read_unit(NmiStatus, 16'h0002, $sformatf("%s: NMI_STATUS while halted", what));
    check(tb_top.nmi_entries == entries_before, $sformatf(
          "%s: error NMI entered while halted", what));

    boot_watch_start();
    resume_core();
    wait_nmi_entries(entries_before + 1, what);
    wait_model_word(BootNmiCount, count, $sformatf("%s: NMI handler", what));
    boot_watch = 0;
    $display("jtag_boot_nmi: %s: first records after the resume:%s", what, boot_text());
    check(boot_records.size() != 0 && boot_records[0].entry &&
          boot_records[0].pc == boot_vector(FaultNmi), $sformatf(
          "%s: retired%s after the resume, expected the NMI entry at %06h first",
          what,
          boot_text(),
          boot_vector(FaultNmi)
          ));
    if (boot_records.size() != 0 && boot_resumed != 0) begin
      latency = boot_record_cycles[0] - boot_resumed;
      $display("jtag_boot_nmi: %s: the first record retired %0d cycles after halted_o fell",
               what, latency);
    end
    write_dtcm(BootEccWord, 16'h5A5A);
    read_dtcm(BootEccWord, value);
  endtask

  task automatic boot_nmi_case();
    bit seen;
    logic [23:0] boot;
    longint unsigned run_latency;
    longint unsigned boot_latency;

    tb_top.u_jtag.reset_trst();
    boot = tb_top.boot_addr;
    wait_packets(20);

    // the NMI requested while halted in the run, for the latency from the resume
    halt_core(seen);
    if (!seen) return;
    nmi_at_resume(16'h0001, "halted in the run", run_latency);

    // the same before the first packet after reset: the take conditions do not wait for a
    // packet, so the entry retires as soon after the resume and returns to the boot address
    halt_at_boot("halt-on-reset", seen);
    if (!seen) return;
    nmi_at_resume(16'h0002, "halted on reset", boot_latency);
    if (boot_records.size() != 0 && boot_records[0].entry)
      check(record_reg(boot_records[0], RegReta) === 40'(boot), $sformatf(
            "NMI entry before the first packet wrote reta %010h, expected the boot address %06h",
            record_reg(boot_records[0], RegReta),
            boot
            ));
    check(boot_latency == run_latency, $sformatf(
          "NMI entry retired %0d cycles after the resume on reset, %0d after one in the run",
          boot_latency,
          run_latency
          ));

    // user mode written before the first packet refetches it under that mode, and the MPU
    // denies a user fetch outside every region
    halt_at_boot("halt-on-reset before a mode change", seen);
    if (!seen) return;
    write_reg16(RegSt1, 16'(tb_top.iss.get_reg(RegSt1)) | 16'(1 << St1Um),
                "user mode before the first packet");
    write_dbg(IdxDbgCtrl, 0, 16'h0000, "halt-on-reset off");
    boot_watch_start();
    resume_core();
    wait_model_word(BootFetchFaults, 16'h0001, "fetch fault handler");
    boot_watch = 0;
    $display("jtag_boot_nmi: first records after the resume in user mode:%s", boot_text());
    check(
        boot_records.size() >= 2 && boot_records[0].pc == boot && !boot_records[0].entry &&
          boot_records[0].user && boot_records[0].fault == FaultMpuFetch &&
          boot_records[1].entry && boot_records[1].pc == boot_vector(FaultMpuFetch),
        $sformatf(
        "resume in user mode: retired%s, expected %06h user fault %0d and the entry at %06h",
        boot_text(),
        boot,
        FaultMpuFetch,
        boot_vector(FaultMpuFetch)
        ));
    hold_watchdog = 0;
    core_cycles(1000);
    stop_program();
  endtask
`else
  // The gate netlist has no DTCM RAM instance to upset
  task automatic boot_nmi_case();
    check(0, "jtag_boot_nmi upsets the DTCM RAM by hierarchy, which the gate build does not have");
  endtask
`endif

  // ---------------------------------------------------------------------------
  // ENTRY
  // ---------------------------------------------------------------------------
  task automatic run(input string name);
    rng_state = 32'h51C3_0A77 ^ (tb_top.seed * 32'h0101_0101);
    tb_top.u_jtag.set_seed(tb_top.seed);
    tb_top.u_jtag.start();
    $display("JTAG case %s, TCK period %0d time units", name, tb_top.u_jtag.period);
    // Each case runs in a process of its own, which Verilator compiles to a function of its
    // own; inlined into one process, the cases made one C++ function too large to compile fast
    case (name)
      "jtag_tap": fork tap_case(); join
      "jtag_mem": fork mem_case(); join
      "jtag_dma": fork dma_case(); join
      "jtag_reset": fork reset_case(); join
      "jtag_run": fork run_case(); join
      "jtag_regs": fork regs_case(); join
      "jtag_step": fork step_case(); join
      "jtag_mpu": fork mpu_case(); join
      "jtag_irq": fork irq_case(); join
      "jtag_fault": fork fault_case(); join
      "jtag_bp_path": fork bp_path_case(); join
      "jtag_ecc": fork ecc_case(); join
      "jtag_itcm": fork itcm_case(); join
      "jtag_fetch_error": fork fetch_error_case(); join
      "jtag_boot_nmi": fork boot_nmi_case(); join
      default: check(0, $sformatf("no JTAG case %s", name));
    endcase
    if (tb_top.u_jtag.errors_seen())
      check(0, $sformatf("JTAG host: %s", tb_top.u_jtag.first_error));
    $display("JTAG case %s: %0d commands, %0d checks failed", name, commands, failures);
    if (failures != 0)
      tb_top.finish_test(
          0, $sformatf("%0d checks of JTAG case %s failed, first: %s", failures, name, first_failure
          ));
  endtask

endmodule
