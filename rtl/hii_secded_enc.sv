// Hsiao SECDED encoder.
`include "hii_assert.svh"

module hii_secded_enc #(
    parameter int unsigned DATA_WIDTH  = 32,
    parameter int unsigned CHECK_WIDTH = hii_secded_pkg::min_check_width(DATA_WIDTH)
) (
    input  logic [            DATA_WIDTH-1:0] data_i,
    output logic [DATA_WIDTH+CHECK_WIDTH-1:0] code_o   // {check, data}, data in the low bits
);

  localparam hii_secded_pkg::rows_t Rows = hii_secded_pkg::rows(DATA_WIDTH, CHECK_WIDTH);

  logic [CHECK_WIDTH-1:0] check;

  for (genvar row = 0; row < CHECK_WIDTH; row++) begin : gen_check
    assign check[row] = ^(data_i & Rows[row][DATA_WIDTH-1:0]);
  end

  assign code_o = {check, data_i};

  // PARAMETERS
  `HII_ASSERT_INIT(DataWidthFits_A, DATA_WIDTH >= 1 && DATA_WIDTH <= hii_secded_pkg::MaxDataWidth)
  `HII_ASSERT_INIT(CheckWidthFits_A, CHECK_WIDTH <= hii_secded_pkg::MaxCheckWidth)
  `HII_ASSERT_INIT(CheckWidthEnough_A, CHECK_WIDTH >= hii_secded_pkg::min_check_width(DATA_WIDTH))

endmodule
