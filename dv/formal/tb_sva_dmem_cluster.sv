// Random traffic of two cores, DMA and debug on the cluster DTCM harness, checked by the bound
// concurrent assertions.
module tb_sva_dmem_cluster #(
    parameter int unsigned CHECK = 0  // 1 adds the 2-cycle wait bound on the other core
);

  import hii_pkg::*;

  localparam int unsigned DtcmWords = 8192;
  localparam int unsigned Cycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  dm_read_t [1:0] rd_b, rd_c, rd_d;
  logic [1:0] ac1_valid, ac1_advance, flush;
  dm_write_t [1:0] wr_e, wr_f;
  tcm_req_t ext_req;
  logic ext_keep;
  mmr_req_t [1:0] mmr_req;

  formal_dmem_cluster #(
      .DTCM_WORDS(DtcmWords),
      .BANKS     (8),
      .CHECK     (CHECK)
  ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .rd_b_i       (rd_b),
      .rd_c_i       (rd_c),
      .rd_d_i       (rd_d),
      .ac1_valid_i  (ac1_valid),
      .ac1_advance_i(ac1_advance),
      .flush_i      (flush),
      .wr_e_i       (wr_e),
      .wr_f_i       (wr_f),
      .ext_req_i    (ext_req),
      .ext_keep_i   (ext_keep),
      .mmr_req_i    (mmr_req)
  );

  always #5 clk = ~clk;

  // Words of a few rows in two bank pairs, so that requests meet on banks and words
  function automatic daddr_t word();
    return daddr_t'({$urandom_range(0, 1), 10'($urandom_range(0, 1)), 1'($urandom)});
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
    port.valid = $urandom_range(0, 2) != 0;
    port.addr  = word();
    port.wide  = 1'($urandom);
    port.data  = $urandom;
    return port;
  endfunction

  // What left its stage at the last clock edge
  logic [1:0] ac1_moved, w_moved;
  logic ext_taken;

  initial begin
    {rd_b, rd_c, rd_d, wr_e, wr_f, ext_req, mmr_req} = '0;
    {ac1_valid, ac1_advance, flush, ext_keep} = '0;
    ac1_moved = '1;
    w_moved   = '1;
    ext_taken = 1'b1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      // AC1 keeps its reads until it advances, W its stores while held, and a refused
      // request keeps asking, unchanged
      for (int core = 0; core < 2; core++) begin
        if (ac1_moved[core] || flush[core]) begin
          rd_b[core] = read_port();
          rd_c[core] = read_port();
          rd_d[core] = read_port();
        end
        if (w_moved[core]) begin
          wr_e[core] = store();
          wr_f[core] = store();
        end
        ac1_valid[core] = $urandom_range(0, 7) != 0;
        flush[core] = $urandom_range(0, 63) == 0;
      end
      if (ext_taken || !ext_req.valid) begin
        ext_req.valid = CHECK != 1 && $urandom_range(0, 2) == 0;
        ext_req.write = 1'($urandom);
        ext_req.addr  = 24'(word());
        ext_req.wdata = $urandom;
        ext_req.strb  = 4'($urandom_range(0, 1) ? 4'hf : 4'h3);
      end
      ext_keep = 1'b0;
      #1;
      ac1_advance = ~u_harness.ac1_hold & ~flush & ac1_valid;
      #1;
      ac1_moved = ac1_advance;
      w_moved   = ~u_harness.w_hold;
      ext_taken = ext_req.valid && u_harness.ext_ready;
      @(negedge clk);
    end
    $display("%0d passed, %0d failed", u_harness.u_sva.failures == 0 ? Cycles : 0,
             u_harness.u_sva.failures);
    if (u_harness.u_sva.failures != 0) begin
      $fatal(1, "cluster DTCM properties failed");
    end
    $finish;
  end

endmodule
