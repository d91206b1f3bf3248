// ITCM contents across an asynchronous rst_ni that falls while a DMA write is presented.
module tb_itcm_reset #(
    parameter int unsigned ITCM_WORDS = 8192
);

  import hii_pkg::*;

  localparam int unsigned AddrWidth = $clog2(ITCM_WORDS);
  localparam int unsigned CodeWidth = 39;
  localparam int unsigned Trials = 40;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  ifetch_req_t fetch_req;
  logic fetch_gnt;
  ifetch_rsp_t fetch_rsp;
  tcm_req_t ext_req;
  logic ext_ready;
  tcm_rsp_t ext_rsp;
  err_event_t err_event;

  always #5 clk = ~clk;

  hii_itcm #(
      .ITCM_WORDS(ITCM_WORDS)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ram_rst_ni (rst_n),
      .fetch_req_i(fetch_req),
      .fetch_gnt_o(fetch_gnt),
      .fetch_rsp_o(fetch_rsp),
      .fault_req_i('0),
      .fault_ack_o(),
      .ext_req_i  (ext_req),
      .ext_keep_i (1'b0),
      .ext_ready_o(ext_ready),
      .ext_rsp_o  (ext_rsp),
      .scrub_en_i (1'b0),
      .err_event_o(err_event)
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
  logic [CodeWidth-1:0] snapshot[ITCM_WORDS];

  function automatic logic [CodeWidth-1:0] peek(int word);
    return u_dut.u_sram.peek(AddrWidth'(word));
  endfunction

  task automatic take_snapshot();
    for (int word = 0; word < int'(ITCM_WORDS); word++) begin
      snapshot[word] = peek(word);
    end
  endtask

  // Counts the words that differ from the snapshot, other than the one the write named
  task automatic count_changed(int named_word, output int changed);
    changed = 0;
    for (int word = 0; word < int'(ITCM_WORDS); word++) begin
      if (peek(word) !== snapshot[word] && word != named_word) begin
        changed++;
        if (changed <= 3) begin
          $display("  word 0x%04h: 0x%010h became 0x%010h", word, snapshot[word], peek(word));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  task automatic write_word(int word, logic [31:0] value);
    @(negedge clk);
    ext_req = '{valid: 1'b1, write: 1'b1, addr: 24'(word), wdata: value, strb: 4'hF};
    @(posedge clk);
    while (!ext_ready) begin
      @(posedge clk);
    end
    @(negedge clk);
    ext_req = '0;
  endtask

  // rst_ni falls late in the cycle of a DMA write. The reset tree clears the request's
  // address and data first and its valid bit only after the next clk_i edge, which the
  // bench models by moving the inputs in that order. Only the named word may change.
  task automatic reset_during_write(int word, logic [31:0] value, logic [31:0] cleared_data,
                                    int cleared_word);
    int changed;
    take_snapshot();
    @(negedge clk);
    ext_req = '{valid: 1'b1, write: 1'b1, addr: 24'(word), wdata: value, strb: 4'hF};
    #3;
    rst_n = 1'b0;
    #1;
    ext_req.addr  = 24'(cleared_word);
    ext_req.wdata = cleared_data;
    @(posedge clk);
    #1;
    ext_req = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    count_changed(word, changed);
    check(changed == 0, $sformatf(
          "write to word 0x%04h cut by rst_ni changed %0d other words", word, changed));
  endtask

  initial begin
    fetch_req = '0;
    ext_req   = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    for (int trial = 0; trial < Trials; trial++) begin
      int word;
      int cleared_word;
      word = $urandom_range(1, ITCM_WORDS - 1);
      cleared_word = trial % 2 == 0 ? 0 : (word & ~($urandom_range(1, 255)));

      // Both words hold something other than the cleared data before the cut
      write_word(cleared_word, 32'h8000_0000 | 32'(trial + 1));
      write_word(word, 32'h5A5A_A5A5 ^ 32'(trial));
      repeat (2) @(negedge clk);
      reset_during_write(word, 32'hC3C3_3C3C ^ 32'(trial), 32'(trial % 3 == 0 ? 0 : trial),
                         cleared_word);
    end

    $display("tb_itcm_reset ITCM_WORDS=%0d", ITCM_WORDS);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_itcm_reset failed");
    end
    $finish;
  end

  initial begin
    #(64'd50_000_000);
    $fatal(1, "tb_itcm_reset timed out");
  end

endmodule
