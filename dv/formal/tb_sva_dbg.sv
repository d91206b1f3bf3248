// Random core, debug and DMA traffic on the debug harness, checked by the bound concurrent
// assertions.
module tb_sva_dbg #(
    parameter bit CORE_STORES = 1'b1
);

  import hii_pkg::*;

  localparam int unsigned DtcmWords = 8192;
  localparam int unsigned Cycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  dm_read_t rd_b, rd_c, rd_d;
  logic ac1_valid, ac1_advance, ac2_advance, r_advance, flush;
  dm_write_t wr_e, wr_f;
  tcm_req_t dbg_req;
  tcm_req_t dma_req;
  int unsigned since_dbg;
  mmr_req_t mmr_req;

  formal_dbg #(
      .DTCM_WORDS (DtcmWords),
      .BANKS      (8),
      .CORE_STORES(CORE_STORES)
  ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .rd_b_i       (rd_b),
      .rd_c_i       (rd_c),
      .rd_d_i       (rd_d),
      .ac1_valid_i  (ac1_valid),
      .ac1_advance_i(ac1_advance),
      .ac2_advance_i(ac2_advance),
      .r_advance_i  (r_advance),
      .flush_i      (flush),
      .wr_e_i       (wr_e),
      .wr_f_i       (wr_f),
      .dbg_req_i    (dbg_req),
      .dma_req_i    (dma_req),
      .mmr_req_i    (mmr_req)
  );

  always #5 clk = ~clk;

  // Words of a few rows, so that requests meet on banks and words
  function automatic daddr_t word();
    return daddr_t'({$urandom_range(0, 3), 10'(0), 1'($urandom)}) << 0 |
        daddr_t'($urandom_range(0, 1) << 1);
  endfunction

  function automatic dm_read_t read_port();
    dm_read_t port;
    port.valid = $urandom_range(0, 1);
    port.addr  = word();
    port.wide  = 1'($urandom);
    return port;
  endfunction

  function automatic dm_write_t store();
    dm_write_t port;
    port.valid = CORE_STORES && $urandom_range(0, 2) != 0;
    port.addr  = word();
    port.wide  = 1'($urandom);
    port.data  = $urandom;
    return port;
  endfunction

  // What left its stage at the last clock edge
  logic ac1_moved, w_moved, dbg_taken, dma_taken;

  function automatic tcm_req_t random_request();
    tcm_req_t request;
    request.valid = 1'b1;
    request.write = 1'($urandom);
    request.addr  = 24'(word());
    request.wdata = $urandom;
    request.strb  = 4'($urandom_range(0, 1) ? 4'hf : 4'h3);
    return request;
  endfunction

  initial begin
    {rd_b, rd_c, rd_d, wr_e, wr_f, dbg_req, dma_req, mmr_req} = '0;
    {ac1_valid, ac1_advance, ac2_advance, r_advance, flush} = '0;
    {ac1_moved, w_moved, dbg_taken, dma_taken} = '1;
    since_dbg = 0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      // AC1 keeps its reads until it advances, W its stores while held, and a
      // refused request keeps asking, unchanged
      if (ac1_moved || flush) begin
        rd_b = read_port();
        rd_c = read_port();
        rd_d = read_port();
      end
      if (w_moved) begin
        wr_e = store();
        wr_f = store();
      end
      // one debug access per command, at least 16 cycles apart
      if (dbg_taken) begin
        dbg_req   = '0;
        since_dbg = 0;
      end else if (!dbg_req.valid && since_dbg >= 16 && $urandom_range(0, 7) == 0) begin
        dbg_req = random_request();
      end
      if (dma_taken || !dma_req.valid) begin
        dma_req = $urandom_range(0, 1) ? random_request() : '0;
      end
      ac1_valid = 1'b1;
      ac2_advance = 1'b1;
      r_advance = 1'b1;
      flush = $urandom_range(0, 31) == 0;
      #1;
      ac1_advance = !u_harness.ac1_hold && !flush;
      #1;
      ac1_moved = ac1_advance;
      w_moved   = !u_harness.w_hold;
      dbg_taken = dbg_req.valid && u_harness.dbg_ready;
      dma_taken = dma_req.valid && u_harness.dma_ready;
      since_dbg++;
      @(negedge clk);
    end
    $display("%0d passed, %0d failed", u_harness.u_sva.failures == 0 ? Cycles : 0,
             u_harness.u_sva.failures);
    if (u_harness.u_sva.failures != 0) begin
      $fatal(1, "debug and DMA properties failed");
    end
    $finish;
  end

endmodule
