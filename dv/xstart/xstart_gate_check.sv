// Enable of a clock gate, which must be known before each rising edge that it passes or stops.
module xstart_gate_check (
    input logic CLK,
    input logic GATE
);

  import xstart_pkg::*;

  always @(negedge CLK) begin
    if (checking && $isunknown(GATE)) report($sformatf("%m"), "clock gate enable unknown");
  end

endmodule
