// Arithmetic helpers shared by the address and data computation units.
package hii_arith_pkg;

  import hii_pkg::*;

  // ---------------------------------------------------------------------------
  // EXACT VALUES
  // ---------------------------------------------------------------------------
  // A MAC or ALU result before the overflow check: 40-bit operands, one carry
  // and one rounding increment fit in 48 bits.
  localparam int unsigned ExactWidth = 48;
  typedef logic signed [ExactWidth-1:0] exact_t;

  localparam exact_t Max32 = exact_t'(64'sh0000_0000_7FFF_FFFF);
  localparam exact_t Min32 = exact_t'(-64'sh0000_0000_8000_0000);
  localparam exact_t Max40 = exact_t'(64'sh0000_007F_FFFF_FFFF);
  localparam exact_t Min40 = exact_t'(-64'sh0000_0080_0000_0000);

  typedef struct packed {
    acc_t value;
    logic ov;
  } checked_t;

  function automatic exact_t acc_exact(input acc_t value);
    return exact_t'(signed'(value));
  endfunction

  // 16-bit operand of a 40-bit operation, in bits 15:0 or 31:16
  function automatic acc_t extend16(input word_t value, input logic sign, input logic hi);
    acc_t result;
    logic fill;
    fill = sign & value[WordWidth-1];
    if (hi) begin
      result = {{8{fill}}, value, 16'h0000};
    end else begin
      result = {{24{fill}}, value};
    end
    return result;
  endfunction

  // Biased (x + 0x8000, low half cleared) or convergent rounding
  function automatic exact_t round_exact(input exact_t value, input logic convergent);
    exact_t result;
    result = value + exact_t'(32'h0000_8000);
    result[15:0] = '0;
    if (convergent && value[15:0] == 16'h8000) begin
      result[16] = 1'b0;
    end
    return result;
  endfunction

  // Overflow check against the mode's range, saturation when SATD is set. A
  // value fits when the bits above the range are copies of its sign.
  function automatic checked_t check_exact(input exact_t value, input logic m40, input logic satd);
    checked_t result;
    logic fits32;
    logic fits40;
    logic negative;
    fits32 = value[ExactWidth-1:31] == '0 || value[ExactWidth-1:31] == '1;
    fits40 = value[ExactWidth-1:AccWidth-1] == '0 || value[ExactWidth-1:AccWidth-1] == '1;
    negative = value[ExactWidth-1];
    result.ov = m40 ? !fits40 : !fits32;
    result.value = value[AccWidth-1:0];
    if (result.ov && satd) begin
      if (m40) begin
        result.value = negative ? Min40[AccWidth-1:0] : Max40[AccWidth-1:0];
      end else begin
        result.value = negative ? Min32[AccWidth-1:0] : Max32[AccWidth-1:0];
      end
    end
    return result;
  endfunction

  // One lane of the dual 16-bit operations: wrap or saturate
  typedef struct packed {
    word_t value;
    logic  ov;
  } lane_t;

  function automatic lane_t lane_add(input word_t a, input word_t b, input logic subtract,
                                     input logic satd);
    lane_t result;
    logic signed [WordWidth+1:0] sum;
    if (subtract) begin
      sum = 18'(signed'(a)) - 18'(signed'(b));
    end else begin
      sum = 18'(signed'(a)) + 18'(signed'(b));
    end
    result.value = sum[WordWidth-1:0];
    result.ov = 1'b0;
    if (sum > 18'sd32767) begin
      result.ov = 1'b1;
      if (satd) begin
        result.value = 16'h7FFF;
      end
    end else if (sum < -18'sd32768) begin
      result.ov = 1'b1;
      if (satd) begin
        result.value = 16'h8000;
      end
    end
    return result;
  endfunction

  // Two lanes into an accumulator, guard bits copied from bit 31
  function automatic acc_t lanes_to_acc(input word_t high, input word_t low);
    return {{8{high[WordWidth-1]}}, high, low};
  endfunction

  // ---------------------------------------------------------------------------
  // 16-BIT AU
  // ---------------------------------------------------------------------------
  // d fn s, with saturation of add, sub, neg and sfta when SATA is set
  function automatic word_t au_compute(input au_fn_e fn, input word_t dst, input word_t src,
                                       input logic sata);
    logic signed [WordWidth+1:0] wide;
    logic signed [2*WordWidth:0] shifted;
    logic signed [4:0] count;
    word_t result;
    logic saturate;
    wide = '0;
    shifted = '0;
    count = signed'(src[4:0]);
    saturate = 1'b0;
    unique case (fn)
      AuAdd: begin
        wide = 18'(signed'(dst)) + 18'(signed'(src));
        saturate = 1'b1;
      end
      AuSub: begin
        wide = 18'(signed'(dst)) - 18'(signed'(src));
        saturate = 1'b1;
      end
      AuNeg: begin
        wide = -18'(signed'(src));
        saturate = 1'b1;
      end
      AuSfta: begin
        if (count < 0) begin
          shifted = 33'(signed'(dst)) >>> (-count);
        end else begin
          shifted = 33'(signed'(dst)) <<< count;
        end
        if (shifted > 33'sd32767) begin
          wide = 18'sd32768;
        end else if (shifted < -33'sd32768) begin
          wide = -18'sd32769;
        end else begin
          wide = 18'(shifted);
        end
        saturate = 1'b1;
      end
      AuSftl: begin
        if (count < 0) begin
          wide = 18'({2'b00, dst >> (-count)});
        end else begin
          wide = 18'({2'b00, dst << count});
        end
      end
      AuAnd: wide = 18'({2'b00, dst & src});
      AuOr: wide = 18'({2'b00, dst | src});
      AuXor: wide = 18'({2'b00, dst ^ src});
      AuMov: wide = 18'({2'b00, src});
      default: wide = 18'({2'b00, dst});
    endcase
    result = wide[WordWidth-1:0];
    // wide holds a clamped marker for an out-of-range shift, so take the wrapped bits
    if (fn == AuSfta && !sata) begin
      result = shifted[WordWidth-1:0];
    end
    if (saturate && sata) begin
      if (wide > 18'sd32767) begin
        result = 16'h7FFF;
      end else if (wide < -18'sd32768) begin
        result = 16'h8000;
      end
    end
    return result;
  endfunction

endpackage
