// Control pins of one SRAM macro, which must be known whenever the macro may act.
module xstart_macro_check #(
    parameter int unsigned ADDR_BITS = 10,
    parameter int unsigned DATA_BITS = 64
) (
    input logic                 A_CLK,
    input logic                 A_MEN,
    input logic                 A_WEN,
    input logic                 A_REN,
    input logic [ADDR_BITS-1:0] A_ADDR,
    input logic [DATA_BITS-1:0] A_BM
);

  import xstart_pkg::*;

  // The PDK's model takes an unknown enable as off and an unknown mask bit as clear, so it
  // would hide what the silicon does. The pins are checked before the edge that takes them.
  always @(negedge A_CLK) begin
    if (checking) begin
      if ($isunknown(A_MEN)) report($sformatf("%m"), "A_MEN unknown");
      else if (A_MEN) begin
        if ($isunknown({A_WEN, A_REN})) report($sformatf("%m"), "A_WEN or A_REN unknown");
        if ($isunknown(A_ADDR)) report($sformatf("%m"), "A_ADDR unknown");
        if (A_WEN === 1'b1 && $isunknown(A_BM)) report($sformatf("%m"), "A_BM unknown");
      end
    end
  end

endmodule
