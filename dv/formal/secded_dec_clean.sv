// Error-free stand-in for the SECDED decoder, for proofs that leave ECC errors out.
// It replaces hii_secded_dec by name, so its file name cannot match.
// verilog_lint: waive module-filename
module hii_secded_dec #(
    parameter int unsigned DATA_WIDTH  = 32,
    parameter int unsigned CHECK_WIDTH = hii_secded_pkg::min_check_width(DATA_WIDTH)
) (
    input  logic [DATA_WIDTH+CHECK_WIDTH-1:0] code_i,
    output logic [            DATA_WIDTH-1:0] data_o,
    output logic [           CHECK_WIDTH-1:0] syndrome_o,
    output logic                              single_o,
    output logic                              double_o
);

  assign data_o     = code_i[DATA_WIDTH-1:0];
  assign syndrome_o = '0;
  assign single_o   = 1'b0;
  assign double_o   = 1'b0;

  logic unused_check;

  assign unused_check = ^code_i[DATA_WIDTH+CHECK_WIDTH-1:DATA_WIDTH];

endmodule
