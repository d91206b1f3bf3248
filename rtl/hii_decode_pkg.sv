// Per-instruction decode results and field decoders of the decode stage.
package hii_decode_pkg;

  import hii_pkg::*;

  // ---------------------------------------------------------------------------
  // INSTRUCTION SUMMARY
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    TargetNone  = 2'd0,
    TargetRel   = 2'd1,  // packet pc + signed offset
    TargetAbs   = 2'd2,  // 24-bit address
    TargetBlock = 2'd3   // packet pc + packet length + unsigned offset
  } target_kind_e;

  // What pairing and merging need to know of one instruction
  typedef struct packed {
    logic         illegal;
    logic         privileged;     // supervisor only
    logic         pairable;
    logic         second_ok;      // may be the second instruction of a pair
    logic [1:0]   mac_lanes;
    logic         alu;
    logic         shift;
    logic         au;             // X-stage AU op or memory bit operation
    logic         ad;             // address-stage AU op
    logic [1:0]   reads;          // data reads (ports C and D)
    logic         coef;           // coefficient read (port B)
    logic [1:0]   writes;         // data writes (ports E and F)
    logic         port_c;         // the data unit takes its memory word from port C
    logic [7:0]   flags;          // st0 bits written
    reg_mask_t    dst;            // registers written anywhere, st0 left out
    logic [1:0]   ptr_reads;      // ptr_rd entries used, from index 0
    target_kind_e target_kind;
    pc_t          target_offset;
    logic         branch;         // may carry a taken BTB mark on its last byte
  } insn_info_t;

  // Decoded memory operand with the registers its address uses and steps
  typedef struct packed {
    memop_t    op;
    logic      legal;
    reg_mask_t rd_ad;
    reg_mask_t wr_ad;
  } operand_t;

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  function automatic reg_mask_t reg_bit(logic [RegIdxWidth-1:0] idx);
    return reg_mask_t'(1) << idx;
  endfunction

  function automatic logic reg_exists(logic [RegIdxWidth-1:0] idx);
    return idx <= RegRptc || (idx >= RegBsa0 && idx <= RegBsac);
  endfunction

  // Registers wider than 16 bits move as 32-bit pairs
  function automatic logic reg_wide(logic [RegIdxWidth-1:0] idx);
    return idx <= RegA3 || idx == RegReta || (idx >= RegRsa0 && idx <= RegRea1) || idx == RegVbr;
  endfunction

  function automatic logic reg_is_ptr(logic [RegIdxWidth-1:0] idx);
    return idx >= RegR0 && idx <= RegSsp;
  endfunction

  function automatic logic [3:0] reg_ptr(logic [RegIdxWidth-1:0] idx);
    return 4'(idx - RegR0);
  endfunction

  // Writes that every younger packet must wait for
  function automatic logic reg_write_serializes(logic [RegIdxWidth-1:0] idx);
    return idx == RegSsp || idx == RegSt1 || idx == RegSt2 || (idx >= RegReta && idx <= RegRea1)
        || idx == RegVbr;
  endfunction

  // Reads of state that D changes speculatively
  function automatic logic reg_read_serializes(logic [RegIdxWidth-1:0] idx);
    return (idx >= RegReta && idx <= RegRea1) || idx == RegRptc;
  endfunction

  function automatic logic reg_write_privileged(logic [RegIdxWidth-1:0] idx);
    return idx == RegSsp || idx == RegVbr;
  endfunction

  // AU register number to register index
  function automatic logic [RegIdxWidth-1:0] au_reg(logic [3:0] number);
    logic [RegIdxWidth-1:0] idx;
    if (number < 4'd8) begin
      idx = RegR0 + RegIdxWidth'(number);
    end else if (number < AuC) begin
      idx = RegT0 + RegIdxWidth'(number[1:0]);
    end else if (number == AuC) begin
      idx = RegC;
    end else begin
      idx = RegSp;
    end
    return idx;
  endfunction

  function automatic logic au_reg_exists(logic [3:0] number);
    return number <= AuSp;
  endfunction

  function automatic logic au_reg_is_ptr(logic [3:0] number);
    return number < 4'd8 || number == AuC || number == AuSp;
  endfunction

  // AU ops whose result does not depend on the old destination
  function automatic logic au_reads_dst(au_fn_e fn);
    return fn != AuMov && fn != AuNeg;
  endfunction

  // ---------------------------------------------------------------------------
  // OPCODE CLASSES
  // ---------------------------------------------------------------------------
  function automatic logic opcode_pairable(logic [6:0] opcode);
    logic pairable;
    unique case (opcode) inside
      7'h00, [7'h08 : 7'h0C], 7'h0F, [7'h10 : 7'h1F], 7'h22, 7'h23: pairable = 1'b1;
      [7'h28 : 7'h33], [7'h36 : 7'h38], 7'h3C, [7'h40 : 7'h48]: pairable = 1'b1;
      default: pairable = 1'b0;
    endcase
    return pairable;
  endfunction

  // ---------------------------------------------------------------------------
  // MEMORY OPERANDS
  // ---------------------------------------------------------------------------
  function automatic reg_mask_t circular_regs(logic [3:0] ptr);
    reg_mask_t regs;
    regs = reg_bit(RegSt2);
    if (ptr == PtrIdxC) begin
      regs |= reg_bit(RegBkc) | reg_bit(RegBsac);
    end else begin
      regs |= reg_bit(RegBk0 + RegIdxWidth'(ptr[2:0])) | reg_bit(RegBsa0 + RegIdxWidth'(ptr[2:0]));
    end
    return regs;
  endfunction

  // Smem or Lmem byte mode[3:0] ptr[2:0] pct; long forms carry k
  function automatic operand_t smem_operand(logic [7:0] field, logic long_form, word_t k,
                                            logic wide);
    operand_t operand;
    logic [3:0] mode;
    logic [2:0] ptr;
    logic pct;
    logic steps;
    logic [RegIdxWidth-1:0] ptr_idx;

    mode = field[7:4];
    ptr = field[3:1];
    pct = field[0];
    ptr_idx = RegR0 + RegIdxWidth'(ptr);
    steps = (mode >= 4'd1 && mode <= 4'd7) || mode == 4'd9 || mode == 4'd10;

    operand = '0;
    operand.op.valid = 1'b1;
    operand.op.wide = wide;
    operand.op.ptr = ptr_sel_e'({1'b0, ptr});
    operand.op.mode = addr_mode_e'(mode);
    operand.op.circ = pct && steps && mode != 4'd7;
    operand.op.step = steps;
    operand.op.k = long_form ? k : '0;

    if (long_form) begin
      operand.legal = mode >= 4'd8 && mode <= 4'd12 && (mode <= 4'd10 || (ptr == '0 && !pct));
    end else begin
      operand.legal = mode <= 4'd7;
    end

    if (mode == 4'd11) begin
      operand.op.ptr  = PtrAbs;
      operand.op.mode = AmAbs;
    end else if (mode == 4'd12) begin
      operand.op.ptr  = PtrSp;
      operand.op.mode = AmOffset;
      operand.rd_ad   = reg_bit(RegSp);
    end else begin
      operand.rd_ad = reg_bit(ptr_idx);
    end

    if (mode == 4'd3 || mode == 4'd4 || mode == 4'd7) begin
      operand.rd_ad |= reg_bit(RegT0);
    end
    if (mode == 4'd5 || mode == 4'd6) begin
      operand.rd_ad |= reg_bit(RegT1);
    end
    if (steps && mode != 4'd7) begin
      operand.rd_ad |= circular_regs({1'b0, ptr});
    end
    if (steps) begin
      operand.wr_ad = reg_bit(ptr_idx);
    end
    return operand;
  endfunction

  // Xmem or Ymem: mode[2:0] ptr[2:0] pct, modes 0 to 6
  function automatic operand_t xmem_operand(logic [6:0] field);
    operand_t operand;
    operand = smem_operand({1'b0, field}, 1'b0, '0, 1'b0);
    operand.legal = field[6:4] != 3'd7;
    return operand;
  endfunction

  // Cmem: pct mode[1:0] through c
  function automatic operand_t cmem_operand(logic [2:0] field);
    operand_t operand;
    operand = '0;
    operand.legal = 1'b1;
    operand.op.valid = 1'b1;
    operand.op.ptr = PtrC;
    operand.op.mode = addr_mode_e'({2'b00, field[1:0]});
    operand.op.step = field[1:0] != 2'd0;
    operand.op.circ = field[2] && operand.op.step;
    operand.rd_ad = reg_bit(RegC);
    if (field[1:0] == 2'd3) begin
      operand.rd_ad |= reg_bit(RegT0);
    end
    if (operand.op.step) begin
      operand.rd_ad |= circular_regs(PtrIdxC);
      operand.wr_ad = reg_bit(RegC);
    end
    return operand;
  endfunction

  // ---------------------------------------------------------------------------
  // DATA UNIT FLAGS
  // ---------------------------------------------------------------------------
  function automatic logic [7:0] ov_flag(logic [1:0] acc);
    return 8'(1) << (St0Ov0 + 32'(acc));
  endfunction

  function automatic logic [7:0] tc_flag(logic tc);
    return tc ? 8'(1) << St0Tc2 : 8'(1) << St0Tc1;
  endfunction

  function automatic logic alu_is_compare(alu_fn_e fn);
    return fn == AluCmpEq || fn == AluCmpLt || fn == AluCmpLe;
  endfunction

  function automatic logic alu_reads_dst(alu_fn_e fn);
    return fn <= AluMax || alu_is_compare(fn);
  endfunction

  function automatic logic [7:0] alu_flags(alu_fn_e fn, logic [1:0] acc);
    logic [7:0] flags;
    unique case (fn)
      AluAdd, AluSub: flags = ov_flag(acc) | 8'(1) << St0Carry;
      AluNeg, AluAbs, AluRnd, AluSat: flags = ov_flag(acc);
      AluCmpEq, AluCmpLt, AluCmpLe: flags = tc_flag(1'b0);
      default: flags = '0;
    endcase
    return flags;
  endfunction

endpackage
