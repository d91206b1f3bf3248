// Latch-based clock gate.
`include "hii_assert.svh"

module hii_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef HII_SYNTH_CELLS

  sg13g2_lgcp_1 u_cell (
      .GCLK(clk_o),
      .CLK (clk_i),
      .GATE(en_i | test_en_i)
  );

`else

  logic en_latch;

  // Transparent while the clock is low, so the enable settles before the rising edge
  always_latch begin
    if (!clk_i) begin
      en_latch = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & en_latch;

`endif

  `HII_ASSERT_KNOWN(TestEnableKnown_A, test_en_i, clk_i, 1'b1)

endmodule
