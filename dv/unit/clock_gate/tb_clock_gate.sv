// Gated clock pulses follow the enable and never glitch.
module tb_clock_gate;

  localparam int unsigned Cycles = 5000;

  logic clk = 1'b0;
  logic en;
  logic test_en;
  logic gated_clk;
  logic expected_pulse;
  realtime clk_rise;
  realtime clk_fall;
  int unsigned pulses = 0;
  int unsigned expected_pulses = 0;

  int unsigned passed = 0;
  int unsigned failed = 0;

  always #5 clk = ~clk;

  hii_clock_gate u_gate (
      .clk_i    (clk),
      .en_i     (en),
      .test_en_i(test_en),
      .clk_o    (gated_clk)
  );

  task automatic expect_true(logic condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) begin
        $display("ERROR: %0t: %s", $time, what);
      end
    end
  endtask

  always @(posedge clk) begin
    clk_rise = $realtime;
    expected_pulse = en | test_en;
    if (expected_pulse) expected_pulses++;
  end

  always @(negedge clk) begin
    clk_fall = $realtime;
  end

  // Each edge of the gated clock comes with the same edge of the clock
  always @(posedge gated_clk) begin
    pulses++;
    #0;
    expect_true(clk && clk_rise == $realtime, "gated rising edge without a clock rising edge");
  end

  always @(negedge gated_clk) begin
    #0;
    expect_true(!clk && clk_fall == $realtime, "gated falling edge without a clock falling edge");
  end

  always @(posedge clk) begin
    #1;
    expect_true(gated_clk == expected_pulse, "pulse follows the enable of the low phase");
  end

  // Enables change off the clock edges, in both phases
  initial begin
    en = 1'b0;
    test_en = 1'b0;
    for (int unsigned change = 0; change < Cycles; change++) begin
      repeat ($urandom_range(0, 3)) @(clk);
      @(clk);
      #($urandom_range(1, 4));
      en = $urandom_range(0, 1) == 1;
      if ($urandom_range(0, 15) == 0) test_en = ~test_en;
    end
    @(negedge clk);
    en = 1'b0;
    test_en = 1'b0;
    repeat (2) @(negedge clk);

    expect_true(pulses == expected_pulses, $sformatf(
                "%0d pulses, %0d expected", pulses, expected_pulses));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "clock gate checks failed");
    end
    $finish;
  end

endmodule
