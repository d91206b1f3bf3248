// Hsiao SECDED decoder with single-error correction.
`include "hii_assert.svh"

module hii_secded_dec #(
    parameter int unsigned DATA_WIDTH  = 32,
    parameter int unsigned CHECK_WIDTH = hii_secded_pkg::min_check_width(DATA_WIDTH)
) (
    input  logic [DATA_WIDTH+CHECK_WIDTH-1:0] code_i,      // {check, data}
    output logic [            DATA_WIDTH-1:0] data_o,
    output logic [           CHECK_WIDTH-1:0] syndrome_o,
    output logic                              single_o,
    output logic                              double_o
);

  localparam hii_secded_pkg::matrix_t Columns = hii_secded_pkg::matrix(DATA_WIDTH, CHECK_WIDTH);
  localparam hii_secded_pkg::rows_t Rows = hii_secded_pkg::rows(DATA_WIDTH, CHECK_WIDTH);

  logic [ DATA_WIDTH-1:0] data;
  logic [CHECK_WIDTH-1:0] check;
  logic [CHECK_WIDTH-1:0] syndrome;
  logic [ DATA_WIDTH-1:0] flip;
  logic                   check_error;

  assign data  = code_i[DATA_WIDTH-1:0];
  assign check = code_i[DATA_WIDTH+CHECK_WIDTH-1:DATA_WIDTH];

  // SYNDROME
  for (genvar row = 0; row < CHECK_WIDTH; row++) begin : gen_syndrome
    assign syndrome[row] = check[row] ^ (^(data & Rows[row][DATA_WIDTH-1:0]));
  end

  // CORRECTION
  for (genvar column = 0; column < DATA_WIDTH; column++) begin : gen_flip
    assign flip[column] = (syndrome == Columns[column][CHECK_WIDTH-1:0]);
  end

  // A flipped check bit leaves one syndrome bit set. The proof front end cannot read $onehot.
  assign check_error = syndrome != '0 && (syndrome & (syndrome - 1'b1)) == '0;

  assign data_o      = data ^ flip;
  assign syndrome_o  = syndrome;
  assign single_o    = check_error || (|flip);
  assign double_o    = (|syndrome) && !single_o;

  // PARAMETERS
  `HII_ASSERT_INIT(DataWidthFits_A, DATA_WIDTH >= 1 && DATA_WIDTH <= hii_secded_pkg::MaxDataWidth)
  `HII_ASSERT_INIT(CheckWidthFits_A, CHECK_WIDTH <= hii_secded_pkg::MaxCheckWidth)
  `HII_ASSERT_INIT(CheckWidthEnough_A, CHECK_WIDTH >= hii_secded_pkg::min_check_width(DATA_WIDTH))

  // OUTPUTS
  // A code with unknown bits is an SRAM word never written, whose read nobody uses
  `HII_ASSERT_COMB(SingleOrDouble_A, $isunknown(code_i) || !(single_o && double_o))
  `HII_ASSERT_COMB(FlipOneHot_A, $isunknown(code_i) || $onehot0(flip))

endmodule
