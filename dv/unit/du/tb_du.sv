// Data computation unit against a reference written from the instruction set.
module tb_du;

  import hii_pkg::*;

  localparam int unsigned RandomPackets = 60000;
  localparam int unsigned XwEntries = 6;

  logic clk;
  logic rst_n;
  packet_t x_pkt;
  logic x_advance;
  logic [31:0] opnd_b;
  logic [31:0] opnd_c;
  logic [31:0] opnd_d;
  word_t st1;
  acc_t [1:0] ext_src;
  acc_t st_ext_e;
  acc_t st_ext_f;
  logic [63:0] frame;
  word_t [PtrReads-1:0] ptr_val;
  reg_write_t [5:0] w_writes;
  logic [31:0] w_st_data_e;
  logic [31:0] w_st_data_f;
  logic w_parity_fault;
  reg_idx_e w_parity_reg;
  reg_mask_t r_par_bad;
  logic [1:0] t_par_bad;
  logic rd_par_bad;
  logic w_commit;
  logic w_results;
  reg_write_t [1:0] w_window;
  logic flush;
  acc_t [3:0] acc_r;
  word_t [3:0] t_r;
  word_t st0_r;
  word_t t0_out;
  word_t t1_out;
  reg_idx_e rd_idx;
  acc_t rd_val;

  hii_du dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .x_pkt_i         (x_pkt),
      .x_advance_i     (x_advance),
      .opnd_b_i        (opnd_b),
      .opnd_c_i        (opnd_c),
      .opnd_d_i        (opnd_d),
      .st1_i           (st1),
      .ext_src_i       (ext_src),
      .st_ext_e_i      (st_ext_e),
      .st_ext_f_i      (st_ext_f),
      .frame_i         (frame),
      .ptr_val_i       (ptr_val),
      .w_writes_o      (w_writes),
      .w_st_data_e_o   (w_st_data_e),
      .w_st_data_f_o   (w_st_data_f),
      .w_parity_fault_o(w_parity_fault),
      .w_parity_reg_o  (w_parity_reg),
      .w_commit_i      (w_commit),
      .w_results_i     (w_results),
      .w_window_i      (w_window),
      .flush_i         (flush),
      .acc_r_o         (acc_r),
      .t_r_o           (t_r),
      .st0_r_o         (st0_r),
      .r_par_bad_o     (r_par_bad),
      .t0_o            (t0_out),
      .t1_o            (t1_out),
      .t_par_bad_o     (t_par_bad),
      .rd_idx_i        (rd_idx),
      .rd_val_o        (rd_val),
      .rd_par_bad_o    (rd_par_bad)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned passed;
  int unsigned failed;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) begin
        $display("FAIL %s", what);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // REFERENCE ARITHMETIC
  // ---------------------------------------------------------------------------
  localparam longint Two31 = 64'sd2147483648;
  localparam longint Two39 = 64'sd549755813888;
  localparam longint Two40 = 64'sd1099511627776;
  localparam longint Mask40 = Two40 - 1;

  function automatic longint sx40(input acc_t value);
    longint result;
    result = longint'({24'h000000, value});
    return value[39] ? result - Two40 : result;
  endfunction

  function automatic longint sx16(input word_t value);
    return value[15] ? longint'(value) - 65536 : longint'(value);
  endfunction

  function automatic acc_t low40(input longint value);
    return acc_t'(value & Mask40);
  endfunction

  // 16-bit operand of a 40-bit operation (hi places it in bits 31:16)
  function automatic acc_t operand16(input word_t value, input bit sign, input bit hi);
    longint result;
    result = sign ? sx16(value) : longint'(value);
    if (hi) result = result * 65536;
    return low40(result);
  endfunction

  typedef struct {
    acc_t value;
    bit   ov;
  } checked_t;

  function automatic checked_t range_check(input longint exact, input bit m40, input bit satd);
    checked_t result;
    longint high;
    longint low;
    high = m40 ? Two39 - 1 : Two31 - 1;
    low = m40 ? -Two39 : -Two31;
    result.ov = exact > high || exact < low;
    result.value = low40(exact);
    if (result.ov && satd) result.value = low40(exact > high ? high : low);
    return result;
  endfunction

  function automatic longint round_value(input longint x, input bit convergent);
    longint result;
    result = (x + 32768) & ~longint'(65535);
    if (convergent && (x & 65535) == 32768) result = result & ~longint'(65536);
    return result;
  endfunction

  function automatic checked_t ref_mac(input mac_kind_e kind, input bit rnd, input word_t x,
                                       input word_t y, input acc_t acc, input word_t modes);
    longint product;
    longint sum;
    product = sx16(x) * sx16(y);
    if (modes[St1Frct]) product = product * 2;
    case (kind)
      MacMac: sum = sx40(acc) + product;
      MacMas: sum = sx40(acc) - product;
      default: sum = product;
    endcase
    if (rnd) sum = round_value(sum, modes[St1Rdm]);
    return range_check(sum, modes[St1M40], modes[St1Satd]);
  endfunction

  typedef struct {
    bit   acc_write;
    acc_t value;
    bit   ov;
    bit   carry_write;
    bit   carry;
    bit   tc_write;
    bit   tc;
    bit   trn_write;
    word_t trn;
  } alu_ref_t;

  function automatic int lane(input longint value, input bit satd, output bit ov);
    ov = value > 32767 || value < -32768;
    if (ov && satd) return value > 0 ? 32767 : -32768;
    return int'(value) & 16'hFFFF;
  endfunction

  function automatic acc_t lanes(input int high, input int low);
    longint value;
    value = (longint'(high & 16'hFFFF) << 16) | longint'(low & 16'hFFFF);
    if ((high & 16'h8000) != 0) value = value - (longint'(1) << 32);
    return low40(value);
  endfunction

  function automatic alu_ref_t ref_alu(input alu_op_t op, input acc_t dst, input acc_t src_acc,
                                       input logic [31:0] opnd, input word_t metric,
                                       input word_t trn, input word_t modes);
    alu_ref_t result;
    acc_t src;
    longint d;
    longint s;
    checked_t checked;
    bit m40;
    bit satd;
    result = '{default: 0};
    m40 = modes[St1M40];
    satd = modes[St1Satd];
    if (op.src_sel == SrcReg) begin
      src = src_acc;
    end else begin
      src = operand16(opnd[15:0], modes[St1Sxmd] && !(op.fn inside {AluAnd, AluOr, AluXor}),
                      op.hi);
    end
    d = sx40(dst);
    s = sx40(src);
    case (op.mode)
      AluModeFull: begin
        result.acc_write = 1;
        case (op.fn)
          AluAdd, AluSub: begin
            longint a;
            longint b;
            longint mask;
            checked = range_check(op.fn == AluAdd ? d + s : d - s, m40, satd);
            result.value = checked.value;
            result.ov = checked.ov;
            result.carry_write = 1;
            mask = m40 ? Mask40 : 64'hFFFF_FFFF;
            a = longint'(dst) & mask;
            b = op.fn == AluAdd ? longint'(src) & mask : (~longint'(src)) & mask;
            result.carry = ((a + b + (op.fn == AluSub ? 1 : 0)) & (mask + 1)) != 0;
          end
          AluAnd: result.value = dst & src;
          AluOr: result.value = dst | src;
          AluXor: result.value = dst ^ src;
          AluMin: result.value = d < s ? dst : src;
          AluMax: result.value = d > s ? dst : src;
          AluNeg, AluAbs, AluRnd: begin
            longint exact;
            exact = op.fn == AluNeg ? -s : op.fn == AluAbs ? (s < 0 ? -s : s) :
                round_value(s, modes[St1Rdm]);
            checked = range_check(exact, m40, satd);
            result.value = checked.value;
            result.ov = checked.ov;
          end
          AluNot: result.value = ~src;
          AluSat: begin
            checked = range_check(s, 0, 1);
            result.value = checked.value;
            result.ov = checked.ov;
          end
          AluMov: result.value = src;
          default: begin
            result.acc_write = 0;
            result.tc_write = 1;
            result.tc = op.fn == AluCmpEq ? d == s : op.fn == AluCmpLt ? d < s : d <= s;
          end
        endcase
      end
      AluModeDual: begin
        logic [31:0] pair;
        bit ov_high;
        bit ov_low;
        int high;
        int low;
        bit sub_high;
        bit sub_low;
        pair = op.src_sel == SrcReg ? src_acc[31:0] : opnd;
        sub_high = op.fn[1:0] == 2'd1 || op.fn[1:0] == 2'd3;
        sub_low = op.fn[1:0] == 2'd1 || op.fn[1:0] == 2'd2;
        high = lane(sub_high ? sx16(dst[31:16]) - sx16(pair[31:16]) :
                    sx16(dst[31:16]) + sx16(pair[31:16]), satd, ov_high);
        low = lane(sub_low ? sx16(dst[15:0]) - sx16(pair[15:0]) :
                   sx16(dst[15:0]) + sx16(pair[15:0]), satd, ov_low);
        result.acc_write = 1;
        result.value = lanes(high, low);
        result.ov = ov_high || ov_low;
      end
      AluModeCmpsel: begin
        bit ov[4];
        int u;
        int v;
        int w;
        int z;
        bit d1;
        bit d0;
        u = lane(sx16(src_acc[31:16]) + sx16(metric), satd, ov[0]);
        v = lane(sx16(src_acc[15:0]) - sx16(metric), satd, ov[1]);
        w = lane(sx16(src_acc[31:16]) - sx16(metric), satd, ov[2]);
        z = lane(sx16(src_acc[15:0]) + sx16(metric), satd, ov[3]);
        d1 = sx16(word_t'(v)) > sx16(word_t'(u));
        d0 = sx16(word_t'(z)) > sx16(word_t'(w));
        result.acc_write = 1;
        result.value = lanes(d1 ? v : u, d0 ? z : w);
        result.ov = ov[0] || ov[1] || ov[2] || ov[3];
        result.trn_write = 1;
        result.trn = word_t'((int'(trn) << 2) | (int'(d1) << 1) | int'(d0));
      end
      default: begin
        result.tc_write = 1;
        result.tc = op.bit_k < 40 ? src_acc[op.bit_k] : 0;
      end
    endcase
    return result;
  endfunction

  typedef struct {
    bit   acc_write;
    acc_t value;
    bit   ov;
    bit   t_write;
    word_t t;
    word_t store;
  } shift_ref_t;

  function automatic int ref_exponent(input acc_t value);
    int count;
    if (value == 0) return 0;
    count = 0;
    for (int index = 38; index >= 0; index--) begin
      if (value[index] != value[39]) break;
      count++;
    end
    return count - 8;
  endfunction

  function automatic acc_t arith_shift(input acc_t value, input int count);
    if (count >= 0) return low40(sx40(value) << count);
    return low40(sx40(value) >>> (-count));
  endfunction

  function automatic shift_ref_t ref_shift(input shift_op_t op, input acc_t src,
                                           input word_t count_reg, input word_t modes);
    shift_ref_t result;
    int count;
    result = '{default: 0};
    count = op.cnt_imm ? int'(op.cnt) : int'(count_reg[5:0]);
    if (count >= 32) count -= 64;
    case (op.op)
      ShOpShift: begin
        result.acc_write = 1;
        case (op.kind)
          ShiftLogical: begin
            longint unsigned value;
            value = longint'(src);
            result.value = count >= 0 ? acc_t'((value << count) & Mask40) : acc_t'(value >> (-count));
          end
          ShiftRotate: begin
            logic [31:0] word;
            int amount;
            word = src[31:0];
            amount = count & 31;
            result.value = {8'h00, amount == 0 ? word : (word << amount) | (word >> (32 - amount))};
          end
          default: begin
            result.value = arith_shift(src, count);
            if (count > 0) begin
              longint high;
              longint low;
              high = (modes[St1M40] ? Two39 - 1 : Two31 - 1) >>> count;
              low = (modes[St1M40] ? -Two39 : -Two31) >>> count;
              result.ov = sx40(src) > high || sx40(src) < low;
              if (result.ov && modes[St1Satd]) begin
                result.value = sx40(src) > 0 ? low40(modes[St1M40] ? Two39 - 1 : Two31 - 1) :
                    low40(modes[St1M40] ? -Two39 : -Two31);
              end
            end
          end
        endcase
      end
      ShOpExp, ShOpNorm: begin
        int exponent;
        exponent = ref_exponent(src);
        result.t_write = 1;
        result.t = word_t'(exponent);
        if (op.op == ShOpNorm) begin
          result.acc_write = 1;
          result.value = arith_shift(src, exponent);
        end
      end
      default: begin
        longint value;
        int sh;
        sh = count;
        value = sh >= 0 ? sx40(src) << sh : sx40(src) >>> (-sh);
        if (op.rnd) value = round_value(value, modes[St1Rdm]);
        if (modes[St1Satd]) begin
          if (value > Two31 - 1) value = Two31 - 1;
          if (value < -Two31) value = -Two31;
        end
        result.store = word_t'(value >>> 16);
      end
    endcase
    return result;
  endfunction

  function automatic int ref_au(input au_fn_e fn, input int dst, input int src, input bit sata);
    int value;
    int count;
    bit saturating;
    saturating = 0;
    count = src & 31;
    if (count >= 16) count -= 32;
    case (fn)
      AuAdd: begin
        value = int'(sx16(word_t'(dst)) + sx16(word_t'(src)));
        saturating = 1;
      end
      AuSub: begin
        value = int'(sx16(word_t'(dst)) - sx16(word_t'(src)));
        saturating = 1;
      end
      AuNeg: begin
        value = int'(-sx16(word_t'(src)));
        saturating = 1;
      end
      AuSfta: begin
        longint wide;
        wide = count >= 0 ? sx16(word_t'(dst)) << count : sx16(word_t'(dst)) >>> (-count);
        // without SATA the shift wraps to 16 bits; with it the clamp below applies
        value = !sata ? int'(wide & 64'hFFFF) : wide > 32767 ? 32768 : wide < -32768 ? -32769 : int'(wide);
        saturating = 1;
      end
      AuSftl: value = count >= 0 ? (dst << count) & 16'hFFFF : (dst & 16'hFFFF) >> (-count);
      AuAnd: value = dst & src;
      AuOr: value = dst | src;
      AuXor: value = dst ^ src;
      AuMov: value = src;
      default: value = dst;
    endcase
    if (saturating && sata) begin
      if (value > 32767) value = 32767;
      if (value < -32768) value = -32768;
    end
    return value & 16'hFFFF;
  endfunction

  // Register widths from the register table
  function automatic int width_of(input reg_idx_e idx);
    if (idx <= RegA3) return 40;
    if (idx inside {RegReta, RegRsa0, RegRea0, RegRsa1, RegRea1, RegVbr}) return 24;
    if (idx == RegRptc) return 8;
    return 16;
  endfunction

  function automatic acc_t keep_bits(input acc_t value, input int width);
    return width >= 40 ? value : acc_t'(longint'(value) & ((longint'(1) << width) - 1));
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE STATE
  // ---------------------------------------------------------------------------
  acc_t ref_acc[4];
  word_t ref_t[4];
  word_t ref_trn[2];
  word_t ref_st0;
  acc_t com_acc[4];
  word_t com_t[4];
  word_t com_trn[2];
  word_t com_st0;

  function automatic acc_t ref_read(input reg_idx_e idx, input acc_t ext, input packet_t pkt,
                                    input word_t [PtrReads-1:0] values);
    acc_t value;
    value = ext;
    if (idx <= RegA3) value = ref_acc[idx];
    else if (idx >= RegT0 && idx <= RegT3) value = acc_t'(ref_t[idx-RegT0]);
    else if (idx == RegTrn0 || idx == RegTrn1) value = acc_t'(ref_trn[idx-RegTrn0]);
    else if (idx == RegSt0) value = acc_t'(ref_st0);
    else if (idx >= RegR0 && idx <= RegSsp) begin
      for (int slot = 0; slot < PtrReads; slot++) begin
        if (pkt.ptr_rd[slot].valid && pkt.ptr_rd[slot].ptr == 4'(idx - RegR0)) begin
          value = acc_t'(values[slot]);
        end
      end
    end
    return keep_bits(value, width_of(idx));
  endfunction

  function automatic reg_idx_e au_index(input int au);
    if (au == 12) return RegC;
    if (au == 13) return RegSp;
    if (au >= 8) return reg_idx_e'(RegT0 + au - 8);
    return reg_idx_e'(RegR0 + au);
  endfunction

  // Expected results of one packet, from the state before it
  acc_t exp_writes[reg_idx_e];
  bit exp_st_e_valid;
  bit exp_st_f_valid;
  logic [31:0] exp_st_e;
  logic [31:0] exp_st_f;

  function automatic logic [31:0] ref_store(input st_op_t op, input acc_t ext,
                                            input packet_t pkt, input word_t high,
                                            input word_t bit_word);
    case (op.sel)
      StReg: return ref_read(op.src, ext, pkt, ptr_val) & 40'hFF_FFFF_FFFF;
      StHigh: return {16'h0, high};
      StImm: return {16'h0, pkt.st_k};
      StMemC: return opnd_c;
      StBit: return {16'h0, bit_word};
      StFrame: return op.frame_hi ? frame[63:32] : frame[31:0];
      default: return 0;
    endcase
  endfunction

  task automatic expect_packet(input packet_t pkt);
    word_t st0_new;
    bit st0_touched;
    word_t high;
    word_t bit_word;
    exp_writes.delete();
    st0_new = ref_st0;
    st0_touched = 0;
    high = 0;
    bit_word = opnd_c[15:0];

    for (int index = 0; index < 2; index++) begin
      if (pkt.mac[index].valid) begin
        word_t x;
        word_t y;
        checked_t result;
        x = pkt.mac[index].x_sel == SrcMemC ? opnd_c[15:0] :
            pkt.mac[index].x_sel == SrcMemD ? opnd_d[15:0] : ref_t[pkt.mac[index].x_t];
        y = pkt.mac[index].y_sel == SrcMemB ? opnd_b[15:0] : ref_t[pkt.mac[index].y_t];
        result = ref_mac(pkt.mac[index].kind, pkt.mac[index].rnd, x, y,
                         ref_acc[pkt.mac[index].dst], st1);
        exp_writes[reg_idx_e'(pkt.mac[index].dst)] = result.value;
        if (result.ov) st0_new[4+pkt.mac[index].dst] = 1;
        st0_touched = 1;
      end
    end

    if (pkt.alu.valid) begin
      alu_ref_t result;
      logic [31:0] opnd;
      opnd = pkt.alu.src_sel == SrcMemC ? opnd_c : pkt.alu.src_sel == SrcMemD ? opnd_d :
          {16'h0, pkt.st_k};
      result = ref_alu(pkt.alu, ref_acc[pkt.alu.dst], ref_acc[pkt.alu.src], opnd,
                       ref_t[pkt.alu.t], ref_trn[pkt.alu.trn], st1);
      if (result.acc_write) exp_writes[reg_idx_e'(pkt.alu.dst)] = result.value;
      if (result.ov) st0_new[4+pkt.alu.dst] = 1;
      if (result.carry_write) st0_new[2] = result.carry;
      if (result.tc_write) st0_new[pkt.alu.tc] = result.tc;
      if (result.trn_write) exp_writes[reg_idx_e'(RegTrn0 + pkt.alu.trn)] = acc_t'(result.trn);
      if (!(pkt.alu.mode == AluModeFull &&
            pkt.alu.fn inside {AluAnd, AluOr, AluXor, AluMin, AluMax, AluNot, AluMov})) begin
        st0_touched = 1;
      end
    end

    if (pkt.shift.valid) begin
      shift_ref_t result;
      result = ref_shift(pkt.shift, ref_acc[pkt.shift.src], ref_t[pkt.shift.t], st1);
      if (result.acc_write) exp_writes[reg_idx_e'(pkt.shift.dst)] = result.value;
      if (result.t_write) exp_writes[reg_idx_e'(RegT0 + pkt.shift.t)] = acc_t'(result.t);
      if (pkt.shift.op == ShOpShift && pkt.shift.kind == ShiftArith) begin
        st0_touched = 1;
        if (result.ov) st0_new[4+pkt.shift.dst] = 1;
      end
      high = result.store;
    end

    if (pkt.au.valid) begin
      int dst_value;
      int src_value;
      reg_idx_e dst;
      dst = au_index(pkt.au.dst);
      dst_value = int'(ref_read(dst, 0, pkt, ptr_val));
      src_value = pkt.au.src_imm ? int'(pkt.au.k) :
          int'(ref_read(au_index(pkt.au.src), 0, pkt, ptr_val));
      exp_writes[dst] = acc_t'(ref_au(pkt.au.fn, dst_value, src_value, st1[St1Sata]));
    end

    for (int index = 0; index < 2; index++) begin
      if (pkt.mov[index].valid) begin
        mov_op_t op;
        acc_t value;
        int width;
        op = pkt.mov[index];
        case (op.src_sel)
          SrcMemC: begin
            value = op.wide ? acc_t'(opnd_c) : acc_t'(opnd_c[15:0]);
            width = op.wide ? 32 : 16;
          end
          SrcMemD: begin
            value = op.wide ? acc_t'(opnd_d) : acc_t'(opnd_d[15:0]);
            width = op.wide ? 32 : 16;
          end
          SrcImm: begin
            value = op.wide ? acc_t'(op.k) : acc_t'(op.k[15:0]);
            width = op.wide ? 32 : 16;
          end
          default: begin
            value = ref_read(op.src, ext_src[index], pkt, ptr_val);
            width = width_of(op.src);
          end
        endcase
        if (op.dst <= RegA3) begin
          if (op.hi) value = operand16(value[15:0], st1[St1Sxmd], 1);
          else if (st1[St1Sxmd] && width < 40 && value[width-1]) begin
            value = low40(longint'(value) - (longint'(1) << width));
          end
        end else begin
          value = keep_bits(value, width_of(op.dst));
          if (op.dst == RegSt0) value &= 40'h00F7;
          if (op.dst == RegSt2) value &= 40'h01FF;
          if (op.dst == RegVbr) value &= ~40'h7;
          if (op.dst == RegSt1) begin
            value &= 40'hC03F;
            if (pkt.user) value = (value & 40'h3FFF) | acc_t'(st1 & 16'hC000);
          end
        end
        exp_writes[op.dst] = value;
      end
    end

    if (pkt.bitop.valid) begin
      bit old;
      old = opnd_c[pkt.bitop.k];
      case (pkt.bitop.kind)
        BitSet: bit_word[pkt.bitop.k] = 1;
        BitClear: bit_word[pkt.bitop.k] = 0;
        BitInvert: bit_word[pkt.bitop.k] = !old;
        default: ;
      endcase
      st0_new[pkt.bitop.tc] = old;
      st0_touched = 1;
    end

    if (st0_touched) exp_writes[RegSt0] = acc_t'(st0_new);
    exp_st_e_valid = pkt.st_e.sel != StNone;
    exp_st_f_valid = pkt.st_f.sel != StNone;
    exp_st_e = ref_store(pkt.st_e, st_ext_e, pkt, high, bit_word);
    exp_st_f = ref_store(pkt.st_f, st_ext_f, pkt, high, bit_word);
  endtask

  task automatic apply_expected();
    foreach (exp_writes[idx]) begin
      if (idx <= RegA3) ref_acc[idx] = exp_writes[idx];
      else if (idx >= RegT0 && idx <= RegT3) ref_t[idx-RegT0] = word_t'(exp_writes[idx]);
      else if (idx == RegTrn0 || idx == RegTrn1) ref_trn[idx-RegTrn0] = word_t'(exp_writes[idx]);
      else if (idx == RegSt0) ref_st0 = word_t'(exp_writes[idx]) & St0WriteMask;
    end
  endtask

  task automatic compare_results(input string what, input bit expect_none);
    acc_t got[reg_idx_e];
    for (int entry = 0; entry < XwEntries; entry++) begin
      if (w_writes[entry].valid) begin
        check(!got.exists(w_writes[entry].idx),
              $sformatf("%s: %s written twice", what, w_writes[entry].idx.name()));
        got[w_writes[entry].idx] = w_writes[entry].value;
      end
    end
    if (expect_none) begin
      check(got.size() == 0, $sformatf("%s: writes from a blocked packet", what));
      return;
    end
    foreach (exp_writes[idx]) begin
      check(got.exists(idx) && got[idx] == exp_writes[idx],
            $sformatf("%s: %s = %h, expected %h", what, idx.name(),
                      got.exists(idx) ? got[idx] : 40'hx, exp_writes[idx]));
    end
    foreach (got[idx]) begin
      check(exp_writes.exists(idx), $sformatf("%s: unexpected write of %s", what, idx.name()));
    end
    if (exp_st_e_valid) begin
      check(w_st_data_e == exp_st_e,
            $sformatf("%s: store E %h, expected %h", what, w_st_data_e, exp_st_e));
    end
    if (exp_st_f_valid) begin
      check(w_st_data_f == exp_st_f,
            $sformatf("%s: store F %h, expected %h", what, w_st_data_f, exp_st_f));
    end
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM PACKETS
  // ---------------------------------------------------------------------------
  function automatic word_t corner16();
    unique case ($urandom_range(0, 7))
      0: return 16'h8000;
      1: return 16'h7FFF;
      2: return 16'h0000;
      3: return 16'hFFFF;
      4: return 16'h0001;
      default: return word_t'($urandom());
    endcase
  endfunction

  function automatic acc_t corner40();
    unique case ($urandom_range(0, 13))
      0: return 40'h00_7FFF_FFFF;
      1: return 40'hFF_8000_0000;
      2: return 40'h7F_FFFF_FFFF;
      3: return 40'h80_0000_0000;
      4: return 40'h00_0000_0000;
      5: return 40'hFF_FFFF_FFFF;
      6: return 40'h00_8000_0000;
      7: return acc_t'({$urandom_range(0, 3), 16'h8000});
      8: return 40'h00_4000_0000;
      9: return acc_t'(signed'(40'h00_0000_0000) + signed'(40'({$urandom()})));
      default: return {$urandom(), $urandom()} & 40'hFF_FFFF_FFFF;
    endcase
  endfunction

  function automatic reg_idx_e random_reg();
    reg_idx_e idx;
    do begin
      idx = reg_idx_e'($urandom_range(0, 'h38));
    end while (!(idx inside {[RegA0:RegRptc], [RegBsa0:RegBsac]}));
    return idx;
  endfunction

  function automatic src_sel_e random_mac_x();
    unique case ($urandom_range(0, 2))
      0: return SrcMemC;
      1: return SrcMemD;
      default: return SrcReg;
    endcase
  endfunction

  // One instruction or a legal pair of units with distinct destinations
  function automatic packet_t random_packet();
    packet_t pkt;
    int kind;
    logic [3:0] used;  // accumulators written
    pkt = '0;
    pkt.valid = 1'b1;
    pkt.user = $urandom_range(0, 1);
    used = '0;
    kind = $urandom_range(0, 12);
    // First unit
    if (kind <= 2) begin
      pkt.mac[0].valid = 1'b1;
      pkt.mac[0].kind = mac_kind_e'($urandom_range(0, 2));
      pkt.mac[0].rnd = $urandom_range(0, 1);
      pkt.mac[0].dst = 2'($urandom_range(0, 3));
      pkt.mac[0].x_sel = random_mac_x();
      pkt.mac[0].x_t = 2'($urandom_range(0, 3));
      pkt.mac[0].y_sel = $urandom_range(0, 1) ? SrcMemB : SrcReg;
      pkt.mac[0].y_t = 2'($urandom_range(0, 3));
      used[pkt.mac[0].dst] = 1'b1;
      if (kind == 2) begin
        pkt.mac[0].x_sel = SrcMemC;
        pkt.mac[0].y_sel = SrcMemB;
        pkt.mac[1] = pkt.mac[0];
        pkt.mac[1].x_sel = SrcMemD;
        pkt.mac[1].dst = pkt.mac[0].dst + 2'($urandom_range(1, 3));
        used[pkt.mac[1].dst] = 1'b1;
      end
    end
    if (kind >= 3 && kind <= 6 || (kind <= 2 && $urandom_range(0, 1))) begin
      pkt.alu.valid = 1'b1;
      pkt.alu.mode = alu_mode_e'(kind >= 3 && kind <= 6 ? kind - 3 : 0);
      pkt.alu.fn = alu_fn_e'($urandom_range(0, 15));
      do pkt.alu.dst = 2'($urandom_range(0, 3)); while (used[pkt.alu.dst]);
      pkt.alu.src = 2'($urandom_range(0, 3));
      unique case ($urandom_range(0, 3))
        0, 1: pkt.alu.src_sel = SrcReg;
        2: pkt.alu.src_sel = $urandom_range(0, 1) ? SrcMemC : SrcMemD;
        default: pkt.alu.src_sel = SrcImm;
      endcase
      if (pkt.alu.mode == AluModeDual && pkt.alu.src_sel != SrcReg) begin
        pkt.alu.src_sel = SrcMemC;
        pkt.alu.wide = 1'b1;
      end
      pkt.alu.hi = pkt.alu.src_sel != SrcReg && $urandom_range(0, 1);
      pkt.alu.t = 2'($urandom_range(0, 3));
      pkt.alu.trn = $urandom_range(0, 1);
      pkt.alu.tc = $urandom_range(0, 1);
      pkt.alu.bit_k = 6'($urandom_range(0, 39));
      pkt.st_k = corner16();
      used[pkt.alu.dst] = 1'b1;
    end
    if (kind >= 7 && kind <= 8 || (kind >= 3 && kind <= 4 && $urandom_range(0, 1))) begin
      if (used != 4'hF) begin
        pkt.shift.valid = 1'b1;
        pkt.shift.op = shift_op_e'($urandom_range(0, 3));
        pkt.shift.kind = shift_kind_e'($urandom_range(0, 2));
        pkt.shift.src = 2'($urandom_range(0, 3));
        do pkt.shift.dst = 2'($urandom_range(0, 3)); while (used[pkt.shift.dst]);
        pkt.shift.cnt_imm = $urandom_range(0, 1);
        pkt.shift.cnt = 6'($urandom_range(0, 63));
        pkt.shift.t = 2'($urandom_range(0, 3));
        pkt.shift.rnd = $urandom_range(0, 1);
        if (pkt.shift.op == ShOpStore) begin
          pkt.shift.cnt_imm = 1'b1;
          pkt.shift.cnt = 6'(signed'(5'($urandom_range(0, 31))));
          pkt.st_e.sel = StHigh;
        end
        // exp and norm write tN, which must not be a MAC or ALU t operand too
        if (pkt.shift.op inside {ShOpExp, ShOpNorm}) begin
          pkt.mac = '0;
          if (pkt.alu.mode == AluModeCmpsel) pkt.alu = '0;
        end
      end
    end
    if (kind == 9) begin
      pkt.au.valid = 1'b1;
      pkt.au.fn = au_fn_e'($urandom_range(0, 8));
      pkt.au.dst = 4'($urandom_range(0, 13));
      pkt.au.src_imm = $urandom_range(0, 1);
      pkt.au.src = 4'($urandom_range(0, 13));
      pkt.au.k = corner16();
    end
    if (kind == 10 || kind == 9 && $urandom_range(0, 1)) begin
      for (int index = 0; index < 2; index++) begin
        if (index == 0 || $urandom_range(0, 1)) begin
          pkt.mov[index].valid = 1'b1;
          do begin
            pkt.mov[index].dst = random_reg();
          end while (pkt.mov[index].dst == RegRptc ||
                     index == 1 && pkt.mov[1].dst == pkt.mov[0].dst ||
                     pkt.au.valid && pkt.mov[index].dst == au_index(pkt.au.dst));
          unique case ($urandom_range(0, 3))
            0: pkt.mov[index].src_sel = SrcReg;
            1: pkt.mov[index].src_sel = SrcMemC;
            2: pkt.mov[index].src_sel = SrcMemD;
            default: pkt.mov[index].src_sel = SrcImm;
          endcase
          pkt.mov[index].src = random_reg();
          pkt.mov[index].wide = pkt.mov[index].src_sel != SrcReg && $urandom_range(0, 1);
          pkt.mov[index].hi = pkt.mov[index].dst <= RegA3 && !pkt.mov[index].wide &&
              pkt.mov[index].src_sel != SrcReg && $urandom_range(0, 3) == 0;
          pkt.mov[index].k = $urandom();
        end
      end
    end
    if (kind == 11) begin
      pkt.bitop.valid = 1'b1;
      pkt.bitop.kind = bit_kind_e'($urandom_range(0, 3));
      pkt.bitop.k = 4'($urandom_range(0, 15));
      pkt.bitop.tc = $urandom_range(0, 1);
      pkt.st_e.sel = StBit;
    end
    if (kind == 12 || $urandom_range(0, 3) == 0) begin
      if (pkt.st_e.sel == StNone) begin
        pkt.st_e.sel = st_sel_e'($urandom_range(1, 6));
        if (pkt.st_e.sel inside {StHigh, StBit}) pkt.st_e.sel = StReg;
      end
      pkt.st_f.sel = $urandom_range(0, 1) ? StReg : st_sel_e'($urandom_range(3, 6));
      if (pkt.st_f.sel inside {StBit}) pkt.st_f.sel = StMemC;
      pkt.st_e.src = random_reg();
      pkt.st_f.src = random_reg();
      pkt.st_e.frame_hi = $urandom_range(0, 1);
      pkt.st_f.frame_hi = $urandom_range(0, 1);
      if (pkt.st_k == 0) pkt.st_k = corner16();
    end
    for (int slot = 0; slot < PtrReads; slot++) begin
      pkt.ptr_rd[slot].valid = $urandom_range(0, 3) != 0;
      pkt.ptr_rd[slot].ptr = 4'($urandom_range(0, NumPtr - 1));
    end
    return pkt;
  endfunction

  task automatic randomize_inputs();
    opnd_b = {corner16(), corner16()};
    opnd_c = {corner16(), corner16()};
    opnd_d = {corner16(), corner16()};
    st1 = word_t'($urandom()) & 16'hC03F;
    ext_src[0] = corner40();
    ext_src[1] = corner40();
    st_ext_e = corner40();
    st_ext_f = corner40();
    frame = {$urandom(), $urandom()};
    for (int slot = 0; slot < PtrReads; slot++) ptr_val[slot] = corner16();
  endtask

  // ---------------------------------------------------------------------------
  // PIPELINE DRIVER
  // ---------------------------------------------------------------------------
  // Each cycle: the previous packet commits from W while the next one is in X,
  // so X and R read through the X/W bypass.
  reg_write_t pending[$];

  task automatic drive_commit();
    w_commit = 1'b1;
    w_results = 1'b1;
    w_window = '0;
  endtask

  // Register writes through the window ports, two a cycle, F after E. The
  // commit clears the X/W bypass without writing its results.
  task automatic write_window(input reg_write_t writes[$]);
    while (writes.size() > 0) begin
      @(negedge clk);
      w_commit = 1'b1;
      w_results = 1'b0;
      w_window = '0;
      for (int port = 0; port < 2 && writes.size() > 0; port++) begin
        w_window[port] = writes.pop_front();
      end
      @(posedge clk);
      #1;
    end
    w_commit = 1'b0;
    w_results = 1'b0;
    w_window = '0;
  endtask

  task automatic snapshot_committed();
    com_acc = ref_acc;
    com_t = ref_t;
    com_trn = ref_trn;
    com_st0 = ref_st0;
  endtask

  task automatic check_read_ports(input string what);
    for (int index = 0; index < 4; index++) begin
      check(acc_r[index] == ref_acc[index],
            $sformatf("%s: acc_r[%0d] %h, expected %h", what, index, acc_r[index], ref_acc[index]));
      check(t_r[index] == ref_t[index], $sformatf("%s: t_r[%0d]", what, index));
    end
    check(st0_r == ref_st0, $sformatf("%s: st0_r %h, expected %h", what, st0_r, ref_st0));
    check(t0_out == com_t[0] && t1_out == com_t[1], $sformatf("%s: committed t0/t1", what));
    rd_idx = reg_idx_e'($urandom_range(0, 3));
    #1;
    check(rd_val == com_acc[rd_idx], $sformatf("%s: rd_val", what));
  endtask

  // Load random corner values straight through the window ports, after
  // committing what is still in W
  task automatic load_state();
    reg_write_t writes[$];
    @(negedge clk);
    x_pkt = '0;
    x_advance = 1'b0;
    drive_commit();
    @(posedge clk);
    #1;
    for (int index = 0; index < 4; index++) begin
      ref_acc[index] = corner40();
      writes.push_back('{valid: 1'b1, idx: reg_idx_e'(index), value: ref_acc[index]});
    end
    for (int index = 0; index < 2; index++) begin
      ref_t[2*$urandom_range(0, 1)+index] = corner16();
    end
    for (int index = 0; index < 4; index++) begin
      writes.push_back('{valid: 1'b1, idx: reg_idx_e'(RegT0 + index), value: acc_t'(ref_t[index])});
    end
    ref_trn[0] = corner16();
    ref_trn[1] = corner16();
    ref_st0 = word_t'($urandom()) & St0WriteMask;
    writes.push_back('{valid: 1'b1, idx: RegTrn0, value: acc_t'(ref_trn[0])});
    writes.push_back('{valid: 1'b1, idx: RegTrn1, value: acc_t'(ref_trn[1])});
    writes.push_back('{valid: 1'b1, idx: RegSt0, value: acc_t'(ref_st0)});
    write_window(writes);
    snapshot_committed();
  endtask

  task automatic test_random_stream();
    bit have_prev;
    have_prev = 0;
    load_state();
    for (int count = 0; count < RandomPackets; count++) begin
      packet_t pkt;
      bit bubble;
      if (count % 200 == 0) begin
        load_state();
        have_prev = 0;
      end
      pkt = random_packet();
      bubble = $urandom_range(0, 15) == 0;
      @(negedge clk);
      randomize_inputs();
      if (have_prev) begin
        drive_commit();
      end else begin
        w_commit = 1'b0;
        w_results = 1'b0;
        w_window = '0;
      end
      check_read_ports($sformatf("stream %0d", count));
      x_pkt = bubble ? packet_t'('0) : pkt;
      x_advance = 1'b1;
      if (!bubble) expect_packet(pkt);
      @(posedge clk);
      #1;
      snapshot_committed();
      if (!bubble) begin
        compare_results($sformatf("stream %0d", count), 0);
        apply_expected();
      end else begin
        compare_results("bubble", 1);
      end
      have_prev = !bubble;
    end
    @(negedge clk);
    drive_commit();
    x_pkt = '0;
    x_advance = 1'b0;
    @(posedge clk);
    #1;
    w_commit = 1'b0;
    w_results = 1'b0;
    snapshot_committed();
  endtask

  // One packet run alone, its results committed the cycle after
  task automatic run_alone(input packet_t pkt, input string what);
    @(negedge clk);
    w_commit = 1'b0;
    w_results = 1'b0;
    w_window = '0;
    x_pkt = pkt;
    x_advance = 1'b1;
    expect_packet(pkt);
    @(posedge clk);
    #1;
    compare_results(what, 0);
    apply_expected();
    @(negedge clk);
    x_pkt = '0;
    x_advance = 1'b0;
    drive_commit();
    @(posedge clk);
    #1;
    w_commit = 1'b0;
    w_results = 1'b0;
    snapshot_committed();
  endtask

  task automatic set_acc(input int index, input acc_t value);
    @(negedge clk);
    w_commit = 1'b1;
    w_results = 1'b0;
    w_window = '0;
    w_window[0] = '{valid: 1'b1, idx: reg_idx_e'(index), value: value};
    ref_acc[index] = value;
    @(posedge clk);
    #1;
    w_commit = 1'b0;
    w_results = 1'b0;
    w_window = '0;
    snapshot_committed();
  endtask

  task automatic set_t(input int index, input word_t value);
    @(negedge clk);
    w_commit = 1'b1;
    w_results = 1'b0;
    w_window = '0;
    w_window[0] = '{valid: 1'b1, idx: reg_idx_e'(RegT0 + index), value: acc_t'(value)};
    ref_t[index] = value;
    @(posedge clk);
    #1;
    w_commit = 1'b0;
    w_results = 1'b0;
    w_window = '0;
    snapshot_committed();
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED CORNERS
  // ---------------------------------------------------------------------------
  task automatic test_mac_corners();
    word_t operands[5] = '{16'h8000, 16'h7FFF, 16'hFFFF, 16'h0001, 16'h0000};
    acc_t accs[6] = '{40'h00_7FFF_FFFF, 40'hFF_8000_0000, 40'h7F_FFFF_FFFF, 40'h80_0000_0000,
                      40'h00_0000_8000, 40'h00_0001_8000};
    for (int modes = 0; modes < 32; modes++) begin
      foreach (operands[a]) begin
        foreach (accs[b]) begin
          for (int kind = 0; kind < 3; kind++) begin
            packet_t pkt;
            set_acc(1, accs[b]);
            randomize_inputs();
            st1 = word_t'(modes & 15) | (modes[4] ? 16'h0010 : 16'h0000);
            opnd_c = {16'h0, operands[a]};
            opnd_b = {16'h0, operands[(a + b) % 5]};
            pkt = '0;
            pkt.valid = 1'b1;
            pkt.mac[0].valid = 1'b1;
            pkt.mac[0].kind = mac_kind_e'(kind);
            pkt.mac[0].rnd = modes[1] ^ b[0];
            pkt.mac[0].dst = 2'd1;
            pkt.mac[0].x_sel = SrcMemC;
            pkt.mac[0].y_sel = SrcMemB;
            run_alone(pkt, $sformatf("mac corner modes %h op %h acc %h kind %0d", st1,
                                     operands[a], accs[b], kind));
          end
        end
      end
    end
  endtask

  task automatic test_shift_counts();
    acc_t values[6] = '{40'h00_4000_0001, 40'hFF_C000_0000, 40'h7F_FFFF_FFFF, 40'h80_0000_0000,
                        40'h00_0000_0001, 40'h12_3456_789A};
    foreach (values[which]) begin
      for (int count = -32; count < 32; count++) begin
        for (int kind = 0; kind < 3; kind++) begin
          for (int modes = 0; modes < 4; modes++) begin
            packet_t pkt;
            set_acc(2, values[which]);
            randomize_inputs();
            st1 = modes[0] ? 16'h0004 : 16'h0000;
            st1[St1M40] = modes[1];
            pkt = '0;
            pkt.valid = 1'b1;
            pkt.shift.valid = 1'b1;
            pkt.shift.op = ShOpShift;
            pkt.shift.kind = shift_kind_e'(kind);
            pkt.shift.src = 2'd2;
            pkt.shift.dst = 2'd3;
            pkt.shift.cnt_imm = count[0];
            pkt.shift.cnt = 6'(count);
            pkt.shift.t = 2'd1;
            if (!count[0]) set_t(1, word_t'(count) ^ 16'hFFC0);
            run_alone(pkt, $sformatf("shift kind %0d count %0d value %h", kind, count,
                                     values[which]));
          end
        end
      end
    end
  endtask

  task automatic test_exp_norm();
    acc_t values[10] = '{40'h00_0000_0000, 40'hFF_FFFF_FFFF, 40'h80_0000_0000, 40'h7F_FFFF_FFFF,
                         40'h00_4000_0000, 40'h00_0000_0001, 40'hFF_8000_0000, 40'h00_8000_0000,
                         40'h01_0000_0000, 40'hFF_FFFF_FFFE};
    foreach (values[which]) begin
      for (int op = 1; op <= 2; op++) begin
        packet_t pkt;
        set_acc(0, values[which]);
        pkt = '0;
        pkt.valid = 1'b1;
        pkt.shift.valid = 1'b1;
        pkt.shift.op = shift_op_e'(op);
        pkt.shift.src = 2'd0;
        pkt.shift.dst = 2'd1;
        pkt.shift.t = 2'd2;
        run_alone(pkt, $sformatf("%s of %h", op == 1 ? "exp" : "norm", values[which]));
      end
    end
    for (int shift = 0; shift < 40; shift++) begin
      packet_t pkt;
      set_acc(0, acc_t'(40'h1 << shift));
      pkt = '0;
      pkt.valid = 1'b1;
      pkt.shift.valid = 1'b1;
      pkt.shift.op = ShOpNorm;
      pkt.shift.src = 2'd0;
      pkt.shift.dst = 2'd0;
      pkt.shift.t = 2'd3;
      run_alone(pkt, $sformatf("norm of bit %0d", shift));
    end
  endtask

  task automatic test_alu_functions();
    for (int fn = 0; fn < 16; fn++) begin
      for (int count = 0; count < 300; count++) begin
        packet_t pkt;
        set_acc(0, corner40());
        set_acc(3, corner40());
        randomize_inputs();
        pkt = '0;
        pkt.valid = 1'b1;
        pkt.alu.valid = 1'b1;
        pkt.alu.mode = AluModeFull;
        pkt.alu.fn = alu_fn_e'(fn);
        pkt.alu.dst = 2'd0;
        pkt.alu.src = 2'd3;
        pkt.alu.tc = count[0];
        unique case (count % 4)
          0, 1: pkt.alu.src_sel = SrcReg;
          2: pkt.alu.src_sel = SrcMemD;
          default: pkt.alu.src_sel = SrcImm;
        endcase
        pkt.alu.hi = count[2];
        pkt.st_k = corner16();
        run_alone(pkt, $sformatf("alu %s count %0d", pkt.alu.fn.name(), count));
      end
    end
  endtask

  // Upset of one stored parity bit, written into the file between clock edges
  task automatic flip_stored_parity(input reg_idx_e idx);
    @(negedge clk);
    unique case (idx)
      RegA0, RegA1, RegA2, RegA3: dut.u_regs.acc_par_q[idx[1:0]] = ~dut.u_regs.acc_par_q[idx[1:0]];
      RegT0, RegT1, RegT2, RegT3: dut.u_regs.t_par_q[idx[1:0]] = ~dut.u_regs.t_par_q[idx[1:0]];
      RegTrn0, RegTrn1:
      dut.u_regs.trn_par_q[idx==RegTrn1] = ~dut.u_regs.trn_par_q[idx==RegTrn1];
      RegSt0: dut.u_regs.st0_par_q[0] = ~dut.u_regs.st0_par_q[0];
      default: ;
    endcase
  endtask

  // Parity: a flipped stored bit faults a packet that reads the register in X,
  // unless the value comes from the X/W register. Offsets and condition
  // operands are checked by AD and R from the outputs of the unit.
  task automatic test_parity();
    reg_idx_e targets[7] = '{RegA0, RegA3, RegT1, RegT2, RegTrn0, RegTrn1, RegSt0};
    foreach (targets[which]) begin
      packet_t pkt;
      load_state();
      flip_stored_parity(targets[which]);
      rd_idx = targets[which];
      #1;
      check(rd_par_bad, $sformatf("parity of %s on the read port", targets[which].name()));
      check(r_par_bad == reg_mask_t'(1) << targets[which],
            $sformatf("parity of %s towards R", targets[which].name()));
      check(t_par_bad == (targets[which] == RegT1 ? 2'b10 : 2'b00),
            $sformatf("offset parity with %s failing", targets[which].name()));
      pkt = '0;
      pkt.valid = 1'b1;
      pkt.mov[0].valid = 1'b1;
      pkt.mov[0].dst = RegR2;
      pkt.mov[0].src_sel = SrcReg;
      pkt.mov[0].src = targets[which];
      pkt.regs.rd_x[targets[which]] = 1'b1;
      @(negedge clk);
      x_pkt = pkt;
      x_advance = 1'b1;
      @(posedge clk);
      #1;
      check(w_parity_fault, $sformatf("parity of %s detected", targets[which].name()));
      check(w_parity_reg == targets[which],
            $sformatf("parity of %s reported as %s", targets[which].name(), w_parity_reg.name()));
      compare_results("parity blocks the writes", 1);
      // A packet reading other registers does not fault
      @(negedge clk);
      pkt.regs.rd_x = '0;
      pkt.regs.rd_x[targets[which] == RegA0 ? RegA1 : RegA0] = 1'b1;
      x_pkt = pkt;
      @(posedge clk);
      #1;
      check(!w_parity_fault, "parity: unrelated register");
      // Condition operands are checked in R, so X leaves them alone
      @(negedge clk);
      pkt.regs.rd_x = '0;
      pkt.regs.rd_r[targets[which]] = 1'b1;
      x_pkt = pkt;
      @(posedge clk);
      #1;
      check(!w_parity_fault, "condition operand not checked again in X");
      check(r_par_bad[targets[which]], "parity of a condition operand towards R");
      // A packet with an earlier fault reports nothing and writes nothing
      @(negedge clk);
      pkt.fault = FaultIllegal;
      x_pkt = pkt;
      @(posedge clk);
      #1;
      check(!w_parity_fault, "earlier fault masks parity");
      compare_results("faulted packet writes nothing", 1);
      // A fresh write clears it
      @(negedge clk);
      x_pkt = '0;
      x_advance = 1'b0;
      w_commit = 1'b1;
      w_results = 1'b0;
      w_window = '0;
      w_window[0] = '{valid: 1'b1, idx: targets[which], value: 40'h0};
      @(posedge clk);
      #1;
      w_commit = 1'b0;
      w_results = 1'b0;
      w_window = '0;
      pkt.fault = FaultNone;
      pkt.regs.rd_r = '0;
      pkt.regs.rd_x[targets[which]] = 1'b1;
      @(negedge clk);
      x_pkt = pkt;
      x_advance = 1'b1;
      @(posedge clk);
      #1;
      check(!w_parity_fault, "parity cleared by a write");
      check(!rd_par_bad && r_par_bad == '0 && t_par_bad == '0, "parity outputs cleared by a write");
      @(negedge clk);
      x_advance = 1'b0;
      x_pkt = '0;
    end
    rd_idx = RegA0;
    // Bypassed value is not checked against the stale file
    begin
      packet_t writer;
      packet_t reader;
      load_state();
      flip_stored_parity(RegA1);
      writer = '0;
      writer.valid = 1'b1;
      writer.mov[0].valid = 1'b1;
      writer.mov[0].dst = RegA1;
      writer.mov[0].src_sel = SrcImm;
      writer.mov[0].k = 32'h1234;
      reader = '0;
      reader.valid = 1'b1;
      reader.mov[0].valid = 1'b1;
      reader.mov[0].dst = RegT0;
      reader.mov[0].src_sel = SrcReg;
      reader.mov[0].src = RegA1;
      reader.regs.rd_x[RegA1] = 1'b1;
      @(negedge clk);
      x_pkt = writer;
      x_advance = 1'b1;
      @(posedge clk);
      #1;
      check(!r_par_bad[RegA1], "bypassed register not flagged towards R");
      @(negedge clk);
      x_pkt = reader;
      @(posedge clk);
      #1;
      check(!w_parity_fault, "bypassed register not checked");
      check(w_writes[0].valid && w_writes[0].idx == RegT0 && w_writes[0].value == 40'h1234,
            "bypassed value used");
      @(negedge clk);
      x_advance = 1'b0;
      x_pkt = '0;
      w_commit = 1'b1;
      w_results = 1'b0;
      w_window = '0;
      w_window[0] = '{valid: 1'b1, idx: RegA1, value: 40'h1234};
      @(posedge clk);
      #1;
      w_commit = 1'b0;
      w_results = 1'b0;
      w_window = '0;
    end
  endtask

  // Flush drops the X/W register from the bypass
  task automatic test_flush();
    packet_t writer;
    load_state();
    writer = '0;
    writer.valid = 1'b1;
    writer.mov[0].valid = 1'b1;
    writer.mov[0].dst = RegA2;
    writer.mov[0].src_sel = SrcImm;
    writer.mov[0].k = 32'h5A5A;
    @(negedge clk);
    x_pkt = writer;
    x_advance = 1'b1;
    @(posedge clk);
    #1;
    check(acc_r[2] == 40'h5A5A, "flush: bypass before");
    @(negedge clk);
    x_advance = 1'b0;
    x_pkt = '0;
    flush = 1'b1;
    @(posedge clk);
    #1;
    flush = 1'b0;
    check(acc_r[2] == ref_acc[2], "flush: bypass dropped");
    check(w_writes == '0, "flush: X/W cleared");
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    passed = 0;
    failed = 0;
    x_pkt = '0;
    x_advance = 1'b0;
    w_commit = 1'b0;
    w_results = 1'b0;
    w_window = '0;
    flush = 1'b0;
    rd_idx = RegA0;
    randomize_inputs();
    for (int index = 0; index < 4; index++) begin
      ref_acc[index] = '0;
      ref_t[index] = '0;
    end
    ref_trn[0] = '0;
    ref_trn[1] = '0;
    ref_st0 = '0;
    snapshot_committed();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    test_mac_corners();
    test_shift_counts();
    test_exp_norm();
    test_alu_functions();
    test_parity();
    test_flush();
    test_random_stream();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_du failed");
    end
    $finish;
  end

endmodule
