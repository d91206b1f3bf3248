// Debug registers and their parity across trst_ni and rst_ni asserted between clk_i edges.
module tb_dbg_trst;
  import hii_pkg::*;
  import hii_dbg_pkg::*;

  localparam int unsigned Trials = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic trst_n = 1'b0;

  int unsigned passed = 0;
  int unsigned failed = 0;

  always #10 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  logic cmd_valid = 1'b0;
  dbg_cmd_t cmd = '0;
  logic cmd_done;
  dbg_rsp_t rsp;
  logic halted = 1'b1;
  tcm_req_t unused_itcm_req;
  tcm_req_t unused_dtcm_req;
  mmr_req_t unused_mmr_req;
  mmr_rsp_t unused_cnt_rsp;
  dbg_run_req_t unused_run_req;
  dbg_reg_req_t unused_reg_req;
  dbg_bp_t [Breakpoints-1:0] bp;
  dbg_wp_t [Watchpoints-1:0] wp;
  logic halt_on_reset;
  err_event_t cfg_event;

  hii_dbg u_dbg (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dbg_rst_ni     (trst_n),
      .cmd_valid_i    (cmd_valid),
      .cmd_i          (cmd),
      .cmd_done_o     (cmd_done),
      .rsp_o          (rsp),
      .itcm_req_o     (unused_itcm_req),
      .itcm_ready_i   (1'b0),
      .itcm_rsp_i     ('0),
      .dtcm_req_o     (unused_dtcm_req),
      .dtcm_ready_i   (1'b0),
      .dtcm_rsp_i     ('0),
      .mmr_req_o      (unused_mmr_req),
      .mmr_gnt_i      (1'b1),
      .mmr_rsp_i      ('0),
      .cnt_req_i      ('0),
      .cnt_rsp_o      (unused_cnt_rsp),
      .d_hold_i       (1'b0),
      .run_req_o      (unused_run_req),
      .run_rsp_i      ('0),
      .halted_i       (halted),
      .reg_req_o      (unused_reg_req),
      .reg_rsp_i      ('0),
      .bp_o           (bp),
      .wp_o           (wp),
      .halt_on_reset_o(halt_on_reset),
      .group_halt_i   (1'b0),
      .halted_o       (),
      .cfg_event_o    (cfg_event)
  );

  task automatic check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) begin
        $display("ERROR: %0t: %s", $time, message);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // MONITORS
  // ---------------------------------------------------------------------------
  // A debug register, its parity bits and the enables that run control reads may change
  // only at a rising clk_i edge, and no configuration parity event may ever be raised
  time last_edge = 0;
  int unsigned off_edge = 0;
  int unsigned parity_events = 0;

  always @(posedge clk) begin
    last_edge = $time;
  end

  always @(u_dbg.ctrl_q or u_dbg.ctrl_par_q or u_dbg.bp_addr_q or u_dbg.bp_par_q or
           u_dbg.wp_addr_q or u_dbg.wp_mask_q or u_dbg.wp_par_q or bp or wp or halt_on_reset)
  begin
    if ($time != last_edge && rst_n !== 1'bx) begin
      off_edge++;
      if (off_edge <= 3) begin
        $display("  %0t: a debug register changed between clk_i edges", $time);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && cfg_event.valid) begin
      parity_events++;
      if (parity_events <= 3) begin
        $display("  %0t: parity event at index 0x%02h", $time, cfg_event.addr);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  task automatic reg_write(logic [5:0] index, logic [1:0] part, logic [15:0] data);
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd = '{op: OpRegWrite, addr: CmdAddrWidth'({part, index}), data: data};
    @(posedge clk);
    while (!cmd_done) begin
      @(posedge clk);
    end
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  task automatic setup(int trial);
    halted = 1'b1;
    reg_write(6'h39, 2'd0, 16'h007F);
    reg_write(6'h3A, 2'd0, 16'h1234 ^ 16'(trial));
    reg_write(6'h3A, 2'd1, 16'h0056);
    reg_write(6'h3E, 2'd0, 16'h0F0F ^ 16'(trial));
    reg_write(6'h3E, 2'd1, 16'h00FF);
    repeat (2) @(negedge clk);
    check(bp[0].enable && wp[0].enable && halt_on_reset, $sformatf(
          "trial %0d: enables after the writes", trial));
    halted = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  // trst_ni alone falls at a point between edges while the core runs and then rises
  task automatic trst_pulse(int trial);
    @(posedge clk);
    repeat (1 + trial % 18) #1;
    trst_n = 1'b0;
    if (trial % 3 == 0) begin
      #1;
      trst_n = 1'b1;
    end else begin
      repeat (3) @(posedge clk);
      repeat (1 + trial % 7) #1;
      trst_n = 1'b1;
    end
    repeat (6) @(negedge clk);
    check(u_dbg.ctrl_q == '0 && !bp[0].enable && !wp[0].enable && !halt_on_reset, $sformatf(
          "trial %0d: registers after trst_ni", trial));
    check(u_dbg.entry_error == '0, $sformatf("trial %0d: parity after trst_ni", trial));
  endtask

  // rst_ni falls in the cycle of a register write, with the command cut at the same time.
  // The write lands whole or not at all.
  task automatic rst_during_write(int trial);
    logic [15:0] old_value;
    logic [15:0] value;
    halted = 1'b1;
    old_value = u_dbg.bp_addr_q[1][15:0];
    value = 16'hA5C3 ^ 16'(trial * 7);
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd = '{op: OpRegWrite, addr: CmdAddrWidth'({2'd0, 6'h3B}), data: value};
    @(posedge clk);
    repeat (1 + trial % 9) #1;
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    check(u_dbg.bp_addr_q[1][15:0] == old_value || u_dbg.bp_addr_q[1][15:0] == value, $sformatf(
          "trial %0d: BP1 holds 0x%04h after a write cut by rst_ni", trial, u_dbg.bp_addr_q[1][15:0]
          ));
    check(u_dbg.entry_error == '0, $sformatf("trial %0d: parity after a write cut by rst_ni", trial
          ));
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n  = 1'b1;
    trst_n = 1'b1;
    repeat (4) @(negedge clk);

    for (int trial = 0; trial < Trials; trial++) begin
      setup(trial);
      trst_pulse(trial);
      rst_during_write(trial);
    end

    check(off_edge == 0, $sformatf("%0d debug register changes between clk_i edges", off_edge));
    check(parity_events == 0, $sformatf("%0d configuration parity events", parity_events));
    $display("tb_dbg_trst");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_dbg_trst failed");
    end
    $finish;
  end

  initial begin
    #(64'd50_000_000);
    $fatal(1, "tb_dbg_trst timed out");
  end

endmodule
