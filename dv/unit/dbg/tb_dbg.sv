// Debug commands from a JTAG host through the TAP, the crossing and hii_dbg.
module tb_dbg;
  import hii_pkg::*;
  import hii_dbg_pkg::*;

  // Values of the specification
  localparam int unsigned ItcmWords = 8192;
  localparam int unsigned DtcmWords = 16384;
  localparam logic [4:0] IrDebugCode = 5'h08;
  localparam int unsigned DrBits = 41;
  localparam logic [2:0] StDone = 3'd0;
  localparam logic [2:0] StBusy = 3'd1;
  localparam logic [2:0] StError = 3'd2;
  localparam logic [2:0] StReset = 3'd3;
  localparam logic [2:0] StNotHalted = 3'd4;

  // 15.625 ns core clock against a 97 ns TCK, in picoseconds
  localparam int unsigned ClkLow = 7812;
  localparam int unsigned ClkHigh = 7813;
  localparam int unsigned ClkPeriod = ClkLow + ClkHigh;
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

  always begin
    #(ClkLow) clk = 1'b1;
    #(ClkHigh) clk = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  logic [CmdWidth-1:0] capture;
  logic update;
  dbg_cmd_t tck_cmd;
  logic cmd_valid;
  dbg_cmd_t cmd;
  logic cmd_done;
  dbg_rsp_t rsp;
  tcm_req_t itcm_req;
  logic itcm_ready;
  tcm_rsp_t itcm_rsp;
  tcm_req_t dtcm_req;
  logic dtcm_ready;
  tcm_rsp_t dtcm_rsp;
  mmr_req_t mmr_req;
  logic mmr_gnt;
  mmr_rsp_t mmr_rsp;
  mmr_req_t cnt_req;
  mmr_rsp_t cnt_rsp;
  logic d_hold;
  dbg_run_req_t run_req;
  dbg_run_rsp_t run_rsp;
  logic halted;
  dbg_reg_req_t reg_req;
  dbg_reg_rsp_t reg_rsp;
  dbg_bp_t [Breakpoints-1:0] bp;
  dbg_wp_t [Watchpoints-1:0] wp;
  logic halt_on_reset;

  hii_rst_sync u_rst_sync (
      .clk_i      (clk),
      .rst_ni     (rst_n_in),
      .rst_no     (rst_n),
      .ram_rst_no (),
      .port_rst_no(port_rst_n)
  );


  hii_jtag_tap u_tap (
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

  hii_dbg_cdc u_cdc (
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

  hii_pkg::err_event_t cfg_event;

  hii_dbg #(
      .ITCM_WORDS(ItcmWords),
      .DTCM_WORDS(DtcmWords)
  ) u_dbg (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dbg_rst_ni     (trst_n_in),
      .cmd_valid_i    (cmd_valid),
      .cmd_i          (cmd),
      .cmd_done_o     (cmd_done),
      .rsp_o          (rsp),
      .itcm_req_o     (itcm_req),
      .itcm_ready_i   (itcm_ready),
      .itcm_rsp_i     (itcm_rsp),
      .dtcm_req_o     (dtcm_req),
      .dtcm_ready_i   (dtcm_ready),
      .dtcm_rsp_i     (dtcm_rsp),
      .mmr_req_o      (mmr_req),
      .mmr_gnt_i      (mmr_gnt),
      .mmr_rsp_i      (mmr_rsp),
      .cnt_req_i      (cnt_req),
      .cnt_rsp_o      (cnt_rsp),
      .d_hold_i       (d_hold),
      .run_req_o      (run_req),
      .run_rsp_i      (run_rsp),
      .halted_i       (halted),
      .reg_req_o      (reg_req),
      .reg_rsp_i      (reg_rsp),
      .bp_o           (bp),
      .wp_o           (wp),
      .halt_on_reset_o(halt_on_reset),
      .group_halt_i   (1'b0),
      .halted_o       (),
      .cfg_event_o    (cfg_event)
  );

  // ---------------------------------------------------------------------------
  // OUTSIDE MODELS
  // ---------------------------------------------------------------------------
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

  // The DTCM is reached through the debug-first arbiter, against a DMA reader
  tcm_req_t dma_req;
  logic dma_ready;
  tcm_rsp_t dma_rsp;
  tcm_req_t dtcm_mem_req;
  logic dtcm_mem_ready;
  tcm_rsp_t dtcm_mem_rsp;
  logic dtcm_keep;  // the bench memory has no starvation count

  hii_dbg_arb u_dtcm_arb (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .dbg_req_i  (dtcm_req),
      .dbg_ready_o(dtcm_ready),
      .dbg_rsp_o  (dtcm_rsp),
      .dma_req_i  (dma_req),
      .dma_ready_o(dma_ready),
      .dma_rsp_o  (dma_rsp),
      .mem_req_o  (dtcm_mem_req),
      .mem_ready_i(dtcm_mem_ready),
      .mem_rsp_i  (dtcm_mem_rsp),
      .mem_keep_o (dtcm_keep)
  );

  tb_dbg_tcm #(
      .WORDS(DtcmWords / 2),
      .PAIRS(1'b1)
  ) u_dtcm (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (dtcm_mem_req),
      .ready_o(dtcm_mem_ready),
      .rsp_o  (dtcm_mem_rsp)
  );

  // DMA reader: holds each request until it is taken and checks every answer against the
  // word read at acceptance
  logic [31:0] dma_expected[$];
  bit dma_taken = 1'b0;
  int unsigned dma_answers = 0;
  int unsigned dma_lost_to_debug = 0;
  int unsigned dma_errors = 0;
  int unsigned dbg_dtcm_accepted = 0;

  always @(posedge clk) begin
    dma_taken <= 1'b0;
    if (!rst_n) begin
      dma_expected.delete();
    end else begin
      if (dtcm_req.valid && dtcm_ready) begin
        dbg_dtcm_accepted++;
      end
      if (dma_req.valid && dtcm_req.valid) begin
        dma_lost_to_debug++;
      end
      if (dma_req.valid && dma_ready) begin
        dma_expected.push_back(u_dtcm.mem[dma_req.addr/2]);
        dma_taken <= 1'b1;
      end
      if (dma_rsp.valid) begin
        if (dma_expected.size() == 0 || dma_rsp.error || dma_rsp.rdata != dma_expected[0]) begin
          dma_errors++;
        end
        if (dma_expected.size() != 0) begin
          void'(dma_expected.pop_front());
        end
        dma_answers++;
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      dma_req <= '0;
    end else if (!dma_req.valid || dma_taken) begin
      dma_req <= '0;
      if ($urandom_range(1) == 0) begin
        dma_req.valid <= 1'b1;
        dma_req.addr  <= 24'(2 * $urandom_range(DtcmWords / 2 - 1));
      end
    end
  end

  // Register bus: the core takes it in random cycles, and a register reads as its address
  // turned by a constant
  localparam word_t MmrTwist = 16'h5A3C;
  int unsigned mmr_busy_percent = 50;
  int unsigned mmr_writes = 0;
  daddr_t mmr_write_addr;
  word_t mmr_write_data;
  logic mmr_user_seen = 1'b0;

  always @(negedge clk) mmr_gnt <= mmr_req.valid && $urandom_range(99) >= mmr_busy_percent;

  assign mmr_rsp = '{rdata: mmr_req.addr ^ MmrTwist, rdata_hi: '0, error: 1'b0};

  always @(posedge clk) begin
    if (mmr_req.valid && mmr_gnt) begin
      mmr_user_seen <= mmr_user_seen || mmr_req.user;
      if (mmr_req.write) begin
        mmr_writes++;
        mmr_write_addr = mmr_req.addr;
        mmr_write_data = mmr_req.wdata;
      end
    end
  end

  // Core run control and register access: each request is answered after a random delay
  bit run_error = 1'b0;
  bit reg_error = 1'b0;
  word_t reg_rdata;
  dbg_run_e run_seen;
  dbg_reg_req_t reg_seen;
  int unsigned run_count = 0;
  int unsigned reg_count = 0;

  always @(negedge clk) begin
    run_rsp <= '0;
    reg_rsp <= '0;
    if (run_req.valid && !run_rsp.valid && $urandom_range(3) == 0) begin
      run_rsp  <= '{valid: 1'b1, error: run_error};
      run_seen <= run_req.op;
      run_count++;
    end
    if (reg_req.valid && !reg_rsp.valid && $urandom_range(3) == 0) begin
      reg_rsp  <= '{valid: 1'b1, rdata: reg_rdata, error: reg_error};
      reg_seen <= reg_req;
      reg_count++;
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
      if (failed <= 30) begin
        $display("ERROR: %0t: %s", $time, what);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // JTAG HOST
  // ---------------------------------------------------------------------------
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

  // From anywhere to Run-Test/Idle with DEBUG in the instruction register
  task automatic tap_init();
    logic unused;
    repeat (5) tck_step(1'b1);
    tck_step(1'b0);
    tck_step(1'b1);
    tck_step(1'b1);
    tck_step(1'b0);
    tck_step(1'b0);
    for (int unsigned bit_index = 0; bit_index < 5; bit_index++) begin
      tck_cycle(bit_index == 4, IrDebugCode[bit_index], unused);
    end
    tck_step(1'b1);
    tck_step(1'b0);
  endtask

  task automatic dr_scan(input logic [DrBits-1:0] data_in, output logic [DrBits-1:0] data_out);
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

  function automatic logic [DrBits-1:0] command(logic [2:0] op, logic [21:0] addr,
                                                logic [15:0] data);
    return {op, addr, data};
  endfunction

  // Polls with nops until the previous command is no longer busy
  task automatic poll(output logic [2:0] status, output logic [15:0] data);
    logic [DrBits-1:0] out;
    int unsigned polls = 0;
    do begin
      idle(2);
      dr_scan(command(3'd0, '0, '0), out);
      polls++;
    end while (out[40:38] == StBusy && polls < PollLimit);
    expect_true(polls < PollLimit, "the command finishes");
    expect_true(out[37:16] == '0, "captured address field is zero");
    status = out[40:38];
    data   = out[15:0];
  endtask

  task automatic run(input logic [2:0] op, input logic [21:0] addr, input logic [15:0] data,
                     output logic [2:0] status, output logic [15:0] rdata);
    logic [DrBits-1:0] out;
    dr_scan(command(op, addr, data), out);
    poll(status, rdata);
  endtask

  task automatic expect_status(input logic [2:0] op, input logic [21:0] addr,
                               input logic [15:0] data, input logic [2:0] expected,
                               input string what);
    logic [ 2:0] status;
    logic [15:0] rdata;
    run(op, addr, data, status, rdata);
    expect_true(status == expected, $sformatf("%s: status %0d, expected %0d", what, status, expected
                ));
  endtask

  // Spec map of a debug address onto the models
  function automatic logic [15:0] dtcm_word(int unsigned addr);
    return u_dtcm.mem[addr/2][16*(addr%2)+:16];
  endfunction

  function automatic logic [15:0] itcm_half(int unsigned byte_addr);
    return u_itcm.mem[byte_addr/4][16*((byte_addr/2)%2)+:16];
  endfunction

  // ---------------------------------------------------------------------------
  // MEMORY COMMANDS
  // ---------------------------------------------------------------------------
  task automatic check_memory();
    logic [2:0] status;
    logic [15:0] rdata;
    logic [15:0] value;
    logic [15:0] other;
    int unsigned addr;

    for (int run_index = 0; run_index < 24; run_index++) begin
      addr  = $urandom_range(DtcmWords - 1);
      value = 16'($urandom());
      other = dtcm_word(addr ^ 1);
      run(3'd7, 22'(addr), value, status, rdata);
      expect_true(status == StDone, $sformatf("DTCM write %h status %0d", addr, status));
      expect_true(dtcm_word(addr) == value, $sformatf("DTCM word %h written", addr));
      expect_true(dtcm_word(addr ^ 1) == other, "the other word of the pair is kept");
      u_dtcm.mem[addr/2][16*(1-addr%2)+:16] = 16'($urandom());
      run(3'd6, 22'(addr), '0, status, rdata);
      expect_true(status == StDone && rdata == value, $sformatf(
                  "DTCM read %h: status %0d data %h, expected %h", addr, status, rdata, value));
    end

    for (int run_index = 0; run_index < 24; run_index++) begin
      addr  = 2 * $urandom_range(2 * ItcmWords - 1);
      value = 16'($urandom());
      other = itcm_half(addr ^ 2);
      run(3'd7, 22'(addr) | 22'h20_0000, value, status, rdata);
      expect_true(status == StDone, $sformatf("ITCM write %h status %0d", addr, status));
      expect_true(itcm_half(addr) == value, $sformatf("ITCM half at byte %h written", addr));
      expect_true(itcm_half(addr ^ 2) == other, "the other half of the ITCM word is kept");
      run(3'd6, 22'(addr) | 22'h20_0000, '0, status, rdata);
      expect_true(status == StDone && rdata == value, $sformatf(
                  "ITCM read %h: status %0d data %h, expected %h", addr, status, rdata, value));
    end

    // Uncorrectable words
    addr = 16'h0123;
    u_dtcm.bad[addr/2] = 1'b1;
    expect_status(3'd6, 22'(addr), '0, StError, "uncorrectable DTCM word");
    u_dtcm.bad.delete();
    addr = 16'h0444;
    u_itcm.bad[addr/4] = 1'b1;
    expect_status(3'd6, 22'(addr) | 22'h20_0000, '0, StError, "uncorrectable ITCM word");
    u_itcm.bad.delete();

    // Register window
    for (int run_index = 0; run_index < 8; run_index++) begin
      addr = $urandom_range(16'h83FF, 16'h8100);
      value = 16'($urandom());
      mmr_writes = 0;
      run(3'd7, 22'(addr), value, status, rdata);
      expect_true(
          status == StDone && mmr_writes == 1 && mmr_write_addr == 16'(addr) &&
                  mmr_write_data == value,
          $sformatf("register write %h", addr));
      run(3'd6, 22'(addr), '0, status, rdata);
      expect_true(status == StDone && rdata == (16'(addr) ^ MmrTwist), $sformatf(
                  "register read %h: %h", addr, rdata));
    end
    expect_true(!mmr_user_seen, "debug register accesses are supervisor accesses");

    // Addresses that answer error and touch nothing
    mmr_writes = 0;
    begin
      int unsigned accepted_before;
      accepted_before = dbg_dtcm_accepted + u_itcm.accepted;
      expect_status(3'd7, 22'(DtcmWords), 16'h1, StError, "data fault range");
      expect_status(3'd7, 22'h00_7FFF, 16'h1, StError, "top of the data fault range");
      expect_status(3'd6, 22'h00_8000, 16'h1, StError, "core registers by a memory command");
      expect_status(3'd7, 22'h00_80FF, 16'h1, StError, "last core register");
      expect_status(3'd6, 22'h00_8400, 16'h1, StError, "above the register window");
      expect_status(3'd7, 22'h00_C000, 16'h1, StError, "external data window");
      expect_status(3'd6, 22'h00_FFFF, 16'h1, StError, "top of the external data window");
      expect_status(3'd6, 22'h01_0000, 16'h1, StError, "data address above 16 bits");
      expect_status(3'd7, 22'h20_0000 | 22'(4 * ItcmWords), 16'h1, StError, "program fault range");
      expect_status(3'd6, 22'h30_0000, 16'h1, StError, "external program space");
      expect_status(3'd7, 22'h3F_FFFE, 16'h1, StError, "top of the external program space");
      expect_status(3'd6, 22'h20_0001, 16'h1, StError, "odd program address");
      expect_true(dbg_dtcm_accepted + u_itcm.accepted == accepted_before,
                  "error answers reach no memory");
      expect_true(mmr_writes == 0, "error answers reach no register");
    end
    expect_true(u_dtcm.range_errors == 0 && u_itcm.range_errors == 0,
                "every memory request inside its memory");
  endtask

  // ---------------------------------------------------------------------------
  // REGISTER COMMANDS AND RUN CONTROL
  // ---------------------------------------------------------------------------
  task automatic check_registers();
    logic [2:0] status;
    logic [15:0] rdata;
    int unsigned count_before;

    halted = 1'b0;
    count_before = reg_count;
    expect_status(3'd4, 22'h00_0005, '0, StNotHalted, "register read while running");
    expect_status(3'd5, 22'h00_0039, 16'h1, StNotHalted, "halt-on-reset write while running");
    expect_true(reg_count == count_before, "no core register access while running");
    expect_true(!halt_on_reset, "halt-on-reset unchanged");

    halted = 1'b1;
    for (int run_index = 0; run_index < 8; run_index++) begin
      logic [ 5:0] index;
      logic [ 1:0] part;
      logic [15:0] value;
      index     = 6'($urandom_range(6'h38));
      part      = 2'($urandom_range(2));
      value     = 16'($urandom());
      reg_rdata = 16'($urandom());
      reg_error = 1'b0;
      run(3'd4, 22'({part, index}), '0, status, rdata);
      expect_true(
          status == StDone && rdata == reg_rdata && !reg_seen.write &&
                  reg_seen.index == index && reg_seen.part == reg_part_e'(part),
          $sformatf("core register read %h part %0d", index, part));
      run(3'd5, 22'({part, index}), value, status, rdata);
      expect_true(
          status == StDone && reg_seen.write && reg_seen.index == index && reg_seen.wdata == value,
          $sformatf("core register write %h", index));
    end
    reg_error = 1'b1;
    expect_status(3'd4, 22'h00_0001, '0, StError, "core refuses a register read");
    reg_error = 1'b0;
    count_before = reg_count;
    expect_status(3'd4, 22'h00_00C1, '0, StError, "reserved register part");
    expect_true(reg_count == count_before, "reserved part reaches no register");

    // Debug registers: DBG_CTRL, BP0..BP3, WP0 and WP1
    expect_status(3'd5, 22'h00_0039, 16'h007F, StDone, "DBG_CTRL write");
    for (int bp_index = 0; bp_index < 4; bp_index++) begin
      expect_status(3'd5, 22'h3A + 22'(bp_index), 16'h1000 * 16'(bp_index) + 16'h0246, StDone,
                    "BP low write");
      expect_status(3'd5, 22'h7A + 22'(bp_index), 16'hFF10 + 16'(bp_index), StDone,
                    "BP high write");
    end
    for (int wp_index = 0; wp_index < 2; wp_index++) begin
      expect_status(3'd5, 22'h3E + 22'(wp_index), 16'h2000 + 16'(wp_index), StDone,
                    "WP address write");
      expect_status(3'd5, 22'h7E + 22'(wp_index), 16'h000F << wp_index, StDone, "WP mask write");
    end
    expect_true(halt_on_reset, "halt-on-reset from DBG_CTRL bit 0");
    for (int bp_index = 0; bp_index < 4; bp_index++) begin
      expect_true(
          bp[bp_index].enable && bp[bp_index].addr ==
                  {8'h10 + 8'(bp_index), 16'h1000 * 16'(bp_index) + 16'h0246},
          $sformatf("BP%0d out: %p", bp_index, bp[bp_index]));
      run(3'd4, 22'h7A + 22'(bp_index), '0, status, rdata);
      expect_true(status == StDone && rdata == 16'h0010 + 16'(bp_index),
                  "BP high reads 23:16 only");
    end
    for (int wp_index = 0; wp_index < 2; wp_index++) begin
      expect_true(
          wp[wp_index].enable && wp[wp_index].addr == 16'h2000 + 16'(wp_index) &&
                  wp[wp_index].mask == 16'h000F << wp_index,
          $sformatf("WP%0d out", wp_index));
      run(3'd4, 22'h3E + 22'(wp_index), '0, status, rdata);
      expect_true(status == StDone && rdata == 16'h2000 + 16'(wp_index), "WP address read");
    end
    run(3'd4, 22'h39, '0, status, rdata);
    expect_true(status == StDone && rdata == 16'h007F, "DBG_CTRL read");
    run(3'd4, 22'hB9, '0, status, rdata);
    expect_true(status == StDone && rdata == 16'h0000, "bits 39:32 of a debug register");
    expect_status(3'd5, 22'h00_0039, 16'h0021, StDone, "DBG_CTRL write");
    expect_true(halt_on_reset && !bp[0].enable && !bp[3].enable && wp[0].enable && !wp[1].enable,
                "enables follow DBG_CTRL");

    // Run control
    for (int op = 1; op <= 3; op++) begin
      run_error = 1'b0;
      count_before = run_count;
      expect_status(3'(op), '0, '0, StDone, $sformatf("run control op %0d", op));
      expect_true(run_count == count_before + 1 && run_seen == dbg_run_e'(op - 1),
                  "one run-control request of the right kind");
      run_error = 1'b1;
      expect_status(3'(op), '0, '0, StError, $sformatf("run control op %0d refused", op));
    end
    run_error = 1'b0;
    halted = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // REGISTER PARITY
  // ---------------------------------------------------------------------------
  // Stored bits are flipped by hierarchy just after an edge, as an upset would. The event
  // must follow two edges later, once, with the register index in its address.
  hii_pkg::err_event_t cfg_log[$];

  always @(posedge clk) begin
    if (rst_n && cfg_event.valid) begin
      cfg_log.push_back(cfg_event);
    end
  end

  task automatic expect_cfg_event(logic [5:0] index, string what);
    @(posedge clk);
    #1;
    expect_true(!cfg_event.valid, $sformatf("%s: event one cycle after the upset", what));
    @(posedge clk);
    #1;
    expect_true(cfg_event.valid && cfg_event.array == ArrDbg && cfg_event.kind == ErrParity &&
                    cfg_event.addr == 24'(index) && cfg_event.syndrome == '0,
                $sformatf("%s: event %p two cycles after the upset, index %h expected", what,
                          cfg_event, index));
    @(posedge clk);
    #1;
    expect_true(cfg_log.size() == 1, $sformatf("%s: %0d events logged", what, cfg_log.size()));
    cfg_log.delete();
  endtask

  task automatic expect_no_cfg_event(string what);
    expect_true(cfg_log.size() == 0, $sformatf("%s: %0d more events, first at %h", what,
                                               cfg_log.size(),
                                               cfg_log.size() != 0 ? cfg_log[0].addr : '0));
    cfg_log.delete();
  endtask

  task automatic check_register_parity();
    logic [2:0] status;
    logic [15:0] rdata;

    halted = 1'b1;
    expect_status(3'd5, 22'h39, 16'h007F, StDone, "DBG_CTRL write");
    for (int bp_index = 0; bp_index < 4; bp_index++) begin
      expect_status(3'd5, 22'h3A + 22'(bp_index), 16'h0100 + 16'(bp_index), StDone, "BP low");
      expect_status(3'd5, 22'h7A + 22'(bp_index), 16'h0021, StDone, "BP high");
    end
    for (int wp_index = 0; wp_index < 2; wp_index++) begin
      expect_status(3'd5, 22'h3E + 22'(wp_index), 16'h0400 + 16'(wp_index), StDone, "WP addr");
      expect_status(3'd5, 22'h7E + 22'(wp_index), 16'h0003, StDone, "WP mask");
    end
    repeat (4) @(posedge clk);
    expect_no_cfg_event("writes");

    // BP1 low part: no match while bad, the stored value reads back, a write of the part fixes it
    @(posedge clk);
    #1;
    u_dbg.bp_addr_q[1][3] = ~u_dbg.bp_addr_q[1][3];
    expect_true(bp[1].enable, "BP1 still enabled in the cycle of its upset");
    expect_cfg_event(6'h3B, "BP1 bit 3");
    expect_true(!bp[1].enable && bp[0].enable && bp[2].enable && wp[0].enable,
                "only BP1 stops matching");
    run(3'd4, 22'h3B, '0, status, rdata);
    expect_true(status == StDone && rdata == 16'h0109, $sformatf("BP1 reads %h", rdata));
    expect_no_cfg_event("BP1 bit 3, once");
    expect_status(3'd5, 22'h3B, 16'h0101, StDone, "BP1 low rewritten");
    repeat (2) @(posedge clk);
    expect_true(bp[1].enable && bp[1].addr == 24'h21_0101, "BP1 matches again");
    expect_no_cfg_event("BP1 rewritten");

    // BP2 high part parity: a write of the other part leaves the register bad
    @(posedge clk);
    #1;
    u_dbg.bp_par_q[2][1] = ~u_dbg.bp_par_q[2][1];
    expect_cfg_event(6'h3C, "BP2 high parity");
    expect_status(3'd5, 22'h3C, 16'h0202, StDone, "BP2 low over a bad high part");
    repeat (2) @(posedge clk);
    expect_true(!bp[2].enable, "BP2 matches after a write of its good part");
    expect_no_cfg_event("BP2 low write");
    expect_status(3'd5, 22'h7C, 16'h0021, StDone, "BP2 high rewritten");
    repeat (2) @(posedge clk);
    expect_true(bp[2].enable && bp[2].addr == 24'h21_0202, "BP2 matches again");
    expect_no_cfg_event("BP2 rewritten");

    // WP0 mask and WP1 address parity
    @(posedge clk);
    #1;
    u_dbg.wp_mask_q[0][5] = ~u_dbg.wp_mask_q[0][5];
    expect_cfg_event(6'h3E, "WP0 mask bit 5");
    expect_true(!wp[0].enable && wp[1].enable, "only WP0 stops matching");
    @(posedge clk);
    #1;
    u_dbg.wp_par_q[1][0] = ~u_dbg.wp_par_q[1][0];
    expect_cfg_event(6'h3F, "WP1 address parity");
    expect_true(!wp[1].enable, "WP1 stops matching");
    expect_status(3'd5, 22'h7E, 16'h0003, StDone, "WP0 mask rewritten");
    expect_status(3'd5, 22'h3F, 16'h0401, StDone, "WP1 address rewritten");
    repeat (2) @(posedge clk);
    expect_true(wp[0].enable && wp[1].enable, "watchpoints match again");
    expect_no_cfg_event("watchpoints rewritten");

    // DBG_CTRL: reset value while bad, halt-on-reset off at once
    @(posedge clk);
    #1;
    u_dbg.ctrl_q[3] = ~u_dbg.ctrl_q[3];
    #1;
    expect_true(!halt_on_reset, "halt-on-reset in the cycle of a DBG_CTRL upset");
    expect_cfg_event(6'h39, "DBG_CTRL bit 3");
    for (int bp_index = 0; bp_index < 4; bp_index++) begin
      expect_true(!bp[bp_index].enable, $sformatf("BP%0d matches with DBG_CTRL bad", bp_index));
    end
    expect_true(!wp[0].enable && !wp[1].enable, "a watchpoint matches with DBG_CTRL bad");

    // an entry still bad after rst_ni is reported again, and halt-on-reset stays off
    halted   = 1'b0;
    rst_n_in = 1'b0;
    repeat (3) @(posedge clk);
    cfg_log.delete();
    rst_n_in = 1'b1;
    repeat (8) @(posedge clk);
    expect_true(!halt_on_reset, "halt-on-reset after rst_ni with DBG_CTRL bad");
    expect_true(cfg_log.size() == 1 && cfg_log[0].addr == 24'h39, $sformatf(
                "%0d events after rst_ni with DBG_CTRL bad", cfg_log.size()));
    cfg_log.delete();
    halted = 1'b1;
    expect_status(3'd5, 22'h39, 16'h007F, StDone, "DBG_CTRL rewritten");
    repeat (2) @(posedge clk);
    expect_true(halt_on_reset && bp[3].enable && wp[1].enable, "DBG_CTRL acts again");
    expect_no_cfg_event("DBG_CTRL rewritten");

    // two registers at once: the lower index first
    @(posedge clk);
    #1;
    u_dbg.bp_par_q[0][0] = ~u_dbg.bp_par_q[0][0];
    u_dbg.ctrl_par_q = ~u_dbg.ctrl_par_q;
    expect_cfg_event(6'h39, "DBG_CTRL and BP0");
    expect_true(cfg_event.valid && cfg_event.addr == 24'h3A, $sformatf(
                "BP0 a cycle after DBG_CTRL: %p", cfg_event));
    repeat (4) @(posedge clk);
    cfg_log.delete();

    // trst_ni clears the registers and their parity
    trst_n_in = 1'b0;
    repeat (3) @(posedge clk);
    trst_n_in = 1'b1;
    repeat (4) @(posedge clk);
    expect_true(u_dbg.entry_bad == '0, "entries bad after trst_ni");
    expect_no_cfg_event("trst_ni");
    tck_step(1'b1);
    tap_init();
    halted = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // RESETS
  // ---------------------------------------------------------------------------
  // trst_ni in the middle of a DTCM write: the write completes and its result is dropped
  task automatic check_trst_mid_command();
    logic [DrBits-1:0] out;
    logic [2:0] status;
    logic [15:0] rdata;
    int unsigned addr = 16'h0ABC;
    logic [15:0] value = 16'hC0DE;

    u_dtcm.mem[addr/2] = '0;
    u_dtcm.stall = 1'b1;
    dr_scan(command(3'd7, 22'(addr), value), out);
    idle(4);
    expect_true(cmd_valid, "command running in the clk_i domain");
    #(TckHalf / 3);
    trst_n_in = 1'b0;
    #(3 * TckHalf);
    expect_true(capture[40:38] == StDone, "trst_ni clears the TCK side");
    trst_n_in = 1'b1;
    repeat (10) @(posedge clk);
    expect_true(dtcm_word(addr) == '0, "the write waits for the memory");
    u_dtcm.stall = 1'b0;
    repeat (40) @(posedge clk);
    expect_true(dtcm_word(addr) == value, "the write in flight completes after trst_ni");
    expect_true(!cmd_valid && u_cdc.ack_q == 1'b0, "the clk_i side drops the result");

    // The first TCK after trst_ni starts the next access
    u_dtcm.mem[(addr+2)/2][16*(addr%2)+:16] = 16'h7777;
    tap_init();
    run(3'd6, 22'(addr + 2), '0, status, rdata);
    expect_true(status == StDone && rdata == 16'h7777, $sformatf(
                "first command after trst_ni: status %0d data %h", status, rdata));

    // trst_ni right after Update-DR, before or while the request crosses
    for (int delay = 0; delay < 12; delay++) begin
      logic [15:0] old_value;
      addr      = $urandom_range(DtcmWords - 1);
      old_value = dtcm_word(addr);
      value     = ~old_value;
      fork
        dr_scan(command(3'd7, 22'(addr), value), out);
        begin
          @(posedge update);
          @(posedge tck);
          #(delay * 11000);
          trst_n_in = 1'b0;
        end
      join_any
      wait fork;
      #(TckHalf);
      trst_n_in = 1'b1;
      tck_step(1'b1);
      repeat (20) @(posedge clk);
      expect_true(dtcm_word(addr) == old_value || dtcm_word(addr) == value,
                  "trst_ni leaves the write done or not done");
      tap_init();
      run(3'd6, 22'(addr), '0, status, rdata);
      expect_true(status == StDone && rdata == dtcm_word(addr), $sformatf(
                  "read after trst_ni at +%0d ps: status %0d", delay * 11000, status));
    end
  endtask

  // rst_ni in the middle of a command answers core in reset, and the access is not made
  task automatic check_rst_mid_command();
    logic [DrBits-1:0] out;
    logic [2:0] status;
    logic [15:0] rdata;
    int unsigned addr = 16'h1357;
    int unsigned accepted_before;

    u_dtcm.mem[addr/2] = '0;
    u_dtcm.stall = 1'b1;
    dr_scan(command(3'd7, 22'(addr), 16'hBEEF), out);
    idle(4);
    expect_true(cmd_valid, "command running in the clk_i domain");
    accepted_before = dbg_dtcm_accepted;
    @(negedge clk);
    rst_n_in = 1'b0;
    repeat (2) @(negedge clk);
    rst_n_in = 1'b1;
    u_dtcm.stall = 1'b0;
    poll(status, rdata);
    expect_true(status == StReset, $sformatf("short rst_ni pulse: status %0d", status));
    repeat (20) @(posedge clk);
    expect_true(dbg_dtcm_accepted == accepted_before && dtcm_word(addr) == '0,
                "the reset command reaches no memory");

    // rst_ni held low: commands answer core in reset at once
    rst_n_in = 1'b0;
    expect_status(3'd6, 22'(addr), '0, StReset, "read while rst_ni is low");
    u_dtcm.stall = 1'b1;
    rst_n_in = 1'b1;
    repeat (4) @(posedge clk);
    expect_status(3'd6, 22'h00_8123, '0, StDone, "register read after the release");
    u_dtcm.stall = 1'b0;

    // rst_ni with the command in flight and held for many TCK cycles
    u_dtcm.stall = 1'b1;
    dr_scan(command(3'd7, 22'(addr), 16'hBEEF), out);
    idle(3);
    rst_n_in = 1'b0;
    poll(status, rdata);
    expect_true(status == StReset, "rst_ni held: status core in reset");
    u_dtcm.stall = 1'b0;
    rst_n_in = 1'b1;
    expect_status(3'd7, 22'(addr), 16'h4321, StDone, "write after the release");
    expect_true(dtcm_word(addr) == 16'h4321, "write after the release lands");

    // The release of rst_ni meets a command: the answer and the memory must agree
    begin
      int unsigned lead;
      bit seen_reset = 1'b0;
      bit seen_done = 1'b0;
      time scan_to_update;
      time start;

      start = $time;
      fork
        dr_scan(command(3'd0, '0, '0), out);
        begin
          @(posedge update);
          scan_to_update = $time - start;
        end
      join

      for (int step_index = 0; step_index < 48; step_index++) begin
        logic [15:0] old_value;
        logic [15:0] value;
        addr      = $urandom_range(DtcmWords - 1);
        old_value = dtcm_word(addr);
        value     = ~old_value;
        lead      = step_index * 13000;
        rst_n_in  = 1'b0;
        idle(2);
        start = $time;
        fork
          dr_scan(command(3'd7, 22'(addr), value), out);
          begin
            #(scan_to_update > lead ? scan_to_update - lead : 0);
            rst_n_in = 1'b1;
          end
        join
        poll(status, rdata);
        repeat (10) @(posedge clk);
        if (status == StReset) begin
          seen_reset = 1'b1;
          expect_true(dtcm_word(addr) == old_value, $sformatf(
                      "core in reset and no write, release %0d ps ahead", lead));
        end else begin
          seen_done = 1'b1;
          expect_true(status == StDone && dtcm_word(addr) == value, $sformatf(
                      "done and written, release %0d ps ahead: status %0d", lead, status));
        end
      end
      expect_true(seen_reset && seen_done, "both outcomes met across the release");
    end
  endtask

  // Sticky debug registers: kept by rst_ni, cleared by trst_ni
  task automatic check_sticky();
    halted = 1'b1;
    expect_status(3'd5, 22'h00_0039, 16'h0001, StDone, "set halt-on-reset");
    halted   = 1'b0;
    rst_n_in = 1'b0;
    repeat (3) @(posedge clk);
    rst_n_in = 1'b1;
    repeat (3) @(posedge clk);
    expect_true(halt_on_reset, "halt-on-reset outlives rst_ni");
    trst_n_in = 1'b0;
    repeat (3) @(posedge clk);
    expect_true(!halt_on_reset, "trst_ni clears halt-on-reset");
    trst_n_in = 1'b1;
    tck_step(1'b1);
    tap_init();
  endtask

  // ---------------------------------------------------------------------------
  // COUNTERS
  // ---------------------------------------------------------------------------
  longint unsigned model_cycles = 0;
  longint unsigned model_stalls = 0;

  always @(posedge clk) begin
    if (rst_n && !halted) begin
      model_cycles++;
      if (d_hold) begin
        model_stalls++;
      end
    end
  end

  always @(negedge clk) d_hold <= $urandom_range(4) != 0;

  task automatic cnt_read(input daddr_t addr, output word_t data);
    @(negedge clk);
    cnt_req = '{
        valid: 1'b1,
        write: 1'b0,
        pair: 1'b0,
        addr: addr,
        wdata: '0,
        wdata_hi: '0,
        user: 1'b0
    };
    #1;
    data = cnt_rsp.rdata;
    @(negedge clk);
    cnt_req = '0;
  endtask

  task automatic cnt_write(input daddr_t addr, input word_t data);
    @(negedge clk);
    cnt_req = '{
        valid: 1'b1,
        write: 1'b1,
        pair: 1'b0,
        addr: addr,
        wdata: data,
        wdata_hi: '0,
        user: 1'b0
    };
    @(negedge clk);
    cnt_req = '0;
  endtask

  task automatic check_counters();
    word_t low;
    word_t high;
    longint unsigned expected_cycles;
    longint unsigned expected_stalls;

    @(negedge clk);
    rst_n_in = 1'b0;
    halted   = 1'b0;
    @(negedge clk);
    model_cycles = 0;
    model_stalls = 0;
    rst_n_in = 1'b1;
    repeat (100000) @(posedge clk);

    @(negedge clk);
    cnt_req = '{
        valid: 1'b1,
        write: 1'b0,
        pair: 1'b0,
        addr: 16'h8280,
        wdata: '0,
        wdata_hi: '0,
        user: 1'b0
    };
    #1;
    low = cnt_rsp.rdata;
    expected_cycles = model_cycles;
    @(negedge clk);
    cnt_req = '0;
    repeat (70000) @(posedge clk);
    cnt_read(16'h8281, high);
    expect_true({high, low} == 32'(expected_cycles), $sformatf(
                "CYC %h, expected %h", {high, low}, expected_cycles));

    @(negedge clk);
    cnt_req = '{
        valid: 1'b1,
        write: 1'b0,
        pair: 1'b0,
        addr: 16'h8282,
        wdata: '0,
        wdata_hi: '0,
        user: 1'b0
    };
    #1;
    low = cnt_rsp.rdata;
    expected_stalls = model_stalls;
    @(negedge clk);
    cnt_req = '0;
    repeat (70000) @(posedge clk);
    cnt_read(16'h8283, high);
    expect_true({high, low} == 32'(expected_stalls), $sformatf(
                "STALL %h, expected %h", {high, low}, expected_stalls));
    expect_true(expected_stalls > 0 && expected_stalls < model_cycles,
                "stall count between zero and the cycle count");

    // A pair read returns the low half with the high bits it latches, as a read of the
    // high register right after it would
    for (int counter = 0; counter < 2; counter++) begin
      word_t latched;
      @(negedge clk);
      cnt_req = '0;
      cnt_req.valid = 1'b1;
      cnt_req.pair = 1'b1;
      cnt_req.addr = counter == 0 ? 16'h8280 : 16'h8282;
      #1;
      low = cnt_rsp.rdata;
      high = cnt_rsp.rdata_hi;
      expected_cycles = counter == 0 ? model_cycles : model_stalls;
      @(negedge clk);
      cnt_req = '0;
      expect_true({high, low} == 32'(expected_cycles) && high != '0, $sformatf(
                  "pair read of counter %0d %h, expected %h", counter, {high, low},
                  expected_cycles));
      repeat (70000) @(posedge clk);
      cnt_read(counter == 0 ? 16'h8281 : 16'h8283, latched);
      expect_true(latched == high, $sformatf(
                  "pair read of counter %0d latched %h, high half %h", counter, latched, high));
    end
    @(negedge clk);
    cnt_req = '0;
    cnt_req.valid = 1'b1;
    cnt_req.pair = 1'b1;
    cnt_req.addr = 16'h8284;
    #1;
    expect_true(cnt_rsp.rdata == '0 && cnt_rsp.rdata_hi == '0, "unlisted pair reads zero");
    @(negedge clk);
    cnt_req = '0;

    // Writes change nothing, other addresses read zero
    cnt_write(16'h8280, 16'h0);
    cnt_write(16'h8281, 16'hFFFF);
    cnt_read(16'h8280, low);
    expected_cycles = model_cycles;
    cnt_read(16'h8281, high);
    expect_true({high, low} == 32'(expected_cycles - 1), "counters ignore writes");
    for (int offset = 4; offset < 8; offset++) begin
      cnt_read(16'h8280 + daddr_t'(offset), low);
      expect_true(low == '0, "unlisted debug register reads zero");
    end
    cnt_read(16'h82FF, low);
    expect_true(low == '0, "last debug register address reads zero");

    // Stopped while halted
    @(negedge clk);
    halted = 1'b1;
    cnt_read(16'h8280, low);
    cnt_read(16'h8281, high);
    expected_cycles = {high, low};
    repeat (500) @(posedge clk);
    cnt_read(16'h8280, low);
    cnt_read(16'h8281, high);
    expect_true({high, low} == 32'(expected_cycles), "cycle counter stops while halted");
    @(negedge clk);
    halted = 1'b0;
    repeat (5) @(posedge clk);
    cnt_read(16'h8280, low);
    expect_true(low != expected_cycles[15:0], "cycle counter runs again");

    rst_n_in = 1'b0;
    @(negedge clk);
    rst_n_in = 1'b1;
    repeat (3) @(posedge clk);
    cnt_read(16'h8282, low);
    cnt_read(16'h8283, high);
    expect_true(high == '0 && low < 16'd8, "rst_ni clears the counters");
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    // The flops start from random state and take rst_ni at the first clock edge, so the
    // assertions wait for the reset
    $assertoff;
    rst_n_in  = 1'b1;
    trst_n_in = 1'b1;
    #1;
    rst_n_in  = 1'b0;
    trst_n_in = 1'b0;
    halted    = 1'b0;
    cnt_req   = '0;
    d_hold    = 1'b0;
    reg_rdata = '0;
    for (int word = 0; word < ItcmWords; word++) begin
      u_itcm.mem[word] = $urandom();
    end
    for (int word = 0; word < DtcmWords / 2; word++) begin
      u_dtcm.mem[word] = $urandom();
    end
    repeat (4) @(posedge clk);
    $asserton;
    rst_n_in  = 1'b1;
    trst_n_in = 1'b1;
    tck_step(1'b1);
    tck_step(1'b1);
    tap_init();

    check_memory();
    check_registers();
    check_register_parity();
    check_trst_mid_command();
    check_rst_mid_command();
    check_sticky();
    check_counters();

    expect_true(dma_answers > 1000 && dma_errors == 0, $sformatf(
                "DMA answers %0d, wrong %0d", dma_answers, dma_errors));
    expect_true(dma_lost_to_debug > 0, "DMA requests waited for debug");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "debug checks failed");
    end
    $finish;
  end

endmodule
