// Debug of two cores: one TAP and crossing, two hii_dbg, the halt group.
module tb_dbg_cluster;
  import hii_pkg::*;
  import hii_dbg_pkg::*;

  // Values of the specification
  localparam int unsigned Cores = 2;
  localparam int unsigned ItcmWords = 8192;
  localparam int unsigned DtcmWords = 16384;
  localparam logic [4:0] IrDebugCode[Cores] = '{5'h08, 5'h09};
  localparam int unsigned DrBits = 41;
  localparam logic [2:0] StDone = 3'd0;
  localparam logic [2:0] StBusy = 3'd1;
  localparam logic [2:0] StError = 3'd2;
  localparam logic [2:0] StNotHalted = 3'd4;
  localparam logic [2:0] OpNopCode = 3'd0;
  localparam logic [2:0] OpHaltCode = 3'd1;
  localparam logic [2:0] OpResumeCode = 3'd2;
  localparam logic [2:0] OpStepCode = 3'd3;
  localparam logic [2:0] OpRegReadCode = 3'd4;
  localparam logic [2:0] OpRegWriteCode = 3'd5;
  localparam logic [2:0] OpMemReadCode = 3'd6;
  localparam logic [21:0] DbgCtrlIndex = 22'h39;
  localparam logic [15:0] GroupBit = 16'h0080;
  localparam int unsigned GroupBound = 2;  // cycles from one core's halt to the other's request

  // 15.625 ns core clock against a 97 ns TCK, in picoseconds
  localparam int unsigned ClkLow = 7812;
  localparam int unsigned ClkHigh = 7813;
  localparam int unsigned TckHalf = 48500;
  localparam int unsigned PollLimit = 200;

  logic clk = 1'b0;
  logic rst_n_in;
  logic rst_n;
  logic port_rst_n;
  logic tck = 1'b0;
  logic trst_n_in;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic tdo;
  logic tdo_oe;

  int unsigned passed = 0;
  int unsigned failed = 0;
  longint cycle = 0;

  always begin
    #(ClkLow) clk = 1'b1;
    #(ClkHigh) clk = 1'b0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  logic [Cores-1:0][CmdWidth-1:0] capture;
  logic [Cores-1:0] update;
  dbg_cmd_t tck_cmd;
  logic [Cores-1:0] cmd_valid;
  dbg_cmd_t cmd;
  logic [Cores-1:0] cmd_done;
  dbg_rsp_t [Cores-1:0] rsp;
  logic [Cores-1:0] group_halted;
  dbg_run_req_t [Cores-1:0] run_req;
  dbg_run_rsp_t [Cores-1:0] run_rsp;
  logic [Cores-1:0] halted;
  mmr_req_t [Cores-1:0] mmr_req;
  logic [Cores-1:0] mmr_gnt;
  mmr_rsp_t [Cores-1:0] mmr_rsp;

  hii_rst_sync u_rst_sync (
      .clk_i      (clk),
      .rst_ni     (rst_n_in),
      .rst_no     (rst_n),
      .ram_rst_no (),
      .port_rst_no(port_rst_n)
  );


  hii_jtag_tap #(
      .CORES(Cores)
  ) u_tap (
      .tck_i        (tck),
      .trst_ni      (trst_n_in),
      .tms_i        (tms),
      .tdi_i        (tdi),
      .tdo_o        (tdo),
      .tdo_oe_o     (tdo_oe),
      .dbg_capture_i(capture),
      .dbg_update_o (update),
      .dbg_cmd_o    (tck_cmd)
  );

  hii_dbg_cdc #(
      .CORES(Cores)
  ) u_cdc (
      .tck_i      (tck),
      .tck_rst_ni (trst_n_in),
      .update_i   (update),
      .cmd_i      (tck_cmd),
      .capture_o  (capture),
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .port_rst_ni(port_rst_n),
      .cmd_valid_o(cmd_valid),
      .cmd_o      (cmd),
      .cmd_done_i (cmd_done),
      .rsp_i      (rsp)
  );

  for (genvar core = 0; core < Cores; core++) begin : gen_core
    tcm_req_t itcm_req;
    logic itcm_ready;
    tcm_rsp_t itcm_rsp;
    tcm_req_t dtcm_req;
    logic dtcm_ready;
    tcm_rsp_t dtcm_rsp;
    mmr_rsp_t unused_cnt_rsp;
    dbg_reg_req_t reg_req;
    dbg_bp_t [Breakpoints-1:0] unused_bp;
    dbg_wp_t [Watchpoints-1:0] unused_wp;
    logic unused_halt_on_reset;
    err_event_t unused_cfg_event;

    hii_dbg #(
        .CORES     (Cores),
        .ITCM_WORDS(ItcmWords),
        .DTCM_WORDS(DtcmWords)
    ) u_dbg (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .dbg_rst_ni     (trst_n_in),
        .cmd_valid_i    (cmd_valid[core]),
        .cmd_i          (cmd),
        .cmd_done_o     (cmd_done[core]),
        .rsp_o          (rsp[core]),
        .itcm_req_o     (itcm_req),
        .itcm_ready_i   (itcm_ready),
        .itcm_rsp_i     (itcm_rsp),
        .dtcm_req_o     (dtcm_req),
        .dtcm_ready_i   (dtcm_ready),
        .dtcm_rsp_i     (dtcm_rsp),
        .mmr_req_o      (mmr_req[core]),
        .mmr_gnt_i      (mmr_gnt[core]),
        .mmr_rsp_i      (mmr_rsp[core]),
        .cnt_req_i      ('0),
        .cnt_rsp_o      (unused_cnt_rsp),
        .d_hold_i       (1'b0),
        .run_req_o      (run_req[core]),
        .run_rsp_i      (run_rsp[core]),
        .halted_i       (halted[core]),
        .reg_req_o      (reg_req),
        .reg_rsp_i      ('0),
        .bp_o           (unused_bp),
        .wp_o           (unused_wp),
        .halt_on_reset_o(unused_halt_on_reset),
        .group_halt_i   (group_halted[Cores-1-core]),
        .halted_o       (group_halted[core]),
        .cfg_event_o    (unused_cfg_event)
    );

    tb_dbg_tcm #(
        .WORDS(ItcmWords),
        .PAIRS(1'b0)
    ) u_itcm (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .req_i  (itcm_req),
        .ready_o(itcm_ready),
        .rsp_o  (itcm_rsp)
    );

    tb_dbg_tcm #(
        .WORDS(DtcmWords / 2),
        .PAIRS(1'b1)
    ) u_dtcm (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .req_i  (dtcm_req),
        .ready_o(dtcm_ready),
        .rsp_o  (dtcm_rsp)
    );
  end

  // ---------------------------------------------------------------------------
  // REGISTER BUSES
  // ---------------------------------------------------------------------------
  // Each core's register reads as its address turned by the core's own constant
  localparam word_t Twist[Cores] = '{16'h5A3C, 16'hC3A5};
  bit [Cores-1:0] mmr_withhold = '0;
  int unsigned mmr_accesses[Cores];

  always @(negedge clk) begin
    for (int core = 0; core < Cores; core++) begin
      mmr_gnt[core] <= mmr_req[core].valid && !mmr_withhold[core] && $urandom_range(1) == 0;
    end
  end

  always_comb begin
    for (int core = 0; core < Cores; core++) begin
      mmr_rsp[core] = '{rdata: mmr_req[core].addr ^ Twist[core], rdata_hi: '0, error: 1'b0};
    end
  end

  always @(posedge clk) begin
    for (int core = 0; core < Cores; core++) begin
      if (mmr_req[core].valid && mmr_gnt[core]) mmr_accesses[core]++;
    end
  end

  // ---------------------------------------------------------------------------
  // CORE MODELS
  // ---------------------------------------------------------------------------
  // A halt drains for a random 1 to 5 cycles, a step runs 3 cycles, a resume answers at once.
  // A breakpoint halt is made by the bench with bp_halt.
  longint group_wait_max = 0;  // longest wait from one core's halt to the other's request
  int unsigned run_requests[Cores];
  int unsigned halt_requests[Cores];
  longint halted_since[Cores];  // cycle of the last rise of halted
  longint asked_since[Cores];  // first cycle of the last halt request

  task automatic core_model(int core);
    forever begin
      @(negedge clk);
      run_rsp[core] = '0;
      if (!rst_n) begin
        halted[core] = 1'b0;
      end else if (run_req[core].valid) begin
        dbg_run_e op;
        op = run_req[core].op;
        run_requests[core]++;
        if (op == RunHalt) begin
          halt_requests[core]++;
          if (!halted[core]) begin
            repeat ($urandom_range(1, 5)) @(negedge clk);
            set_halted(core, 1'b1);
          end
          run_rsp[core] = '{valid: 1'b1, error: 1'b0};
        end else if (op == RunResume) begin
          set_halted(core, 1'b0);
          run_rsp[core] = '{valid: 1'b1, error: 1'b0};
        end else if (!halted[core]) begin
          run_rsp[core] = '{valid: 1'b1, error: 1'b1};
        end else begin
          set_halted(core, 1'b0);
          repeat (3) @(negedge clk);
          set_halted(core, 1'b1);
          run_rsp[core] = '{valid: 1'b1, error: 1'b0};
        end
        @(negedge clk);
        run_rsp[core] = '0;
      end
    end
  endtask

  function automatic void set_halted(int core, logic value);
    if (value && !halted[core]) halted_since[core] = cycle;
    halted[core] = value;
  endfunction

  task automatic bp_halt(int core);
    @(negedge clk);
    set_halted(core, 1'b1);
  endtask

  // The first cycle in which each core shows a halt request
  logic [Cores-1:0] halt_shown_q = '0;

  always @(posedge clk) begin
    for (int core = 0; core < Cores; core++) begin
      logic shown;
      shown = run_req[core].valid && run_req[core].op == RunHalt;
      if (shown && !halt_shown_q[core]) asked_since[core] = cycle;
      halt_shown_q[core] <= shown;
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  task automatic expect_true(logic condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("ERROR: %0t: %s", $time, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // JTAG HOST
  // ---------------------------------------------------------------------------
  int selected = -1;

  task automatic tck_cycle(input logic tms_value, input logic tdi_value, output logic tdo_value);
    tms = tms_value;
    tdi = tdi_value;
    #(TckHalf);
    tdo_value = tdo;
    tck = 1'b1;
    #(TckHalf);
    tck = 1'b0;
  endtask

  task automatic tck_step(input logic tms_value);
    logic unused;
    tck_cycle(tms_value, 1'b0, unused);
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) tck_step(1'b0);
  endtask

  // From Run-Test/Idle, load the instruction of a core's command register
  task automatic select(int core);
    logic unused;
    if (selected == core) return;
    tck_step(1'b1);
    tck_step(1'b1);
    tck_step(1'b0);
    tck_step(1'b0);
    for (int unsigned bit_index = 0; bit_index < 5; bit_index++) begin
      tck_cycle(bit_index == 4, IrDebugCode[core][bit_index], unused);
    end
    tck_step(1'b1);
    tck_step(1'b0);
    selected = core;
  endtask

  task automatic dr_scan(input int core, input logic [DrBits-1:0] data_in,
                         output logic [DrBits-1:0] data_out);
    select(core);
    tck_step(1'b1);
    tck_step(1'b0);
    tck_step(1'b0);
    for (int unsigned bit_index = 0; bit_index < DrBits; bit_index++) begin
      logic out;
      tck_cycle(bit_index == DrBits - 1, data_in[bit_index], out);
      data_out[bit_index] = out;
    end
    tck_step(1'b1);
    tck_step(1'b0);
  endtask

  // Captured status of a core's register without starting anything
  task automatic peek(input int core, output logic [2:0] status, output logic [15:0] data);
    logic [DrBits-1:0] out;
    dr_scan(core, {OpNopCode, 38'd0}, out);
    status = out[40:38];
    data   = out[15:0];
  endtask

  task automatic poll(input int core, output logic [2:0] status, output logic [15:0] data);
    int unsigned polls = 0;
    do begin
      idle(2);
      peek(core, status, data);
      polls++;
    end while (status == StBusy && polls < PollLimit);
    expect_true(polls < PollLimit, "the command finishes");
  endtask

  task automatic run(input int core, input logic [2:0] op, input logic [21:0] addr,
                     input logic [15:0] data, output logic [2:0] status,
                     output logic [15:0] rdata);
    logic [DrBits-1:0] out;
    dr_scan(core, {op, addr, data}, out);
    poll(core, status, rdata);
  endtask

  task automatic expect_command(input int core, input logic [2:0] op, input logic [21:0] addr,
                                input logic [15:0] data, input logic [2:0] expected,
                                input string what);
    logic [ 2:0] status;
    logic [15:0] rdata;
    run(core, op, addr, data, status, rdata);
    expect_true(status == expected, $sformatf(
                "core %0d, %s: status %0d, expected %0d", core, what, status, expected));
  endtask

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // ROUTING
  // ---------------------------------------------------------------------------
  // Each register reaches its own core, and each keeps the result of its own last command
  task automatic check_routing();
    logic [ 2:0] status;
    logic [15:0] rdata;
    int unsigned count_before[Cores];

    for (int round = 0; round < 12; round++) begin
      int core;
      logic [15:0] addr;
      core = round % 2;
      addr = 16'h8100 + 16'($urandom_range(16'h2FF));
      count_before[0] = mmr_accesses[0];
      count_before[1] = mmr_accesses[1];
      run(core, OpMemReadCode, 22'(addr), '0, status, rdata);
      expect_true(status == StDone && rdata == (addr ^ Twist[core]), $sformatf(
                  "core %0d reads register %h: status %0d data %h", core, addr, status, rdata));
      expect_true(mmr_accesses[core] == count_before[core] + 1 &&
                      mmr_accesses[1-core] == count_before[1-core], $sformatf(
                  "register read of core %0d on its own bus only", core));
    end

    // A refused command of core 1 leaves core 0's last result readable
    run(0, OpMemReadCode, 22'h8123, '0, status, rdata);
    expect_command(1, OpRegReadCode, 22'h01, '0, StNotHalted, "register read while running");
    peek(0, status, rdata);
    expect_true(status == StDone && rdata == (16'h8123 ^ Twist[0]),
                "core 0's register keeps its own result");
    peek(1, status, rdata);
    expect_true(status == StNotHalted, "core 1's register keeps its own result");

    // While core 0's command waits, both registers read busy and a command to core 1 is dropped
    mmr_withhold[0] = 1'b1;
    begin
      logic [DrBits-1:0] out;
      dr_scan(0, {OpMemReadCode, 22'h8200, 16'h0}, out);
      idle(4);
      peek(1, status, rdata);
      expect_true(status == StBusy, "core 1 reads busy while core 0's command waits");
      count_before[1] = run_requests[1];
      dr_scan(1, {OpHaltCode, 38'd0}, out);
      idle(4);
      peek(0, status, rdata);
      expect_true(status == StBusy, "core 0 still busy");
    end
    mmr_withhold[0] = 1'b0;
    poll(0, status, rdata);
    expect_true(status == StDone && rdata == (16'h8200 ^ Twist[0]), "core 0's held read answers");
    wait_cycles(20);
    expect_true(run_requests[1] == count_before[1] && !halted[1], "the dropped halt did not reach core 1");
  endtask

  // rst_ni during core 1's command answers reset in core 1's register only
  localparam logic [2:0] StReset = 3'd3;

  task automatic check_reset();
    logic [ 2:0] status;
    logic [15:0] rdata;
    logic [DrBits-1:0] out;

    run(0, OpMemReadCode, 22'h8140, '0, status, rdata);
    expect_true(status == StDone, "core 0 read before the reset");
    mmr_withhold[1] = 1'b1;
    dr_scan(1, {OpMemReadCode, 22'h8140, 16'h0}, out);
    idle(4);
    @(negedge clk);
    rst_n_in = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n_in = 1'b1;
    mmr_withhold[1] = 1'b0;
    poll(1, status, rdata);
    expect_true(status == StReset, $sformatf("core 1's command cut by rst_ni answers %0d", status));
    peek(0, status, rdata);
    expect_true(status == StDone && rdata == (16'h8140 ^ Twist[0]),
                "core 0's register keeps its result through rst_ni");
    expect_command(1, OpMemReadCode, 22'h8140, '0, StDone, "read after the reset");
  endtask

  // ---------------------------------------------------------------------------
  // HALT GROUP
  // ---------------------------------------------------------------------------
  task automatic set_group(int core, bit on);
    logic [2:0] status;
    logic [15:0] rdata;
    expect_command(core, OpHaltCode, '0, '0, StDone, "halt");
    expect_command(core, OpRegWriteCode, DbgCtrlIndex, on ? GroupBit : 16'h0, StDone,
                   "DBG_CTRL write");
    run(core, OpRegReadCode, DbgCtrlIndex, '0, status, rdata);
    expect_true(status == StDone && rdata == (on ? GroupBit : 16'h0), $sformatf(
                "core %0d DBG_CTRL reads %h", core, rdata));
    expect_command(core, OpResumeCode, '0, '0, StDone, "resume");
  endtask

  // The other core, when grouped, is asked to halt within the bound and halts
  task automatic expect_follow(int cause, bit follows, string what);
    int other;
    other = 1 - cause;
    wait_cycles(12);
    if (follows) begin
      if (asked_since[other] - halted_since[cause] > group_wait_max) begin
        group_wait_max = asked_since[other] - halted_since[cause];
      end
      expect_true(halted[other], $sformatf("%s: core %0d halted with core %0d", what, other, cause));
      expect_true(asked_since[other] - halted_since[cause] <= GroupBound &&
                      asked_since[other] >= halted_since[cause], $sformatf(
                  "%s: core %0d asked to halt %0d cycles after core %0d halted",
                  what,
                  other,
                  asked_since[other] - halted_since[cause],
                  cause
                  ));
      expect_true(!group_halted[other], $sformatf(
                  "%s: a halt asked by the group is not passed on", what));
    end else begin
      expect_true(!halted[other], $sformatf("%s: core %0d keeps running", what, other));
    end
  endtask

  task automatic resume_both();
    for (int core = 0; core < Cores; core++) begin
      if (halted[core]) expect_command(core, OpResumeCode, '0, '0, StDone, "resume");
    end
    wait_cycles(4);
    expect_true(!halted[0] && !halted[1], "both cores run");
  endtask

  task automatic check_group();
    int unsigned requests;

    // Without the group bit nothing follows
    set_group(0, 1'b0);
    set_group(1, 1'b0);
    resume_both();
    bp_halt(0);
    expect_follow(0, 1'b0, "no group, breakpoint");
    resume_both();

    // Both grouped: breakpoint of either core
    set_group(0, 1'b1);
    set_group(1, 1'b1);
    resume_both();
    for (int round = 0; round < 6; round++) begin
      int cause;
      cause = round % 2;
      wait_cycles($urandom_range(1, 30));
      bp_halt(cause);
      expect_follow(cause, 1'b1, "breakpoint");
      expect_true(group_halted[cause], "the core that halted first shows its halt");

      // Each core resumes on its own command
      requests = halt_requests[cause];
      expect_command(1 - cause, OpResumeCode, '0, '0, StDone, "resume of the follower");
      wait_cycles(20);
      expect_true(halted[cause] && !halted[1-cause], "the follower runs, the other stays halted");
      expect_true(halt_requests[cause] == requests, "no halt request goes back");
      expect_command(cause, OpResumeCode, '0, '0, StDone, "resume");
      wait_cycles(20);
      expect_true(!halted[0] && !halted[1], "both run after their own resumes");
    end

    // Halt command
    for (int cause = 0; cause < Cores; cause++) begin
      expect_command(cause, OpHaltCode, '0, '0, StDone, "halt command");
      expect_follow(cause, 1'b1, "halt command");
      resume_both();
    end

    // Step: the stepped core halts again at its end and the other follows
    for (int cause = 0; cause < Cores; cause++) begin
      expect_command(cause, OpHaltCode, '0, '0, StDone, "halt before a step");
      wait_cycles(12);
      expect_command(1 - cause, OpResumeCode, '0, '0, StDone, "resume of the follower");
      wait_cycles(20);
      expect_true(!halted[1-cause], "the follower runs before the step");
      expect_command(cause, OpStepCode, '0, '0, StDone, "step");
      expect_follow(cause, 1'b1, "step");
      resume_both();
    end

    // Only one core grouped: neither follows
    set_group(1, 1'b0);
    resume_both();
    bp_halt(0);
    expect_follow(0, 1'b0, "core 1 not grouped");
    resume_both();
    bp_halt(1);
    expect_follow(1, 1'b0, "core 1 not grouped, its own halt");
    resume_both();

    // Both halt in the same cycle
    set_group(1, 1'b1);
    resume_both();
    requests = halt_requests[0] + halt_requests[1];
    @(negedge clk);
    set_halted(0, 1'b1);
    set_halted(1, 1'b1);
    wait_cycles(12);
    expect_true(halted[0] && halted[1] && halt_requests[0] + halt_requests[1] == requests,
                "two cores halted in one cycle ask nothing of each other");
    resume_both();
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    for (int core = 0; core < Cores; core++) begin
      mmr_accesses[core]  = 0;
      run_requests[core]  = 0;
      halt_requests[core] = 0;
      halted_since[core]  = 0;
      asked_since[core]   = 0;
      halted[core]        = 1'b0;
      run_rsp[core]       = '0;
    end
    // The flops start from random state and take rst_ni at the first clock edge, so the
    // assertions wait for the reset
    $assertoff;
    rst_n_in  = 1'b1;
    trst_n_in = 1'b1;
    #1;
    rst_n_in  = 1'b0;
    trst_n_in = 1'b0;
    repeat (4) @(posedge clk);
    $asserton;
    rst_n_in  = 1'b1;
    trst_n_in = 1'b1;
    fork
      core_model(0);
      core_model(1);
    join_none
    repeat (5) tck_step(1'b1);
    tck_step(1'b0);

    check_routing();
    check_reset();
    check_group();

    $display("halt requests: core 0 %0d, core 1 %0d", halt_requests[0], halt_requests[1]);
    $display("group halt request at most %0d cycles after the other core halted", group_wait_max);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "cluster debug checks failed");
    $finish;
  end

endmodule
