// Shifter: sfta, sftl, rol, exp, norm and the high-half store value.
module hii_du_shift
  import hii_pkg::*;
(
    // The destination field is used by the caller
    /* verilator lint_off UNUSEDSIGNAL */
    input  shift_op_t       op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  acc_t            src_i,        // aS before the packet
    input  logic      [5:0] count_i,      // bits 5:0 of tN when the count is a register
    input  word_t           st1_i,
    output logic            acc_write_o,
    output acc_t            result_o,
    output logic            ov_o,
    output logic            t_write_o,
    output word_t           t_o,
    output word_t           store_o
);

  localparam int unsigned WideWidth = 72;  // a 40-bit value shifted left by up to 31
  localparam int unsigned RedundantWidth = AccWidth - 1;

  typedef logic signed [WideWidth-1:0] wide_t;

  logic satd;
  logic m40;
  logic rdm;
  logic signed [5:0] count;
  logic [5:0] magnitude;
  wide_t src_wide;

  assign satd = st1_i[St1Satd];
  assign m40 = st1_i[St1M40];
  assign rdm = st1_i[St1Rdm];
  assign count = op_i.cnt_imm ? signed'(op_i.cnt) : signed'(count_i);
  assign magnitude = count < 0 ? 6'(-count) : 6'(count);
  assign src_wide = WideWidth'(signed'(src_i));

  // A wide value fits the 32 or 40-bit range when its upper bits are sign copies
  function automatic logic fits(input logic [WideWidth-1:31] upper, input logic wide_range);
    if (wide_range) begin
      return upper[WideWidth-1:AccWidth-1] == '0 || upper[WideWidth-1:AccWidth-1] == '1;
    end
    return upper == '0 || upper == '1;
  endfunction

  function automatic acc_t limit(input logic negative, input logic wide_range);
    if (wide_range) begin
      return negative ? 40'h80_0000_0000 : 40'h7F_FFFF_FFFF;
    end
    return negative ? 40'hFF_8000_0000 : 40'h00_7FFF_FFFF;
  endfunction

  // ---------------------------------------------------------------------------
  // SHIFTS
  // ---------------------------------------------------------------------------
  wide_t arith_left;
  acc_t arith_value;
  logic arith_ov;
  acc_t logical_value;
  logic [31:0] rotated;
  logic [4:0] rotation;

  assign arith_left = src_wide <<< magnitude;

  always_comb begin
    arith_ov = 1'b0;
    if (count > 0) begin
      arith_value = arith_left[AccWidth-1:0];
      if (!fits(arith_left[WideWidth-1:31], m40)) begin
        arith_ov = 1'b1;
        if (satd) begin
          arith_value = limit(src_i[AccWidth-1], m40);
        end
      end
    end else begin
      arith_value = acc_t'(src_wide >>> magnitude);
    end
  end

  assign logical_value = count < 0 ? src_i >> magnitude : src_i << magnitude;
  assign rotation = count[4:0];
  assign rotated = (src_i[31:0] << rotation) | (src_i[31:0] >> (6'd32 - 6'(rotation)));

  // ---------------------------------------------------------------------------
  // EXP AND NORM
  // ---------------------------------------------------------------------------
  logic [RedundantWidth-1:0] sign_diff;
  logic [5:0] redundant;
  logic signed [6:0] exponent;
  acc_t normalized;

  assign sign_diff = src_i[RedundantWidth-1:0] ^ {RedundantWidth{src_i[AccWidth-1]}};

  always_comb begin
    redundant = 6'(RedundantWidth);
    for (int index = 0; index < RedundantWidth; index++) begin
      if (sign_diff[index]) begin
        redundant = 6'(RedundantWidth - 1 - index);
      end
    end
  end

  assign exponent   = src_i == '0 ? 7'sd0 : signed'(7'(redundant)) - 7'sd8;
  assign normalized = exponent < 0 ? acc_t'(src_wide >>> 7'(-exponent)) : src_i << exponent;

  // ---------------------------------------------------------------------------
  // HIGH-HALF STORE
  // ---------------------------------------------------------------------------
  // Shift, round, saturate to 32 bits, then take bits 31:16
  wide_t store_shifted;
  wide_t store_rounded;
  // Only bits 31:16 are stored
  /* verilator lint_off UNUSEDSIGNAL */
  wide_t store_saturated;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    store_shifted = count < 0 ? src_wide >>> magnitude : src_wide <<< magnitude;
    store_rounded = store_shifted;
    if (op_i.rnd) begin
      store_rounded = store_shifted + wide_t'(32'h0000_8000);
      store_rounded[15:0] = '0;
      if (rdm && store_shifted[15:0] == 16'h8000) begin
        store_rounded[16] = 1'b0;
      end
    end
    store_saturated = store_rounded;
    if (satd && !fits(store_rounded[WideWidth-1:31], 1'b0)) begin
      store_saturated = store_rounded < 0 ? -wide_t'(72'sh8000_0000) : wide_t'(64'sh7FFF_FFFF);
    end
  end

  assign store_o = store_saturated[31:16];

  // ---------------------------------------------------------------------------
  // RESULT
  // ---------------------------------------------------------------------------
  always_comb begin
    acc_write_o = 1'b0;
    result_o = arith_value;
    ov_o = 1'b0;
    t_write_o = 1'b0;
    t_o = WordWidth'(exponent);
    if (op_i.valid) begin
      unique case (op_i.op)
        ShOpShift: begin
          acc_write_o = 1'b1;
          unique case (op_i.kind)
            ShiftLogical: result_o = logical_value;
            ShiftRotate:  result_o = {8'h00, rotated};
            default: begin
              result_o = arith_value;
              ov_o = arith_ov;
            end
          endcase
        end
        ShOpExp: t_write_o = 1'b1;
        ShOpNorm: begin
          acc_write_o = 1'b1;
          result_o = normalized;
          t_write_o = 1'b1;
        end
        default: ;
      endcase
    end
  end

endmodule
