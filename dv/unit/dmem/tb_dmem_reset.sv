// DTCM contents across an asynchronous rst_ni that falls while a store is presented.
module tb_dmem_reset #(
    parameter int unsigned DTCM_WORDS = 32768,
    parameter int unsigned BANKS      = 16
);

  import hii_pkg::*;

  localparam int unsigned Words = DTCM_WORDS / BANKS;
  localparam int unsigned CodeWidth = 22;
  localparam int unsigned Trials = 40;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  dm_read_t rd_b, rd_c, rd_d;
  logic ac1_valid, ac1_advance, ac1_hold, ac2_advance, r_advance, flush;
  dm_rdata_t rdata_b, rdata_c, rdata_d;
  dm_write_t wr_e, wr_f;
  logic w_hold;
  logic w_force;
  tcm_req_t ext_req;
  logic ext_ready;
  tcm_rsp_t ext_rsp;
  logic ext_keep;
  mmr_req_t mmr_req;
  mmr_rsp_t mmr_rsp;
  logic itcm_scrub_en;
  err_event_t err_event;
  err_event_t cfg_event;

  always #5 clk = ~clk;

  hii_dmem #(
      .DTCM_WORDS(DTCM_WORDS),
      .BANKS     (BANKS)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ram_rst_ni     (rst_n),
      .rd_b_i         (rd_b),
      .rd_c_i         (rd_c),
      .rd_d_i         (rd_d),
      .ac1_valid_i    (ac1_valid),
      .ac1_advance_i  (ac1_advance),
      .ac1_hold_o     (ac1_hold),
      .ac2_advance_i  (ac2_advance),
      .r_advance_i    (r_advance),
      .flush_i        (flush),
      .rdata_b_o      (rdata_b),
      .rdata_c_o      (rdata_c),
      .rdata_d_o      (rdata_d),
      .wr_e_i         (wr_e),
      .wr_f_i         (wr_f),
      .w_hold_o       (w_hold),
      .w_force_o      (w_force),
      .ext_req_i      (ext_req),
      .ext_ready_o    (ext_ready),
      .ext_rsp_o      (ext_rsp),
      .ext_keep_i     (ext_keep),
      .mmr_req_i      (mmr_req),
      .mmr_rsp_o      (mmr_rsp),
      .itcm_scrub_en_o(itcm_scrub_en),
      .err_event_o    (err_event),
      .cfg_event_o    (cfg_event)
  );

  // ---------------------------------------------------------------------------
  // RESULTS
  // ---------------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned failed = 0;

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
  // BACKDOOR
  // ---------------------------------------------------------------------------
  logic [CodeWidth-1:0] snapshot[BANKS][Words];
  logic [CodeWidth-1:0] current[BANKS][Words];
  event sample_event;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_peek
    always @(sample_event) begin
      for (int row = 0; row < int'(Words); row++) begin
        current[bank][row] = u_dut.gen_bank[bank].u_sram.peek($clog2(Words)'(row));
      end
    end
  end

  task automatic sample ();
    ->sample_event;
    #1;
  endtask

  task automatic take_snapshot();
    sample ();
    snapshot = current;
  endtask

  function automatic int bank_of(int word);
    return ((word / int'(2 * Words)) << 1) | (word & 1);
  endfunction

  function automatic int row_of(int word);
    return (word % int'(2 * Words)) >> 1;
  endfunction

  // Counts the words that differ from the snapshot, other than the one the store named
  task automatic count_changed(int named_word, output int changed);
    changed = 0;
    sample ();
    for (int bank = 0; bank < int'(BANKS); bank++) begin
      for (int row = 0; row < int'(Words); row++) begin
        if (current[bank][row] !== snapshot[bank][row] && !(bank == bank_of(
                named_word
            ) && row == row_of(
                named_word
            ))) begin
          changed++;
          if (changed <= 3) begin
            $display("  bank %0d row %0d: 0x%06h became 0x%06h", bank, row, snapshot[bank][row],
                     current[bank][row]);
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  task automatic drive_idle();
    rd_b = '0;
    rd_c = '0;
    rd_d = '0;
    ac1_valid = 1'b0;
    ac1_advance = 1'b0;
    ac2_advance = 1'b0;
    r_advance = 1'b0;
    flush = 1'b0;
    wr_e = '0;
    wr_f = '0;
    ext_req = '0;
    ext_keep = 1'b0;
    mmr_req = '0;
  endtask

  task automatic store(int word, logic [15:0] value);
    @(negedge clk);
    wr_e = '{valid: 1'b1, addr: daddr_t'(word), wide: 1'b0, data: 32'(value)};
    @(posedge clk);
    while (w_hold) begin
      @(posedge clk);
    end
    @(negedge clk);
    wr_e = '0;
  endtask

  // rst_ni falls late in the cycle of a granted store. The reset tree clears the store's
  // address and data flops first and its valid bit only after the next clk_i edge, which
  // the bench models by moving the inputs in that order. Only the named word may change.
  task automatic reset_during_store(int word, logic [15:0] value, logic [15:0] cleared_data,
                                    int cleared_word);
    int changed;
    take_snapshot();
    @(negedge clk);
    wr_e = '{valid: 1'b1, addr: daddr_t'(word), wide: 1'b0, data: 32'(value)};
    #3;
    rst_n = 1'b0;
    #1;
    wr_e.addr = daddr_t'(cleared_word);
    wr_e.data = 32'(cleared_data);
    @(posedge clk);
    #1;
    wr_e = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    count_changed(word, changed);
    check(changed == 0, $sformatf(
          "store to word 0x%04h cut by rst_ni changed %0d other words", word, changed));
  endtask

  initial begin
    drive_idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    for (int trial = 0; trial < Trials; trial++) begin
      int word;
      int cleared_word;
      word = $urandom_range(1, DTCM_WORDS - 1);
      cleared_word = trial % 2 == 0 ? 0 : (word & ~($urandom_range(1, 255)));

      // Both words hold something other than the cleared data before the cut
      store(cleared_word, 16'(trial + 1) | 16'h8000);
      store(word, 16'h5A5A ^ 16'(trial));
      repeat (2) @(negedge clk);
      reset_during_store(word, 16'hC3C3 ^ 16'(trial), 16'(trial % 3 == 0 ? 0 : trial),
                         cleared_word);
    end

    $display("tb_dmem_reset DTCM_WORDS=%0d BANKS=%0d", DTCM_WORDS, BANKS);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_dmem_reset failed");
    end
    $finish;
  end

  initial begin
    #(64'd50_000_000);
    $fatal(1, "tb_dmem_reset timed out");
  end

endmodule
