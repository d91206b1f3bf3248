// 40-bit ALU with the dual 16-bit lanes, cmpsel and the accumulator bit test.
module hii_du_alu
  import hii_pkg::*;
  import hii_arith_pkg::*;
(
    // Destination and register fields are used by the caller
    /* verilator lint_off UNUSEDSIGNAL */
    input  alu_op_t        op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  acc_t           dst_i,          // aD before the packet
    input  acc_t           src_acc_i,      // aS before the packet
    input  logic    [31:0] opnd_i,         // memory operand or constant
    input  word_t          metric_i,       // cmpsel branch metric tN
    // The two oldest decision bits shift out
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_t          trn_i,          // selected transition register
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_t          st1_i,
    output logic           acc_write_o,
    output acc_t           result_o,
    output logic           ov_o,
    output logic           flag_write_o,   // st0 changes
    output logic           carry_write_o,
    output logic           carry_o,
    output logic           tc_write_o,
    output logic           tc_o,
    output logic           trn_write_o,
    output word_t          trn_o
);

  logic satd;
  logic m40;
  logic sxmd;
  logic rdm;
  logic logical;
  acc_t src;
  logic [31:0] src_pair;

  assign satd = st1_i[St1Satd];
  assign m40 = st1_i[St1M40];
  assign sxmd = st1_i[St1Sxmd];
  assign rdm = st1_i[St1Rdm];

  // ---------------------------------------------------------------------------
  // SOURCE
  // ---------------------------------------------------------------------------
  assign logical = op_i.fn == AluAnd || op_i.fn == AluOr || op_i.fn == AluXor;

  always_comb begin
    if (op_i.src_sel == SrcReg) begin
      src = src_acc_i;
    end else begin
      src = extend16(opnd_i[WordWidth-1:0], sxmd && !logical, op_i.hi);
    end
  end

  assign src_pair = op_i.src_sel == SrcReg ? src_acc_i[31:0] : opnd_i;

  // ---------------------------------------------------------------------------
  // FULL 40-BIT FUNCTIONS
  // ---------------------------------------------------------------------------
  acc_t full_value;
  logic full_ov;
  logic full_write;
  logic full_carry;
  logic full_tc;
  logic [AccWidth:0] carry_sum;

  always_comb begin
    exact_t   dst_x;
    exact_t   src_x;
    checked_t checked;
    dst_x = acc_exact(dst_i);
    src_x = acc_exact(src);
    full_value = dst_i;
    full_ov = 1'b0;
    full_write = 1'b1;
    full_tc = 1'b0;
    checked = '0;
    unique case (op_i.fn)
      AluAdd:  checked = check_exact(dst_x + src_x, m40, satd);
      AluSub:  checked = check_exact(dst_x - src_x, m40, satd);
      AluNeg:  checked = check_exact(-src_x, m40, satd);
      AluAbs:  checked = check_exact(src_x < 0 ? -src_x : src_x, m40, satd);
      AluRnd:  checked = check_exact(round_exact(src_x, rdm), m40, satd);
      default: ;
    endcase
    unique case (op_i.fn)
      AluAdd, AluSub, AluNeg, AluAbs, AluRnd: begin
        full_value = checked.value;
        full_ov = checked.ov;
      end
      AluAnd:  full_value = dst_i & src;
      AluOr:   full_value = dst_i | src;
      AluXor:  full_value = dst_i ^ src;
      AluMin:  full_value = dst_x < src_x ? dst_i : src;
      AluMax:  full_value = dst_x > src_x ? dst_i : src;
      AluNot:  full_value = ~src;
      AluSat: begin
        if (src_x > Max32) begin
          full_value = Max32[AccWidth-1:0];
          full_ov = 1'b1;
        end else if (src_x < Min32) begin
          full_value = Min32[AccWidth-1:0];
          full_ov = 1'b1;
        end else begin
          full_value = src;
        end
      end
      AluMov:  full_value = src;
      AluCmpEq: begin
        full_write = 1'b0;
        full_tc = dst_x == src_x;
      end
      AluCmpLt: begin
        full_write = 1'b0;
        full_tc = dst_x < src_x;
      end
      AluCmpLe: begin
        full_write = 1'b0;
        full_tc = dst_x <= src_x;
      end
      default: ;
    endcase
  end

  // Carry out of bit 31 or 39 of the unsigned addition (source inverted for sub)
  always_comb begin
    acc_t addend;
    addend = op_i.fn == AluSub ? ~src : src;
    if (m40) begin
      carry_sum  = {1'b0, dst_i} + {1'b0, addend} + (AccWidth + 1)'(op_i.fn == AluSub);
      full_carry = carry_sum[AccWidth];
    end else begin
      carry_sum = (AccWidth + 1)'({1'b0, dst_i[31:0]}) + (AccWidth + 1)'({1'b0, addend[31:0]}) +
          (AccWidth + 1)'(op_i.fn == AluSub);
      full_carry = carry_sum[32];
    end
  end

  // ---------------------------------------------------------------------------
  // DUAL 16-BIT AND CMPSEL
  // ---------------------------------------------------------------------------
  alu2_fn_e dual_fn;
  lane_t dual_high;
  lane_t dual_low;
  lane_t sel_u;
  lane_t sel_v;
  lane_t sel_w;
  lane_t sel_z;
  logic decision_high;
  logic decision_low;
  acc_t cmpsel_value;

  assign dual_fn = alu2_fn_e'(op_i.fn[1:0]);
  assign dual_high = lane_add(
      dst_i[31:16], src_pair[31:16], dual_fn == Alu2Sub || dual_fn == Alu2SubAdd, satd
  );
  assign dual_low = lane_add(
      dst_i[15:0], src_pair[15:0], dual_fn == Alu2Sub || dual_fn == Alu2AddSub, satd
  );

  assign sel_u = lane_add(src_acc_i[31:16], metric_i, 1'b0, satd);
  assign sel_v = lane_add(src_acc_i[15:0], metric_i, 1'b1, satd);
  assign sel_w = lane_add(src_acc_i[31:16], metric_i, 1'b1, satd);
  assign sel_z = lane_add(src_acc_i[15:0], metric_i, 1'b0, satd);
  assign decision_high = signed'(sel_v.value) > signed'(sel_u.value);
  assign decision_low = signed'(sel_z.value) > signed'(sel_w.value);
  assign cmpsel_value = lanes_to_acc(
      decision_high ? sel_v.value : sel_u.value, decision_low ? sel_z.value : sel_w.value
  );

  // ---------------------------------------------------------------------------
  // RESULT
  // ---------------------------------------------------------------------------
  always_comb begin
    acc_write_o = 1'b0;
    result_o = full_value;
    ov_o = 1'b0;
    flag_write_o = 1'b0;
    carry_write_o = 1'b0;
    carry_o = full_carry;
    tc_write_o = 1'b0;
    tc_o = 1'b0;
    trn_write_o = 1'b0;
    trn_o = {trn_i[WordWidth-3:0], decision_high, decision_low};
    if (op_i.valid) begin
      unique case (op_i.mode)
        AluModeFull: begin
          acc_write_o = full_write;
          ov_o = full_ov;
          unique case (op_i.fn)
            AluAnd, AluOr, AluXor, AluMin, AluMax, AluNot, AluMov: flag_write_o = 1'b0;
            default: flag_write_o = 1'b1;
          endcase
          carry_write_o = op_i.fn == AluAdd || op_i.fn == AluSub;
          tc_write_o = !full_write;
          tc_o = full_tc;
        end
        AluModeDual: begin
          acc_write_o = 1'b1;
          flag_write_o = 1'b1;
          result_o = lanes_to_acc(dual_high.value, dual_low.value);
          ov_o = dual_high.ov || dual_low.ov;
        end
        AluModeCmpsel: begin
          acc_write_o = 1'b1;
          flag_write_o = 1'b1;
          result_o = cmpsel_value;
          ov_o = sel_u.ov || sel_v.ov || sel_w.ov || sel_z.ov;
          trn_write_o = 1'b1;
        end
        default: begin
          flag_write_o = 1'b1;
          tc_write_o = 1'b1;
          tc_o = op_i.bit_k < 6'(AccWidth) ? src_acc_i[op_i.bit_k] : 1'b0;
        end
      endcase
    end
  end

endmodule
