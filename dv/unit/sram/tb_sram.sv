// RAM wrapper at the DTCM, ITCM, cache and small shapes.
module tb_sram;

  localparam int unsigned Shapes = 7;

  logic clk = 1'b0;
  logic [Shapes-1:0] done;
  int unsigned passed[Shapes];
  int unsigned failed[Shapes];

  always #5 clk = ~clk;

  // DTCM bank
  tb_sram_shape #(
      .DEPTH(2048),
      .WIDTH(22)
  ) u_dtcm (
      .clk_i   (clk),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  // ITCM
  tb_sram_shape #(
      .DEPTH(8192),
      .WIDTH(39)
  ) u_itcm (
      .clk_i   (clk),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  // Largest ITCM, two macro banks
  tb_sram_shape #(
      .DEPTH(16384),
      .WIDTH(39)
  ) u_itcm_large (
      .clk_i   (clk),
      .done_o  (done[2]),
      .passed_o(passed[2]),
      .failed_o(failed[2])
  );

  // Cache data way and tags
  tb_sram_shape #(
      .DEPTH(1024),
      .WIDTH(39)
  ) u_cache_data (
      .clk_i   (clk),
      .done_o  (done[3]),
      .passed_o(passed[3]),
      .failed_o(failed[3])
  );

  tb_sram_shape #(
      .DEPTH(256),
      .WIDTH(38)
  ) u_cache_tag (
      .clk_i   (clk),
      .done_o  (done[4]),
      .passed_o(passed[4]),
      .failed_o(failed[4])
  );

  // Shape without a macro of its own, tiled in rows and columns
  tb_sram_shape #(
      .DEPTH(3000),
      .WIDTH(70)
  ) u_tiled (
      .clk_i   (clk),
      .done_o  (done[5]),
      .passed_o(passed[5]),
      .failed_o(failed[5])
  );

  // Small array kept in flops
  tb_sram_shape #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_small (
      .clk_i   (clk),
      .done_o  (done[6]),
      .passed_o(passed[6]),
      .failed_o(failed[6])
  );

  initial begin
    int unsigned total_passed;
    int unsigned total_failed;

    #1;
    wait (&done);
    total_passed = 0;
    total_failed = 0;
    for (int index = 0; index < Shapes; index++) begin
      total_passed += passed[index];
      total_failed += failed[index];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) begin
      $fatal(1, "RAM checks failed");
    end
    $finish;
  end

endmodule
