// SECDED encoder and decoder at every width in use.
module tb_secded;

  localparam int unsigned Widths = 5;

  logic [Widths-1:0] done;
  int unsigned passed[Widths];
  int unsigned failed[Widths];

  tb_secded_width #(
      .DATA_WIDTH    (16),
      .EXPECTED_CHECK(6)
  ) u_width16 (
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  tb_secded_width #(
      .DATA_WIDTH    (32),
      .EXPECTED_CHECK(7)
  ) u_width32 (
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  tb_secded_width #(
      .DATA_WIDTH    (12),
      .EXPECTED_CHECK(6)
  ) u_width12 (
      .done_o  (done[2]),
      .passed_o(passed[2]),
      .failed_o(failed[2])
  );

  tb_secded_width #(
      .DATA_WIDTH    (13),
      .EXPECTED_CHECK(6)
  ) u_width13 (
      .done_o  (done[3]),
      .passed_o(passed[3]),
      .failed_o(failed[3])
  );

  tb_secded_width #(
      .DATA_WIDTH    (14),
      .EXPECTED_CHECK(6)
  ) u_width14 (
      .done_o  (done[4]),
      .passed_o(passed[4]),
      .failed_o(failed[4])
  );

  initial begin
    int unsigned total_passed;
    int unsigned total_failed;

    #1;
    wait (&done);
    total_passed = 0;
    total_failed = 0;
    for (int index = 0; index < Widths; index++) begin
      total_passed += passed[index];
      total_failed += failed[index];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) begin
      $fatal(1, "SECDED checks failed");
    end
    $finish;
  end

endmodule
