// Decode of the program-flow instructions: branches, calls, returns, repeats and control.
`include "hii_assert.svh"

module hii_decode_flow
  import hii_pkg::*;
  import hii_decode_pkg::*;
(
    input  logic                       [MaxPacketBytes-1:0][7:0] code_i,  // byte 0 first
    output logic                                                 flow_o,  // a flow opcode
    output packet_t                                              op_o,
    output hii_decode_pkg::insn_info_t                           info_o
);

  localparam word_t CallFrameLow = 16'hFFFC;  // reta pair at (sp & ~1) - 4
  localparam word_t CallFrameHigh = 16'hFFFE;  // {st1, cfct} pair above it
  localparam word_t ReturnStep = 16'd4;
  localparam word_t ReturnHigh = 16'd2;
  localparam logic [3:0] TrapSlot = 4'd11;

  // ---------------------------------------------------------------------------
  // FIELDS
  // ---------------------------------------------------------------------------
  logic [6:0] opcode;
  logic [7:0] byte1;
  logic [7:0] byte2;
  logic [7:0] byte3;
  word_t k16_12;
  word_t k16_23;
  word_t k16_34;
  logic [4:0] cond_operand;
  logic [2:0] cond_test;
  logic [RegIdxWidth-1:0] cond_reg;  // t or r register tested

  assign opcode = code_i[0][6:0];
  assign byte1  = code_i[1];
  assign byte2  = code_i[2];
  assign byte3  = code_i[3];
  assign k16_12 = {code_i[2], code_i[1]};
  assign k16_23 = {code_i[3], code_i[2]};
  assign k16_34 = {code_i[4], code_i[3]};
  // no flow instruction is six bytes long
  logic unused_code;
  assign unused_code = ^code_i[5];

  assign cond_operand = byte1[7:3];
  assign cond_test = byte1[2:0];
  assign cond_reg = cond_operand < 5'd8 ? RegT0 + 6'(cond_operand[1:0])
                                        : RegR0 + 6'(cond_operand[2:0]);

  // ---------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------
  logic flow;
  packet_t op;
  hii_decode_pkg::insn_info_t info;
  reg_mask_t dst_d;  // repeat and return state written in D

  always_comb begin
    flow = 1'b1;
    op = '0;
    info = '0;
    dst_d = '0;

    unique case (opcode)
      // RETURNS
      OpRet, OpReti: begin
        op.rd_c.valid = 1'b1;
        op.rd_c.wide = 1'b1;
        op.rd_c.ptr = opcode == OpRet ? PtrSp : PtrSsp;
        op.rd_c.mode = AmPostAdd;
        op.rd_c.step = 1'b1;
        op.rd_c.k = ReturnStep;
        op.rd_d.valid = 1'b1;
        op.rd_d.wide = 1'b1;
        op.rd_d.ptr = op.rd_c.ptr;
        op.rd_d.mode = AmOffset;
        op.rd_d.k = ReturnHigh;
        op.mov[0].valid = 1'b1;
        op.mov[0].dst = RegReta;
        op.mov[0].src_sel = SrcMemC;
        op.mov[0].wide = 1'b1;
        op.mov[1].valid = 1'b1;
        op.mov[1].dst = RegCfct;
        op.mov[1].src_sel = SrcMemD;
        info.reads = 2'd2;
        info.branch = 1'b1;
        op.regs.rd_ad = reg_bit(opcode == OpRet ? RegSp : RegSsp);
        op.regs.wr_ad = op.regs.rd_ad;
        op.regs.rd_d = reg_bit(RegReta) | reg_bit(RegCfct);
        op.regs.wr_w = op.regs.rd_d;
        if (opcode == OpRet) begin
          op.flow.kind = FlowRet;
        end else begin
          op.flow.kind = FlowReti;
          op.regs.wr_w |= reg_bit(RegSt1);
          op.regs.serialize = 1'b1;
          info.privileged   = 1'b1;
        end
      end

      // CONTROL
      OpIdle: begin
        op.flow.kind = FlowIdle;
        op.regs.serialize = 1'b1;
        info.privileged = 1'b1;
      end
      OpTrap: begin
        op.flow.kind = FlowTrap;
        op.flow.slot = TrapSlot;
      end
      OpIsync: begin
        op.flow.kind = FlowIsync;
        op.regs.serialize = 1'b1;
        info.privileged = 1'b1;
      end
      OpEi, OpDi: begin
        op.flow.kind = opcode == OpEi ? FlowEi : FlowDi;
        op.regs.wr_w = reg_bit(RegSt1);
        op.regs.serialize = 1'b1;
        info.privileged = 1'b1;
      end

      // REPEATS
      OpRpt: begin
        op.flow.kind = FlowRpt;
        op.flow.count = {8'h00, byte1};
        dst_d = reg_bit(RegRptc);
      end
      OpRptb, OpRptbl: begin
        op.flow.kind = FlowRptb;
        op.flow.count = opcode == OpRptb ? {8'h00, byte1} : k16_12;
        info.target_kind = TargetBlock;
        info.target_offset = opcode == OpRptb ? {16'h0000, byte2} : {8'h00, k16_34};
        dst_d = reg_bit(RegBrc0) | reg_bit(RegBrc1) | reg_bit(RegRsa0) | reg_bit(RegRsa1) |
            reg_bit(RegRea0) | reg_bit(RegRea1);
      end

      // BRANCHES
      OpB, OpBl: begin
        op.flow.kind = FlowB;
        info.branch = 1'b1;
        info.target_kind = opcode == OpB ? TargetRel : TargetAbs;
        info.target_offset = opcode == OpB ? {{8{k16_12[15]}}, k16_12} : {byte3, byte2, byte1};
      end
      OpBcc: begin
        op.flow.kind = FlowBcc;
        info.branch = 1'b1;
        info.target_kind = TargetRel;
        info.target_offset = {{8{k16_23[15]}}, k16_23};
      end

      // CALLS
      OpCall, OpCalll, OpCcall: begin
        op.flow.kind = opcode == OpCcall ? FlowCcall : FlowCall;
        info.branch = 1'b1;
        info.target_kind = opcode == OpCalll ? TargetAbs : TargetRel;
        unique case (opcode)
          OpCall:  info.target_offset = {{8{k16_12[15]}}, k16_12};
          OpCcall: info.target_offset = {{8{k16_23[15]}}, k16_23};
          default: info.target_offset = {byte3, byte2, byte1};
        endcase
        op.wr_e.valid = 1'b1;
        op.wr_e.wide = 1'b1;
        op.wr_e.ptr = PtrSp;
        op.wr_e.mode = AmFrame;
        op.wr_e.step = 1'b1;
        op.wr_e.k = CallFrameLow;
        op.wr_f.valid = 1'b1;
        op.wr_f.wide = 1'b1;
        op.wr_f.ptr = PtrSp;
        op.wr_f.mode = AmFrame;
        op.wr_f.k = CallFrameHigh;
        op.st_e.sel = StFrame;
        op.st_f.sel = StFrame;
        op.st_f.frame_hi = 1'b1;
        info.writes = 2'd2;
        op.regs.rd_ad = reg_bit(RegSp);
        op.regs.wr_ad = reg_bit(RegSp);
        op.regs.rd_d = reg_bit(RegReta) | reg_bit(RegCfct);
        op.regs.rd_x = reg_bit(RegSt1);
        dst_d = op.regs.rd_d;
      end
      default: flow = 1'b0;
    endcase

    // CONDITIONS
    // A pointer operand is read in AD and its value carried to R with the packet.
    if (opcode == OpBcc || opcode == OpCcall) begin
      op.flow.cond = byte1;
      if (cond_operand < 5'd4) begin
        op.regs.rd_r = reg_bit(6'(cond_operand));
        if (cond_test >= 3'd6) op.regs.rd_r |= reg_bit(RegSt0);
      end else if (cond_operand < CondFlags) begin
        info.illegal = cond_test > 3'd5;
        op.regs.rd_r = reg_bit(cond_reg);
        if (cond_operand >= 5'd8) begin
          op.regs.rd_ad |= reg_bit(cond_reg);
          op.ptr_rd[0].valid = 1'b1;
          op.ptr_rd[0].ptr = reg_ptr(cond_reg);
          info.ptr_reads = 2'd1;
        end
      end else begin
        info.illegal = cond_operand != CondFlags || cond_test > 3'd6;
        op.regs.rd_r = reg_bit(RegSt0);
      end
    end

    info.dst = (op.regs.wr_ad | op.regs.wr_w | dst_d) & ~reg_bit(RegSt0);
  end

  assign flow_o = flow;
  assign op_o   = op;
  assign info_o = info;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  `HII_ASSERT_COMB(FlowOnlyWhenDecoded_A, flow || (op == '0 && info == '0))

endmodule
