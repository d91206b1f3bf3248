// One MAC lane: 17 x 17 product, accumulate, rounding and overflow check.
module hii_du_mac
  import hii_pkg::*;
  import hii_arith_pkg::*;
(
    input  mac_kind_e kind_i,
    input  logic      rnd_i,
    input  word_t     x_i,
    input  word_t     y_i,
    input  acc_t      acc_i,     // destination before the packet
    input  logic      frct_i,
    input  logic      rdm_i,
    input  logic      satd_i,
    input  logic      m40_i,
    output acc_t      result_o,
    output logic      ov_o
);

  localparam int unsigned OperandWidth = WordWidth + 2;  // sign extension and the FRCT shift
  localparam int unsigned ProductWidth = 2 * OperandWidth;

  // Product, accumulator, mas correction and rounding constant are summed as
  // one adder tree with a single carry network. For mas the product is
  // negated as (~x) * y + y, so no carry chain sits in front of the multiplier.
  logic negate;
  logic signed [OperandWidth-1:0] x_ext;
  logic signed [OperandWidth-1:0] y_ext;
  logic signed [ProductWidth-1:0] product;
  exact_t acc_term;
  exact_t correction;
  exact_t round_term;
  exact_t sum;
  exact_t rounded;
  checked_t checked;

  // OPERANDS
  assign negate = kind_i == MacMas;
  assign x_ext = OperandWidth'(signed'(x_i)) ^ {OperandWidth{negate}};
  assign y_ext = frct_i ? OperandWidth'(signed'({y_i, 1'b0})) : OperandWidth'(signed'(y_i));

  // SUM
  assign product = x_ext * y_ext;
  assign acc_term = kind_i == MacMpy ? '0 : acc_exact(acc_i);
  assign correction = negate ? exact_t'(y_ext) : '0;
  assign round_term = rnd_i ? exact_t'(32'h0000_8000) : '0;
  assign sum = acc_term + exact_t'(product) + correction + round_term;

  // ROUND AND CHECK
  // Bits 15:0 of the unrounded sum are 0x8000 exactly when those of the
  // rounded sum are zero.
  always_comb begin
    rounded = sum;
    if (rnd_i) begin
      rounded[15:0] = '0;
      if (rdm_i && sum[15:0] == '0) begin
        rounded[16] = 1'b0;
      end
    end
  end

  assign checked  = check_exact(rounded, m40_i, satd_i);
  assign result_o = checked.value;
  assign ov_o     = checked.ov;

endmodule
