// Decode of one instruction from its bytes, with memory ports counted from C and E.
`include "hii_assert.svh"

module hii_decode_insn
  import hii_pkg::*;
  import hii_decode_pkg::*;
(
    input  logic                       [MaxPacketBytes-1:0][7:0] code_i,  // byte 0 first
    output packet_t                                              op_o,
    output hii_decode_pkg::insn_info_t                           info_o
);

  localparam logic [5:0] BitLast = 6'd39;

  // ---------------------------------------------------------------------------
  // FIELDS
  // ---------------------------------------------------------------------------
  logic [6:0] opcode;
  logic [6:0] base;  // short-form opcode of a long form
  logic long_form;
  logic wide_form;
  logic [7:0] byte1;
  logic [7:0] byte2;
  logic [7:0] byte3;
  word_t k16_12;
  word_t k16_23;
  word_t k16_34;
  word_t k16_45;

  assign opcode = code_i[0][6:0];
  assign byte1 = code_i[1];
  assign byte2 = code_i[2];
  assign byte3 = code_i[3];
  assign k16_12 = {code_i[2], code_i[1]};
  assign k16_23 = {code_i[3], code_i[2]};
  assign k16_34 = {code_i[4], code_i[3]};
  assign k16_45 = {code_i[5], code_i[4]};

  assign long_form = opcode >= OpLdX && opcode <= OpBitMX;

  always_comb begin
    unique case (opcode)
      OpLdX: base = OpLd;
      OpStX: base = OpSt;
      OpSthX: base = OpSth;
      OpLdlX: base = OpLdl;
      OpStlX: base = OpStl;
      OpAluMX: base = OpAluM;
      OpAlu2MX: base = OpAlu2M;
      OpMacMX: base = OpMacM;
      OpBitMX: base = OpBitM;
      default: base = opcode;
    endcase
  end

  assign wide_form = base == OpLdl || base == OpStl || base == OpAlu2M;

  // ---------------------------------------------------------------------------
  // MEMORY OPERANDS
  // ---------------------------------------------------------------------------
  hii_decode_pkg::operand_t smem;  // Smem or Lmem in byte 2
  hii_decode_pkg::operand_t smem_store;  // Smem of st #k16 in byte 1
  hii_decode_pkg::operand_t xmem;
  hii_decode_pkg::operand_t ymem;
  hii_decode_pkg::operand_t cmem;
  logic dual_same_ptr;  // both dual operands step one pointer

  assign smem = smem_operand(byte2, long_form, k16_34, wide_form);
  assign smem_store = smem_operand(byte1, opcode == OpStKX, k16_23, 1'b0);
  assign xmem = xmem_operand(opcode == OpMovMm ? byte1[7:1] : byte2[7:1]);
  assign ymem = xmem_operand(opcode == OpMovMm ? byte2[7:1] : byte3[7:1]);
  assign cmem = cmem_operand(byte1[2:0]);
  assign dual_same_ptr = xmem.op.step && ymem.op.step && xmem.op.ptr == ymem.op.ptr;

  // every Cmem value is legal
  logic unused_cmem;
  assign unused_cmem = cmem.legal;

  // ---------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------
  packet_t op;
  hii_decode_pkg::insn_info_t info;
  logic legal;
  logic serialize;
  reg_mask_t rd_ad;
  reg_mask_t rd_x;
  reg_mask_t wr_ad;
  reg_mask_t wr_w;
  logic [1:0] src_valid;  // register sources that may be pointers
  logic [1:0][RegIdxWidth-1:0] src_reg;
  logic dst_valid;  // register destination of a move, load or AU op
  logic [RegIdxWidth-1:0] dst_reg;
  logic [1:0] acc_d;
  logic [1:0] acc_s;
  logic [3:0] au_d;
  logic [3:0] au_s;

  assign acc_d = byte1[1:0];
  assign acc_s = byte1[3:2];
  assign au_d  = byte1[3:0];
  assign au_s  = byte2[7:4];

  always_comb begin
    op = '0;
    info = '0;
    legal = 1'b1;
    serialize = 1'b0;
    rd_ad = '0;
    rd_x = '0;
    wr_ad = '0;
    wr_w = '0;
    src_valid = '0;
    src_reg = '0;
    dst_valid = 1'b0;
    dst_reg = '0;

    info.pairable = opcode_pairable(opcode);
    info.second_ok = info.pairable && opcode != OpRpt && opcode != OpRptb;

    unique case (base) inside
      OpNop: ;
      OpRet, OpReti, OpIdle, OpTrap, OpIsync, OpEi, OpDi, OpRpt, OpRptb, OpRptbl, OpB, OpBl, OpBcc,
          OpCall, OpCalll, OpCcall:
      ;

      // ACCUMULATOR ALU
      OpAluR: begin
        op.alu.valid = 1'b1;
        op.alu.mode = AluModeFull;
        op.alu.fn = alu_fn_e'(byte1[7:4]);
        op.alu.dst = acc_d;
        op.alu.src_sel = SrcReg;
        op.alu.src = acc_s;
        info.alu = 1'b1;
        info.flags = alu_flags(op.alu.fn, acc_d);
        rd_x = reg_bit(6'(acc_s));
        if (alu_reads_dst(op.alu.fn)) rd_x |= reg_bit(6'(acc_d));
        if (!alu_is_compare(op.alu.fn)) wr_w = reg_bit(6'(acc_d));
      end
      OpAlu2R: begin
        legal = byte1[1:0] == '0;
        op.alu.valid = 1'b1;
        op.alu.mode = AluModeDual;
        op.alu.fn = alu_fn_e'({2'b00, byte1[7:6]});
        op.alu.dst = byte1[3:2];
        op.alu.src_sel = SrcReg;
        op.alu.src = byte1[5:4];
        info.alu = 1'b1;
        info.flags = ov_flag(byte1[3:2]);
        rd_x = reg_bit(6'(byte1[5:4])) | reg_bit(6'(byte1[3:2]));
        wr_w = reg_bit(6'(byte1[3:2]));
      end
      OpCmpsel: begin
        legal = byte1[0] == 1'b0;
        op.alu.valid = 1'b1;
        op.alu.mode = AluModeCmpsel;
        op.alu.src_sel = SrcReg;
        op.alu.src = byte1[7:6];
        op.alu.dst = byte1[5:4];
        op.alu.t = byte1[3:2];
        op.alu.trn = byte1[1];
        info.alu = 1'b1;
        info.flags = ov_flag(byte1[5:4]);
        rd_x = reg_bit(6'(byte1[7:6])) | reg_bit(RegT0 + 6'(byte1[3:2])) |
            reg_bit(RegTrn0 + 6'(byte1[1]));
        wr_w = reg_bit(6'(byte1[5:4])) | reg_bit(RegTrn0 + 6'(byte1[1]));
      end

      // SHIFTER
      OpShiftT, OpShiftK: begin
        legal = byte1[7:6] != 2'd3;
        op.shift.valid = 1'b1;
        op.shift.op = ShOpShift;
        op.shift.kind = shift_kind_e'(byte1[7:6]);
        op.shift.src = byte1[5:4];
        op.shift.dst = byte1[3:2];
        info.shift = 1'b1;
        rd_x = reg_bit(6'(byte1[5:4]));
        wr_w = reg_bit(6'(byte1[3:2]));
        if (op.shift.kind == ShiftArith) info.flags = ov_flag(byte1[3:2]);
        if (opcode == OpShiftT) begin
          op.shift.t = byte1[1:0];
          rd_x |= reg_bit(RegT0 + 6'(byte1[1:0]));
        end else begin
          legal = legal && byte1[1:0] == '0 && byte2[1:0] == '0;
          op.shift.cnt_imm = 1'b1;
          op.shift.cnt = byte2[7:2];
        end
      end
      OpNormExp: begin
        legal = byte1[0] == 1'b0;
        op.shift.valid = 1'b1;
        op.shift.op = byte1[7] ? ShOpNorm : ShOpExp;
        op.shift.src = byte1[6:5];
        op.shift.t = byte1[2:1];
        info.shift = 1'b1;
        rd_x = reg_bit(6'(byte1[6:5]));
        wr_w = reg_bit(RegT0 + 6'(byte1[2:1]));
        if (byte1[7]) begin
          op.shift.dst = byte1[4:3];
          wr_w |= reg_bit(6'(byte1[4:3]));
        end
      end

      // STACK
      OpPush: begin
        legal = byte1[7:6] == '0;
        op.wr_e.valid = 1'b1;
        op.wr_e.wide = reg_wide(byte1[5:0]);
        op.wr_e.ptr = PtrSp;
        op.wr_e.mode = AmPush;
        op.wr_e.step = 1'b1;
        op.st_e.sel = StReg;
        op.st_e.src = reg_idx_e'(byte1[5:0]);
        info.writes = 2'd1;
        rd_ad = reg_bit(RegSp);
        wr_ad = reg_bit(RegSp);
        src_valid[0] = 1'b1;
        src_reg[0] = byte1[5:0];
      end
      OpPop: begin
        legal = byte1[7:6] == '0;
        op.rd_c.valid = 1'b1;
        op.rd_c.wide = reg_wide(byte1[5:0]);
        op.rd_c.ptr = PtrSp;
        op.rd_c.mode = AmPop;
        op.rd_c.step = 1'b1;
        op.mov[0].valid = 1'b1;
        op.mov[0].dst = reg_idx_e'(byte1[5:0]);
        op.mov[0].src_sel = SrcMemC;
        op.mov[0].wide = op.rd_c.wide;
        info.reads = 2'd1;
        rd_ad = reg_bit(RegSp);
        wr_ad = reg_bit(RegSp);
        dst_valid = 1'b1;
        dst_reg = byte1[5:0];
      end

      // LOADS AND STORES
      OpLd, OpLdl: begin
        legal = smem.legal && byte1[6] == 1'b0 && (base == OpLd || byte1[7] == 1'b0);
        if (byte1[7]) legal = legal && byte1[5:0] <= RegA3;
        op.rd_c = smem.op;
        op.mov[0].valid = 1'b1;
        op.mov[0].dst = reg_idx_e'(byte1[5:0]);
        op.mov[0].src_sel = SrcMemC;
        op.mov[0].hi = byte1[7];
        op.mov[0].wide = wide_form;
        info.reads = 2'd1;
        rd_ad = smem.rd_ad;
        wr_ad = smem.wr_ad;
        dst_valid = 1'b1;
        dst_reg = byte1[5:0];
      end
      OpSt, OpStl: begin
        legal = smem.legal && byte1[7:6] == '0;
        op.wr_e = smem.op;
        op.st_e.sel = StReg;
        op.st_e.src = reg_idx_e'(byte1[5:0]);
        info.writes = 2'd1;
        rd_ad = smem.rd_ad;
        wr_ad = smem.wr_ad;
        src_valid[0] = 1'b1;
        src_reg[0] = byte1[5:0];
      end
      OpSth: begin
        legal = smem.legal;
        op.wr_e = smem.op;
        op.st_e.sel = StHigh;
        op.st_e.src = reg_idx_e'(6'(byte1[7:6]));
        op.shift.valid = 1'b1;
        op.shift.op = ShOpStore;
        op.shift.src = byte1[7:6];
        op.shift.cnt_imm = 1'b1;
        op.shift.cnt = {byte1[4], byte1[4:0]};
        op.shift.rnd = byte1[5];
        info.shift = 1'b1;
        info.writes = 2'd1;
        rd_ad = smem.rd_ad;
        wr_ad = smem.wr_ad;
        rd_x = reg_bit(6'(byte1[7:6]));
      end
      OpStK, OpStKX: begin
        legal = smem_store.legal;
        op.wr_e = smem_store.op;
        op.st_e.sel = StImm;
        op.st_k = opcode == OpStK ? k16_23 : k16_45;
        info.writes = 2'd1;
        rd_ad = smem_store.rd_ad;
        wr_ad = smem_store.wr_ad;
      end
      OpLdK, OpLdlK: begin
        legal = byte1[7:6] == '0;
        op.mov[0].valid = 1'b1;
        op.mov[0].dst = reg_idx_e'(byte1[5:0]);
        op.mov[0].src_sel = SrcImm;
        op.mov[0].wide = opcode == OpLdlK;
        op.mov[0].k = opcode == OpLdK ? {16'h0000, k16_23} : {k16_45, k16_23};
        dst_valid = 1'b1;
        dst_reg = byte1[5:0];
      end
      OpMovR: begin
        legal = byte1[7:6] == '0 && byte2[7:6] == '0;
        op.mov[0].valid = 1'b1;
        op.mov[0].dst = reg_idx_e'(byte2[5:0]);
        op.mov[0].src_sel = SrcReg;
        op.mov[0].src = reg_idx_e'(byte1[5:0]);
        op.mov[0].wide = reg_wide(byte1[5:0]);
        src_valid[0] = 1'b1;
        src_reg[0] = byte1[5:0];
        dst_valid = 1'b1;
        dst_reg = byte2[5:0];
      end
      OpMovMm: begin
        legal = xmem.legal && ymem.legal && byte1[0] == 1'b0 && byte2[0] == 1'b0 && !dual_same_ptr;
        op.rd_c = xmem.op;
        op.wr_e = ymem.op;
        op.st_e.sel = StMemC;
        info.reads = 2'd1;
        info.writes = 2'd1;
        info.port_c = 1'b1;
        rd_ad = xmem.rd_ad | ymem.rd_ad;
        wr_ad = xmem.wr_ad | ymem.wr_ad;
      end

      // ALU WITH MEMORY OR CONSTANT
      OpAluM, OpAluK: begin
        legal = byte1[0] == 1'b0 && (opcode == OpAluK || smem.legal);
        op.alu.valid = 1'b1;
        op.alu.mode = AluModeFull;
        op.alu.fn = alu_fn_e'(byte1[7:4]);
        op.alu.dst = byte1[3:2];
        op.alu.hi = byte1[1];
        info.alu = 1'b1;
        info.flags = alu_flags(op.alu.fn, byte1[3:2]);
        if (alu_reads_dst(op.alu.fn)) rd_x = reg_bit(6'(byte1[3:2]));
        if (!alu_is_compare(op.alu.fn)) wr_w = reg_bit(6'(byte1[3:2]));
        if (opcode == OpAluK) begin
          op.alu.src_sel = SrcImm;
          op.st_k = k16_23;
        end else begin
          op.alu.src_sel = SrcMemC;
          op.rd_c = smem.op;
          info.reads = 2'd1;
          rd_ad = smem.rd_ad;
          wr_ad = smem.wr_ad;
        end
      end
      OpAlu2M: begin
        legal = smem.legal && byte1[3:0] == '0;
        op.alu.valid = 1'b1;
        op.alu.mode = AluModeDual;
        op.alu.fn = alu_fn_e'({2'b00, byte1[7:6]});
        op.alu.dst = byte1[5:4];
        op.alu.src_sel = SrcMemC;
        op.alu.wide = 1'b1;
        op.rd_c = smem.op;
        info.alu = 1'b1;
        info.reads = 2'd1;
        info.flags = ov_flag(byte1[5:4]);
        rd_ad = smem.rd_ad;
        wr_ad = smem.wr_ad;
        rd_x = reg_bit(6'(byte1[5:4]));
        wr_w = reg_bit(6'(byte1[5:4]));
      end

      // SINGLE MAC
      OpMacM, OpMacR, OpMacC: begin
        legal = byte1[7:6] != 2'd3;
        op.mac[0].valid = 1'b1;
        op.mac[0].kind = mac_kind_e'(byte1[7:6]);
        op.mac[0].rnd = byte1[5];
        info.mac_lanes = 2'd1;
        if (base == OpMacC) begin
          legal = legal && xmem.legal && byte2[0] == 1'b0;
          op.mac[0].dst = byte1[4:3];
          op.mac[0].x_sel = SrcMemC;
          op.mac[0].y_sel = SrcMemB;
          op.rd_c = xmem.op;
          op.rd_b = cmem.op;
          info.reads = 2'd1;
          info.coef = 1'b1;
          rd_ad = xmem.rd_ad | cmem.rd_ad;
          wr_ad = xmem.wr_ad | cmem.wr_ad;
        end else begin
          legal = legal && byte1[0] == 1'b0;
          op.mac[0].dst = byte1[2:1];
          op.mac[0].y_sel = SrcReg;
          op.mac[0].y_t = byte1[4:3];
          rd_x = reg_bit(RegT0 + 6'(byte1[4:3]));
          if (base == OpMacM) begin
            legal = legal && smem.legal;
            op.mac[0].x_sel = SrcMemC;
            op.rd_c = smem.op;
            info.reads = 2'd1;
            rd_ad = smem.rd_ad;
            wr_ad = smem.wr_ad;
          end else begin
            // tX in byte 1 and tY in byte 2
            legal = legal && byte2[5:0] == '0;
            op.mac[0].x_sel = SrcReg;
            op.mac[0].x_t = byte1[4:3];
            op.mac[0].y_t = byte2[7:6];
            rd_x |= reg_bit(RegT0 + 6'(byte2[7:6]));
          end
        end
        if (op.mac[0].kind != MacMpy) rd_x |= reg_bit(6'(op.mac[0].dst));
        wr_w = reg_bit(6'(op.mac[0].dst));
        info.flags = ov_flag(op.mac[0].dst);
      end

      // DUAL MAC
      OpMac2, OpMas2, OpMpy2: begin
        legal = xmem.legal && ymem.legal && byte2[0] == 1'b0 && byte3[0] == 1'b0
            && byte1[6:5] != byte1[4:3] && !dual_same_ptr;
        for (int lane = 0; lane < 2; lane++) begin
          op.mac[lane].valid = 1'b1;
          op.mac[lane].kind  = opcode == OpMac2 ? MacMac : opcode == OpMas2 ? MacMas : MacMpy;
          op.mac[lane].rnd   = byte1[7];
          op.mac[lane].y_sel = SrcMemB;
        end
        op.mac[0].dst = byte1[6:5];
        op.mac[0].x_sel = SrcMemC;
        op.mac[1].dst = byte1[4:3];
        op.mac[1].x_sel = SrcMemD;
        op.rd_c = xmem.op;
        op.rd_d = ymem.op;
        op.rd_b = cmem.op;
        info.mac_lanes = 2'd2;
        info.reads = 2'd2;
        info.coef = 1'b1;
        info.flags = ov_flag(byte1[6:5]) | ov_flag(byte1[4:3]);
        rd_ad = xmem.rd_ad | ymem.rd_ad | cmem.rd_ad;
        wr_ad = xmem.wr_ad | ymem.wr_ad | cmem.wr_ad;
        wr_w = reg_bit(6'(byte1[6:5])) | reg_bit(6'(byte1[4:3]));
        if (opcode != OpMpy2) rd_x = wr_w;
      end

      // BIT OPERATIONS
      OpBitM: begin
        legal = smem.legal && byte1[4] == 1'b0;
        op.bitop.valid = 1'b1;
        op.bitop.kind = bit_kind_e'(byte1[7:6]);
        op.bitop.tc = byte1[5];
        op.bitop.k = byte1[3:0];
        op.rd_c = smem.op;
        info.au = 1'b1;
        info.reads = 2'd1;
        info.port_c = 1'b1;
        info.flags = tc_flag(byte1[5]);
        rd_ad = smem.rd_ad;
        wr_ad = smem.wr_ad;
        // the write-back repeats the operand without its step, so it lands on the word read
        if (op.bitop.kind != BitTest) begin
          op.wr_e = smem.op;
          op.wr_e.step = 1'b0;
          op.wr_e_is_rd_c = 1'b1;
          op.st_e.sel = StBit;
          info.writes = 2'd1;
        end
      end
      OpBtstR: begin
        legal = byte1[4:0] == '0 && byte2[1:0] == '0 && byte2[7:2] <= BitLast;
        op.alu.valid = 1'b1;
        op.alu.mode = AluModeBtst;
        op.alu.src_sel = SrcReg;
        op.alu.src = byte1[7:6];
        op.alu.dst = byte1[7:6];
        op.alu.tc = byte1[5];
        op.alu.bit_k = byte2[7:2];
        info.alu = 1'b1;
        info.flags = tc_flag(byte1[5]);
        rd_x = reg_bit(6'(byte1[7:6]));
      end

      // AU OPS
      OpAuR, OpAuK: begin
        legal = byte1[7:4] <= AuNeg && au_reg_exists(au_d);
        op.au.valid = 1'b1;
        op.au.fn = au_fn_e'(byte1[7:4]);
        op.au.dst = au_d;
        info.au = 1'b1;
        src_valid[0] = au_reads_dst(op.au.fn);
        src_reg[0] = au_reg(au_d);
        dst_valid = 1'b1;
        dst_reg = au_reg(au_d);
        if (opcode == OpAuR) begin
          legal = legal && au_reg_exists(au_s) && byte2[3:0] == '0;
          op.au.src = au_s;
          src_valid[1] = 1'b1;
          src_reg[1] = au_reg(au_s);
        end else begin
          op.au.src_imm = 1'b1;
          op.au.k = k16_23;
        end
      end
      OpAdR, OpAdK: begin
        legal = byte1[7:4] <= AuNeg && au_reg_is_ptr(au_d);
        op.adop.valid = 1'b1;
        op.adop.fn = au_fn_e'(byte1[7:4]);
        op.adop.dst = au_d;
        info.ad = 1'b1;
        wr_ad = reg_bit(au_reg(au_d));
        if (au_reads_dst(op.adop.fn)) rd_ad = reg_bit(au_reg(au_d));
        if (opcode == OpAdR) begin
          // AD reads only the pointer file and the offset registers t0 and t1
          legal = legal && (au_reg_is_ptr(au_s) || au_s == 4'd8 || au_s == 4'd9) &&
              byte2[3:0] == '0;
          op.adop.src = au_s;
          rd_ad |= reg_bit(au_reg(au_s));
        end else begin
          op.adop.src_imm = 1'b1;
          op.adop.k = k16_23;
        end
      end
      [OpLda0 : OpLda0 + 7'd7]: begin
        op.adop.valid = 1'b1;
        op.adop.fn = AuMov;
        op.adop.dst = {1'b0, opcode[2:0]};
        op.adop.src_imm = 1'b1;
        op.adop.k = k16_12;
        info.ad = 1'b1;
        wr_ad = reg_bit(RegR0 + 6'(opcode[2:0]));
      end

      default: legal = 1'b0;
    endcase

    // REGISTER SOURCES
    for (int index = 0; index < 2; index++) begin
      if (src_valid[index]) begin
        if (!reg_exists(src_reg[index])) legal = 1'b0;
        if (reg_read_serializes(src_reg[index])) serialize = 1'b1;
        if (reg_is_ptr(src_reg[index])) begin
          // a pointer is read in AD and its value carried with the packet
          rd_ad |= reg_bit(src_reg[index]);
          op.ptr_rd[info.ptr_reads].valid = 1'b1;
          op.ptr_rd[info.ptr_reads].ptr = reg_ptr(src_reg[index]);
          info.ptr_reads = info.ptr_reads + 2'd1;
        end else begin
          rd_x |= reg_bit(src_reg[index]);
        end
      end
    end

    // REGISTER DESTINATION
    if (dst_valid) begin
      if (!reg_exists(dst_reg) || dst_reg == RegRptc) legal = 1'b0;
      if (reg_write_serializes(dst_reg)) serialize = 1'b1;
      if (reg_write_privileged(dst_reg)) info.privileged = 1'b1;
      if (dst_reg == RegSt0) info.flags = St0WriteMask[7:0];
      wr_w |= reg_bit(dst_reg);
    end

    if (info.flags != '0) wr_w |= reg_bit(RegSt0);

    info.illegal = !legal;
    info.dst = (wr_ad | wr_w) & ~reg_bit(RegSt0);
    op.regs.rd_ad = rd_ad;
    op.regs.rd_x = rd_x;
    op.regs.wr_ad = wr_ad;
    op.regs.wr_w = wr_w;
    op.regs.serialize = serialize;
  end

  // ---------------------------------------------------------------------------
  // PROGRAM FLOW
  // ---------------------------------------------------------------------------
  // Flow opcodes leave every field above zero, so the two halves merge by OR
  logic flow;
  packet_t flow_op;
  hii_decode_pkg::insn_info_t flow_info;

  hii_decode_flow u_flow (
      .code_i(code_i),
      .flow_o(flow),
      .op_o  (flow_op),
      .info_o(flow_info)
  );

  assign op_o   = op | flow_op;
  assign info_o = info | flow_info;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  `HII_ASSERT_COMB(OneDataWrite_A, info.writes <= 2'd1)
  `HII_ASSERT_COMB(FlowLeavesDataDecode_A, !flow || (op == '0 && !info.illegal))
  `HII_ASSERT_COMB(SecondHasNoFlow_A, !info.second_ok || flow_info.target_kind == TargetNone)

endmodule
