// Functional coverage of the top-level runs.
module tb_cover;
endmodule
