// Debug memory commands on the ITCM and DTCM, ahead of DMA requesters on the same ports.
module tb_dbg_mem;
  import hii_pkg::*;
  import hii_dbg_pkg::*;

  localparam int unsigned ItcmWords = 2048;
  localparam int unsigned DtcmWords = 8192;
  localparam int unsigned Banks = 8;
  localparam int unsigned Commands = 3000;

  // Regions: debug owns the lower half of each memory, DMA the upper half
  localparam int unsigned ItcmDmaFirst = ItcmWords / 2;
  localparam int unsigned DtcmDmaFirst = DtcmWords / 2;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  bit dma_on = 1'b0;

  int unsigned passed = 0;
  int unsigned failed = 0;

  always #7812 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  logic cmd_valid = 1'b0;
  dbg_cmd_t cmd;
  logic cmd_done;
  dbg_rsp_t rsp;
  tcm_req_t dbg_itcm_req;
  logic dbg_itcm_ready;
  tcm_rsp_t dbg_itcm_rsp;
  tcm_req_t dbg_dtcm_req;
  logic dbg_dtcm_ready;
  tcm_rsp_t dbg_dtcm_rsp;
  tcm_req_t dma_itcm_req;
  logic dma_itcm_ready;
  tcm_rsp_t dma_itcm_rsp;
  tcm_req_t dma_dtcm_req;
  logic dma_dtcm_ready;
  tcm_rsp_t dma_dtcm_rsp;
  tcm_req_t itcm_req;
  logic itcm_ready;
  tcm_rsp_t itcm_rsp;
  logic itcm_keep;
  tcm_req_t dtcm_req;
  logic dtcm_ready;
  tcm_rsp_t dtcm_rsp;
  logic dtcm_keep;
  mmr_req_t mmr_req;
  mmr_rsp_t unused_cnt_rsp;
  dbg_run_req_t unused_run_req;
  dbg_reg_req_t unused_reg_req;
  dbg_bp_t [Breakpoints-1:0] unused_bp;
  dbg_wp_t [Watchpoints-1:0] unused_wp;
  logic unused_halt_on_reset;
  ifetch_rsp_t unused_fetch_rsp;
  logic unused_fetch_gnt;
  err_event_t itcm_err;
  err_event_t dtcm_err;
  dm_rdata_t unused_rdata_b;
  dm_rdata_t unused_rdata_c;
  dm_rdata_t unused_rdata_d;
  logic unused_ac1_hold;
  logic unused_w_hold;
  mmr_rsp_t unused_dmem_mmr_rsp;
  logic unused_itcm_scrub_en;

  hii_pkg::err_event_t unused_dbg_cfg_event;

  hii_dbg #(
      .ITCM_WORDS(ItcmWords),
      .DTCM_WORDS(DtcmWords)
  ) u_dbg (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dbg_rst_ni     (rst_n),
      .cmd_valid_i    (cmd_valid),
      .cmd_i          (cmd),
      .cmd_done_o     (cmd_done),
      .rsp_o          (rsp),
      .itcm_req_o     (dbg_itcm_req),
      .itcm_ready_i   (dbg_itcm_ready),
      .itcm_rsp_i     (dbg_itcm_rsp),
      .dtcm_req_o     (dbg_dtcm_req),
      .dtcm_ready_i   (dbg_dtcm_ready),
      .dtcm_rsp_i     (dbg_dtcm_rsp),
      .mmr_req_o      (mmr_req),
      .mmr_gnt_i      (1'b1),
      .mmr_rsp_i      ('0),
      .cnt_req_i      ('0),
      .cnt_rsp_o      (unused_cnt_rsp),
      .d_hold_i       (1'b0),
      .run_req_o      (unused_run_req),
      .run_rsp_i      ('0),
      .halted_i       (1'b0),
      .reg_req_o      (unused_reg_req),
      .reg_rsp_i      ('0),
      .bp_o           (unused_bp),
      .wp_o           (unused_wp),
      .halt_on_reset_o(unused_halt_on_reset),
      .group_halt_i   (1'b0),
      .halted_o       (),
      .cfg_event_o    (unused_dbg_cfg_event)
  );

  hii_dbg_arb u_itcm_arb (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .dbg_req_i  (dbg_itcm_req),
      .dbg_ready_o(dbg_itcm_ready),
      .dbg_rsp_o  (dbg_itcm_rsp),
      .dma_req_i  (dma_itcm_req),
      .dma_ready_o(dma_itcm_ready),
      .dma_rsp_o  (dma_itcm_rsp),
      .mem_req_o  (itcm_req),
      .mem_ready_i(itcm_ready),
      .mem_rsp_i  (itcm_rsp),
      .mem_keep_o (itcm_keep)
  );

  hii_dbg_arb u_dtcm_arb (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .dbg_req_i  (dbg_dtcm_req),
      .dbg_ready_o(dbg_dtcm_ready),
      .dbg_rsp_o  (dbg_dtcm_rsp),
      .dma_req_i  (dma_dtcm_req),
      .dma_ready_o(dma_dtcm_ready),
      .dma_rsp_o  (dma_dtcm_rsp),
      .mem_req_o  (dtcm_req),
      .mem_ready_i(dtcm_ready),
      .mem_rsp_i  (dtcm_rsp),
      .mem_keep_o (dtcm_keep)
  );

  hii_itcm #(
      .ITCM_WORDS(ItcmWords)
  ) u_itcm (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ram_rst_ni (rst_n),
      .fetch_req_i('0),
      .fetch_gnt_o(unused_fetch_gnt),
      .fetch_rsp_o(unused_fetch_rsp),
      .ext_req_i  (itcm_req),
      .ext_ready_o(itcm_ready),
      .ext_rsp_o  (itcm_rsp),
      .ext_keep_i (itcm_keep),
      .scrub_en_i (1'b0),
      .fault_req_i('0),
      .fault_ack_o(),
      .err_event_o(itcm_err)
  );

  hii_pkg::err_event_t unused_scrub_cfg_event;

  hii_dmem #(
      .DTCM_WORDS(DtcmWords),
      .BANKS     (Banks)
  ) u_dmem (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ram_rst_ni     (rst_n),
      .rd_b_i         ('0),
      .rd_c_i         ('0),
      .rd_d_i         ('0),
      .ac1_valid_i    (1'b0),
      .ac1_advance_i  (1'b0),
      .ac1_hold_o     (unused_ac1_hold),
      .ac2_advance_i  (1'b0),
      .r_advance_i    (1'b0),
      .flush_i        (1'b0),
      .rdata_b_o      (unused_rdata_b),
      .rdata_c_o      (unused_rdata_c),
      .rdata_d_o      (unused_rdata_d),
      .wr_e_i         ('0),
      .wr_f_i         ('0),
      .w_hold_o       (unused_w_hold),
      .w_force_o      (),
      .ext_req_i      (dtcm_req),
      .ext_ready_o    (dtcm_ready),
      .ext_rsp_o      (dtcm_rsp),
      .ext_keep_i     (dtcm_keep),
      .mmr_req_i      ('0),
      .mmr_rsp_o      (unused_dmem_mmr_rsp),
      .itcm_scrub_en_o(unused_itcm_scrub_en),
      .err_event_o    (dtcm_err),
      .cfg_event_o    (unused_scrub_cfg_event)
  );

  // DMA in the upper halves: ITCM requests count 32-bit words, DTCM requests even words
  tb_dbg_dma #(
      .FIRST(ItcmDmaFirst),
      .WORDS(ItcmWords / 2),
      .STEP (1)
  ) u_itcm_dma (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .enable_i(dma_on),
      .req_o   (dma_itcm_req),
      .ready_i (dma_itcm_ready),
      .rsp_i   (dma_itcm_rsp)
  );

  tb_dbg_dma #(
      .FIRST(DtcmDmaFirst),
      .WORDS(DtcmWords / 4),
      .STEP (2)
  ) u_dtcm_dma (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .enable_i(dma_on),
      .req_o   (dma_dtcm_req),
      .ready_i (dma_dtcm_ready),
      .rsp_i   (dma_dtcm_rsp)
  );

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // Shadows of the debug halves, by the map of the specification
  logic [15:0] itcm_halves[ItcmWords];  // 16-bit halves of the lower ITCM half, by byte / 2
  logic [15:0] dtcm_words[DtcmWords / 2];
  int unsigned dma_errors_seen = 0;
  int unsigned dma_lost_to_debug = 0;

  always @(posedge clk) begin
    if (itcm_err.valid || dtcm_err.valid) begin
      dma_errors_seen++;
    end
    if ((dma_itcm_req.valid && dbg_itcm_req.valid) || (dma_dtcm_req.valid && dbg_dtcm_req.valid))
    begin
      dma_lost_to_debug++;
    end
  end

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

  task automatic command(input dbg_op_e op, input logic [21:0] addr, input logic [15:0] data,
                         output dbg_rsp_t result);
    int unsigned cycles = 0;
    @(negedge clk);
    cmd       = '{op: op, addr: addr, data: data};
    cmd_valid = 1'b1;
    do begin
      @(negedge clk);
      cycles++;
    end while (!cmd_done && cycles < 1000);
    expect_true(cycles < 1000, "command finishes");
    result    = rsp;
    cmd_valid = 1'b0;
  endtask

  task automatic random_commands(int unsigned count);
    dbg_rsp_t result;
    for (int unsigned index = 0; index < count; index++) begin
      logic [15:0] value;
      int unsigned addr;
      value = 16'($urandom());
      if ($urandom_range(1) == 0) begin
        addr = 2 * $urandom_range(ItcmWords - 1);  // byte address in the lower half
        if ($urandom_range(1) == 0) begin
          command(OpMemWrite, 22'h20_0000 | 22'(addr), value, result);
          itcm_halves[addr/2] = value;
          expect_true(result.status == StatusDone, $sformatf("ITCM write %h", addr));
        end else begin
          command(OpMemRead, 22'h20_0000 | 22'(addr), '0, result);
          expect_true(result.status == StatusDone && result.data == itcm_halves[addr/2], $sformatf(
                      "ITCM read %h: %h, expected %h", addr, result.data, itcm_halves[addr/2]));
        end
      end else begin
        addr = $urandom_range(DtcmWords / 2 - 1);
        if ($urandom_range(1) == 0) begin
          command(OpMemWrite, 22'(addr), value, result);
          dtcm_words[addr] = value;
          expect_true(result.status == StatusDone, $sformatf("DTCM write %h", addr));
        end else begin
          command(OpMemRead, 22'(addr), '0, result);
          expect_true(result.status == StatusDone && result.data == dtcm_words[addr], $sformatf(
                      "DTCM read %h: %h, expected %h", addr, result.data, dtcm_words[addr]));
        end
      end
    end
  endtask

  // The DMA halves as debug reads them, after DMA has stopped
  task automatic check_dma_halves();
    dbg_rsp_t result;
    for (int unsigned index = 0; index < 64; index++) begin
      int unsigned word;
      int unsigned half;
      word = $urandom_range(ItcmWords / 2 - 1);
      half = $urandom_range(1);
      command(OpMemRead, 22'h20_0000 | 22'(4 * (ItcmDmaFirst + word) + 2 * half), '0, result);
      expect_true(
          result.status == StatusDone && result.data == u_itcm_dma.shadow[word][16*half+:16],
          $sformatf("ITCM DMA word %0d half %0d read by debug", word, half));
      word = $urandom_range(DtcmWords / 4 - 1);
      command(OpMemRead, 22'(DtcmDmaFirst + 2 * word + half), '0, result);
      expect_true(
          result.status == StatusDone && result.data == u_dtcm_dma.shadow[word][16*half+:16],
          $sformatf("DTCM DMA word %0d half %0d read by debug", word, half));
    end
  endtask

  // Two flipped bits make a word uncorrectable
  task automatic check_uncorrectable();
    dbg_rsp_t result;
    // Word 0x0235 is bank {addr[12:11], addr[0]} = 1, row addr[10:1] = 0x11A
    int unsigned addr = 16'h0235;

    u_dmem.gen_bank[1].u_sram.flip_bit(10'h11A, 3);
    u_dmem.gen_bank[1].u_sram.flip_bit(10'h11A, 9);
    command(OpMemRead, 22'(addr), '0, result);
    expect_true(result.status == StatusError, "uncorrectable DTCM word answers error");
    command(OpMemRead, 22'(addr ^ 1), '0, result);
    expect_true(result.status == StatusError, "the other word of the pair answers error too");

    addr = 16'h0100;
    u_itcm.u_sram.flip_bit(addr / 4, 0);
    u_itcm.u_sram.flip_bit(addr / 4, 30);
    command(OpMemWrite, 22'h20_0000 | 22'(addr), 16'h1234, result);
    expect_true(result.status == StatusError, "ITCM write over an uncorrectable word");
    command(OpMemRead, 22'h20_0002 | 22'(addr), '0, result);
    expect_true(result.status == StatusError, "uncorrectable ITCM word answers error");
  endtask

  initial begin
    foreach (itcm_halves[index]) itcm_halves[index] = '0;
    foreach (dtcm_words[index]) dtcm_words[index] = '0;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    random_commands(Commands / 3);
    dma_on = 1'b1;
    random_commands(Commands);
    dma_on = 1'b0;
    repeat (20) @(negedge clk);
    check_dma_halves();
    expect_true(u_itcm_dma.mismatches == 0 && u_dtcm_dma.mismatches == 0,
                "every DMA answer carries its own word");
    expect_true(
        u_itcm_dma.answers == u_itcm_dma.reads + u_itcm_dma.writes &&
                u_dtcm_dma.answers == u_dtcm_dma.reads + u_dtcm_dma.writes,
        "every DMA request answered");
    expect_true(u_itcm_dma.reads > 100 && u_dtcm_dma.writes > 100, "DMA traffic ran");
    expect_true(dma_lost_to_debug > 50, $sformatf(
                "DMA waited for debug %0d times", dma_lost_to_debug));
    expect_true(dma_errors_seen == 0, "no memory errors before the injected ones");
    $display("longest DMA wait: ITCM %0d, DTCM %0d cycles", u_itcm_dma.longest_wait,
             u_dtcm_dma.longest_wait);
    check_uncorrectable();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "debug memory checks failed");
    end
    $finish;
  end

endmodule
