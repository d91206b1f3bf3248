// One flip-flop of the netlist: once its reset has been seen, its output must stay known.
module xstart_flop_check (
    input logic CLK,
    input logic RESET_B,
    input logic Q
);

  import xstart_pkg::*;

  bit reset_seen = 1'b0;  // flops whose reset pin is tied high hold data only
  bit reported = 1'b0;

  always @(RESET_B) begin
    if (RESET_B === 1'b0) reset_seen = 1'b1;
  end

  always @(negedge CLK) begin
    if (checking && reset_seen && !reported && $isunknown(Q)) begin
      reported = 1'b1;
      if (is_data($sformatf("%m"))) data_unknown++;
      else report($sformatf("%m"), "reset flop unknown");
    end
  end

  always @(tally) begin
    if (!reset_seen && $isunknown(Q)) unreset_unknown++;
  end

endmodule
