// Directed and random checks of the packet decoder against the instruction set.
module tb_decode;

  import hii_pkg::*;

  localparam pc_t BasePc = 24'h001000;
  localparam int unsigned RandomWindows = 20000;

  iq_window_t window;
  logic user;
  packet_t pkt;
  logic btb_taken;
  logic btb_wrong;

  hii_decode u_dut (
      .window_i   (window),
      .user_i     (user),
      .pkt_o      (pkt),
      .btb_taken_o(btb_taken),
      .btb_wrong_o(btb_wrong)
  );

  int unsigned passed;
  int unsigned failed;
  string label;

  logic [7:0] code[WindowBytes];
  fetch_err_e err[WindowBytes];
  logic mark[WindowBytes];

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  task automatic check(input logic condition, input string what);
    if (condition === 1'b1) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: %s (pkt len %0d fault %0d valid %0d paired %0d)", label, what, pkt.len,
               pkt.fault, pkt.valid, pkt.paired);
    end
  endtask

  function automatic reg_mask_t bits(input int idx);
    return reg_mask_t'(1) << idx;
  endfunction

  // Loads code bytes from a hex string, the rest are nop bytes without P
  task automatic set_code(input string text);
    int position;
    int count;
    logic [7:0] value;
    string token;
    for (int index = 0; index < WindowBytes; index++) begin
      code[index] = 8'h00;
      err[index]  = FetchOk;
      mark[index] = 1'b0;
    end
    position = 0;
    count = 0;
    while (position < text.len() && count < WindowBytes) begin
      while (position < text.len() && text[position] == " ") position++;
      if (position >= text.len()) break;
      token = "";
      while (position < text.len() && text[position] != " ") begin
        token = {token, text[position]};
        position++;
      end
      void'($sscanf(token, "%h", value));
      code[count] = value;
      count++;
    end
  endtask

  task automatic apply(input int valid_bytes = WindowBytes, input logic user_mode = 1'b0);
    window.pc = BasePc;
    for (int index = 0; index < WindowBytes; index++) begin
      window.bytes[index].valid = index < valid_bytes;
      window.bytes[index].data = code[index];
      window.bytes[index].err = err[index];
      window.bytes[index].user = user_mode;
      window.bytes[index].btb_taken = mark[index];
    end
    user = user_mode;
    #1;
  endtask

  task automatic decode(input string name, input string text, input int valid_bytes = WindowBytes,
                        input logic user_mode = 1'b0);
    label = name;
    set_code(text);
    apply(valid_bytes, user_mode);
  endtask

  task automatic expect_ok(input int length);
    check(pkt.valid, "valid");
    check(pkt.fault == FaultNone, $sformatf("no fault, got %0d", pkt.fault));
    check(pkt.len == 4'(length), $sformatf("len %0d", length));
  endtask

  // A faulting packet accesses no memory and runs no unit
  function automatic logic quiet();
    return !pkt.rd_b.valid && !pkt.rd_c.valid && !pkt.rd_d.valid && !pkt.wr_e.valid
        && !pkt.wr_f.valid && !pkt.wr_e_is_rd_c && !pkt.adop.valid && !pkt.mac[0].valid
        && !pkt.mac[1].valid && !pkt.alu.valid && !pkt.shift.valid && !pkt.au.valid
        && !pkt.mov[0].valid && !pkt.mov[1].valid && !pkt.bitop.valid && pkt.st_e.sel == StNone
        && pkt.st_f.sel == StNone;
  endfunction

  task automatic expect_fault(input fault_e fault, input int length);
    check(pkt.valid, "valid");
    check(pkt.fault == fault, $sformatf("fault %0d, got %0d", fault, pkt.fault));
    check(pkt.len == 4'(length), $sformatf("len %0d", length));
    check(quiet(), "no effect from AD on");
  endtask

  task automatic expect_illegal(input int length);
    expect_fault(FaultIllegal, length);
  endtask

  function automatic logic memop_is(input memop_t op, input logic [3:0] ptr, input addr_mode_e mode,
                                    input logic step, input logic wide, input logic circ,
                                    input word_t k);
    return op.valid && op.ptr == ptr_sel_e'(ptr) && op.mode == mode && op.step == step
        && op.wide == wide && op.circ == circ && op.k == k && op.addr == '0;
  endfunction

  // ---------------------------------------------------------------------------
  // ENCODING TABLES OF THE INSTRUCTION SET
  // ---------------------------------------------------------------------------
  function automatic int table_length(input int opcode);
    if (opcode <= 'h07) return 1;
    if (opcode <= 'h0F) return 2;
    if (opcode <= 'h2F) return 3;
    if (opcode <= 'h3F) return 4;
    if (opcode <= 'h4F) return 5;
    if (opcode <= 'h57) return 6;
    return 1;
  endfunction

  function automatic logic table_reserved(input int opcode);
    return opcode inside {['h24 : 'h27], 'h39, ['h3D : 'h3F], ['h4A : 'h4F]} || opcode >= 'h52;
  endfunction

  // Flow instructions, push, pop, ldl #k32 and the six-byte st are not pairable
  function automatic logic table_pairable(input int opcode);
    if (table_reserved(opcode)) return 1'b0;
    return !(opcode inside {'h01, 'h02, 'h03, 'h04, 'h05, 'h06, 'h07, 'h0D, 'h0E, 'h20, 'h21,
                            'h34, 'h35, 'h3A, 'h3B, 'h49, 'h50, 'h51});
  endfunction

  function automatic logic table_supervisor(input int opcode);
    return opcode inside {'h02, 'h03, 'h05, 'h06, 'h07};
  endfunction

  // Opcodes that are illegal with every field byte zero: long forms need modes 8 to 12, and the
  // dual MACs need two different accumulators
  function automatic logic table_illegal_zero(input int opcode);
    return table_reserved(opcode) || (opcode >= 'h40 && opcode <= 'h48) || opcode == 'h51 ||
        (opcode >= 'h36 && opcode <= 'h38);
  endfunction

  // ---------------------------------------------------------------------------
  // OPCODE SWEEPS
  // ---------------------------------------------------------------------------
  task automatic sweep_opcodes();
    for (int opcode = 0; opcode < 128; opcode++) begin
      int length;
      int need;
      length = table_length(opcode);
      need   = length + (table_pairable(opcode) ? 1 : 0);

      decode($sformatf("opcode %02h alone", opcode), $sformatf("%02h", opcode));
      if (table_illegal_zero(opcode)) begin
        expect_illegal(length);
      end else begin
        expect_ok(length);
        check(!pkt.paired, "not paired");
      end

      label = $sformatf("opcode %02h bytes", opcode);
      apply(need - 1);
      check(!pkt.valid, $sformatf("not valid with %0d bytes", need - 1));
      apply(need);
      check(pkt.valid, $sformatf("valid with %0d bytes", need));

      label = $sformatf("opcode %02h user", opcode);
      apply(WindowBytes, 1'b1);
      if (table_illegal_zero(opcode)) begin
        check(pkt.fault == FaultIllegal, "illegal before privilege");
      end else if (table_supervisor(opcode)) begin
        expect_fault(FaultPrivilege, length);
      end else begin
        expect_ok(length);
      end

      // with P set it is illegal as a first instruction
      decode($sformatf("opcode %02h with P", opcode), $sformatf("%02h", opcode | 'h80));
      expect_illegal(length);
      code[length] = 8'h80;
      apply(length);
      expect_illegal(length);
      check(!pkt.paired, "alone, whatever follows");

      // first of a pair with a nop
      decode($sformatf("opcode %02h || nop", opcode), $sformatf("%02h", opcode));
      code[length] = 8'h80;
      apply();
      if (!table_pairable(opcode)) begin
        check(pkt.valid && pkt.len == 4'(length) && !pkt.paired, "packet ends");
        check(table_illegal_zero(opcode) || pkt.fault == FaultNone, "legal alone");
      end else if (table_illegal_zero(opcode) || length + 1 > 6) begin
        expect_illegal(length + 1);
      end else begin
        expect_ok(length + 1);
        check(pkt.paired, "paired");
      end

      // second behind a nop
      decode($sformatf("nop || opcode %02h", opcode), $sformatf("00 %02h", opcode | 'h80));
      if (table_pairable(
              opcode
          ) && !(opcode inside {'h0F, 'h22}) && !table_illegal_zero(
              opcode
          ) && length + 1 <= 6) begin
        expect_ok(length + 1);
        check(pkt.paired, "paired");
      end else begin
        expect_illegal(length + 1);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // ONE AND TWO BYTES
  // ---------------------------------------------------------------------------
  task automatic test_short();
    decode("nop", "00");
    expect_ok(1);
    check(pkt.flow.kind == FlowNone && pkt.regs == '0 && !pkt.rd_c.valid, "nothing");

    decode("ret", "01");
    expect_ok(1);
    check(pkt.flow.kind == FlowRet && pkt.flow.pred_taken, "ret taken");
    check(memop_is(pkt.rd_c, PtrSp, AmPostAdd, 1, 1, 0, 4), "reta pair at sp, sp += 4");
    check(memop_is(pkt.rd_d, PtrSp, AmOffset, 0, 1, 0, 2), "cfct pair at sp + 2");
    check(pkt.mov[0].valid && pkt.mov[0].dst == RegReta && pkt.mov[0].src_sel == SrcMemC,
          "reta reload");
    check(pkt.mov[1].valid && pkt.mov[1].dst == RegCfct && pkt.mov[1].src_sel == SrcMemD,
          "cfct reload");
    check(pkt.regs.rd_ad == bits(RegSp) && pkt.regs.wr_ad == bits(RegSp), "sp in AD");
    check(pkt.regs.wr_w == (bits(RegReta) | bits(RegCfct)), "reta, cfct at W");
    check(!pkt.regs.serialize, "ret does not serialize");

    decode("reti", "02");
    expect_ok(1);
    check(pkt.flow.kind == FlowReti, "reti");
    check(memop_is(pkt.rd_c, PtrSsp, AmPostAdd, 1, 1, 0, 4), "frame on ssp");
    check(memop_is(pkt.rd_d, PtrSsp, AmOffset, 0, 1, 0, 2), "upper pair on ssp");
    check(pkt.regs.wr_w == (bits(RegReta) | bits(RegCfct) | bits(RegSt1)), "st1 restored");
    check(pkt.regs.serialize, "reti serializes");
    decode("reti user", "02", WindowBytes, 1'b1);
    expect_fault(FaultPrivilege, 1);

    decode("idle", "03");
    check(pkt.flow.kind == FlowIdle && pkt.regs.serialize, "idle");
    decode("trap", "04");
    check(pkt.flow.kind == FlowTrap && pkt.flow.slot == 4'd11, "trap slot 11");
    decode("trap user", "04", WindowBytes, 1'b1);
    expect_ok(1);
    decode("isync", "05");
    check(pkt.flow.kind == FlowIsync && pkt.regs.serialize, "isync");
    decode("ei", "06");
    check(pkt.flow.kind == FlowEi && pkt.regs.serialize, "ei");
    decode("di", "07");
    check(pkt.flow.kind == FlowDi && pkt.regs.serialize, "di");
    decode("di user", "07", WindowBytes, 1'b1);
    expect_fault(FaultPrivilege, 1);

    // add a1, a2
    decode("add a1, a2", "08 06");
    expect_ok(2);
    check(
        pkt.alu.valid && pkt.alu.mode == AluModeFull && pkt.alu.fn == AluAdd
          && pkt.alu.src_sel == SrcReg && pkt.alu.src == 2'd1 && pkt.alu.dst == 2'd2,
        "alu op");
    check(pkt.regs.rd_x == (bits(RegA1) | bits(RegA2)), "reads a1, a2");
    check(pkt.regs.wr_w == (bits(RegA2) | bits(RegSt0)), "writes a2 and flags");
    decode("cmpeq a0, a3", "08 D3");
    expect_ok(2);
    check(pkt.alu.fn == AluCmpEq && pkt.regs.wr_w == bits(RegSt0), "compare writes TC1 only");
    decode("neg a1, a0", "08 74");
    check(pkt.alu.fn == AluNeg && pkt.regs.rd_x == bits(RegA1), "unary reads source only");
    decode("and a1, a0", "08 24");
    check(pkt.regs.wr_w == bits(RegA0), "logic op leaves flags");

    // sub2 a0, a1
    decode("sub2 a0, a1", "09 44");
    expect_ok(2);
    check(
        pkt.alu.valid && pkt.alu.mode == AluModeDual && pkt.alu.fn[1:0] == 2'(Alu2Sub)
          && pkt.alu.src == 2'd0 && pkt.alu.dst == 2'd1,
        "dual op");
    decode("sub2 zero field", "09 45");
    expect_illegal(2);

    // cmpsel a2, a3, t0
    decode("cmpsel a2, a3, t0", "0A B0");
    expect_ok(2);
    check(
        pkt.alu.valid && pkt.alu.mode == AluModeCmpsel && pkt.alu.src == 2'd2
          && pkt.alu.dst == 2'd3 && pkt.alu.t == 2'd0 && !pkt.alu.trn,
        "cmpsel");
    check(pkt.regs.wr_w[RegA3] && pkt.regs.wr_w[RegTrn0] && !pkt.regs.wr_w[RegTrn1], "a3, trn0");
    check(pkt.regs.rd_x == (bits(RegA2) | bits(RegT0) | bits(RegTrn0)), "reads a2, t0, trn0");
    decode("cmpsel trn1", "0A B2");
    check(pkt.alu.trn && pkt.regs.wr_w[RegTrn1], "trn1");
    decode("cmpsel zero field", "0A B1");
    expect_illegal(2);

    // sfta a1, t2, a3
    decode("sfta a1, t2, a3", "0B 1E");
    expect_ok(2);
    check(
        pkt.shift.valid && pkt.shift.op == ShOpShift && pkt.shift.kind == ShiftArith
          && pkt.shift.src == 2'd1 && pkt.shift.dst == 2'd3 && !pkt.shift.cnt_imm
          && pkt.shift.t == 2'd2,
        "shift by t2");
    check(pkt.regs.rd_x == (bits(RegA1) | bits(RegT2)), "reads a1, t2");
    decode("rol a1, t2, a3", "0B 9E");
    check(pkt.shift.kind == ShiftRotate && pkt.regs.wr_w == bits(RegA3), "rol");
    decode("shift kind 3", "0B DE");
    expect_illegal(2);

    // exp a2, t1 and norm a1, a2, t3
    decode("exp a2, t1", "0C 42");
    expect_ok(2);
    check(
        pkt.shift.valid && pkt.shift.op == ShOpExp && pkt.shift.src == 2'd2 && pkt.shift.t == 2'd1,
        "exp");
    check(pkt.regs.wr_w == bits(RegT1), "exp writes t1 only");
    decode("norm a1, a2, t3", "0C B6");
    check(
        pkt.shift.op == ShOpNorm && pkt.shift.src == 2'd1 && pkt.shift.dst == 2'd2
          && pkt.shift.t == 2'd3,
        "norm");
    check(pkt.regs.wr_w == (bits(RegT3) | bits(RegA2)), "norm writes t3, a2");
    decode("norm zero field", "0C B7");
    expect_illegal(2);

    // push and pop
    decode("push a1", "0D 01");
    expect_ok(2);
    check(memop_is(pkt.wr_e, PtrSp, AmPush, 1, 1, 0, 0), "wide push on sp");
    check(pkt.st_e.sel == StReg && pkt.st_e.src == RegA1, "stores a1");
    check(pkt.regs.rd_x == bits(RegA1) && pkt.regs.wr_ad == bits(RegSp), "a1 read, sp stepped");
    decode("push t0", "0D 04");
    check(memop_is(pkt.wr_e, PtrSp, AmPush, 1, 0, 0, 0), "narrow push");
    decode("push r3", "0D 0B");
    check(pkt.ptr_rd[0].valid && pkt.ptr_rd[0].ptr == 4'd3, "pointer as data");
    check(pkt.regs.rd_ad == (bits(RegSp) | bits(RegR3)) && pkt.regs.rd_x == '0, "r3 read in AD");
    decode("push rea1", "0D 1F");
    check(pkt.wr_e.wide && pkt.regs.serialize, "rea1 wide, read serializes");
    decode("push rptc", "0D 2A");
    expect_ok(2);
    check(pkt.regs.serialize && !pkt.wr_e.wide, "rptc read serializes");
    decode("push reserved", "0D 2B");
    expect_illegal(2);
    decode("push zero field", "0D 44");
    expect_illegal(2);
    decode("push then P", "0D 04 80");
    expect_ok(2);
    check(!pkt.paired, "push ends its packet");

    decode("pop reta", "0E 18");
    expect_ok(2);
    check(memop_is(pkt.rd_c, PtrSp, AmPop, 1, 1, 0, 0), "wide pop");
    check(
        pkt.mov[0].valid && pkt.mov[0].dst == RegReta && pkt.mov[0].src_sel == SrcMemC
          && pkt.mov[0].wide,
        "reta from memory");
    check(pkt.regs.serialize && pkt.regs.wr_w == bits(RegReta), "reta write serializes");
    decode("pop t2", "0E 06");
    check(memop_is(pkt.rd_c, PtrSp, AmPop, 1, 0, 0, 0) && !pkt.regs.serialize, "narrow pop");
    decode("pop rptc", "0E 2A");
    expect_illegal(2);
    decode("pop ssp user", "0E 12", WindowBytes, 1'b1);
    expect_fault(FaultPrivilege, 2);
    decode("pop vbr user", "0E 29", WindowBytes, 1'b1);
    expect_fault(FaultPrivilege, 2);
    decode("pop vbr", "0E 29");
    expect_ok(2);
    check(pkt.regs.serialize && pkt.rd_c.wide, "vbr wide, serializes");

    decode("rpt 63", "0F 3F");
    expect_ok(2);
    check(pkt.flow.kind == FlowRpt && pkt.flow.count == 16'd63, "rpt count");
  endtask

  // ---------------------------------------------------------------------------
  // THREE BYTES
  // ---------------------------------------------------------------------------
  task automatic test_three();
    decode("ld *r2+, t0", "10 04 14");
    expect_ok(3);
    check(memop_is(pkt.rd_c, 2, AmPostInc, 1, 0, 0, 0), "Smem *r2+");
    check(
        pkt.mov[0].valid && pkt.mov[0].dst == RegT0 && pkt.mov[0].src_sel == SrcMemC
          && !pkt.mov[0].hi,
        "load to t0");
    check(pkt.regs.rd_ad == (bits(RegR2) | bits(RegSt2) | bits(RegBk2) | bits(RegBsa2)),
          "pointer and circular registers in AD");
    check(pkt.regs.wr_ad == bits(RegR2) && pkt.regs.wr_w == bits(RegT0), "writes");
    decode("ld *r3+%, a0", "10 00 17");
    check(memop_is(pkt.rd_c, 3, AmPostInc, 1, 0, 1, 0), "circular");
    decode("ld *r1, a0", "10 00 02");
    check(memop_is(pkt.rd_c, 1, AmNone, 0, 0, 0, 0) && pkt.regs.rd_ad == bits(RegR1
          ) && pkt.regs.wr_ad == '0, "no step");
    decode("ld *r4-t1, t3", "10 07 68");
    check(memop_is(pkt.rd_c, 4, AmPostSubT1, 1, 0, 0, 0) && pkt.regs.rd_ad[RegT1], "t1 offset");
    decode("ld *r5+t0b, t3", "10 07 7A");
    check(memop_is(pkt.rd_c, 5, AmBitRev, 1, 0, 0, 0), "bit reversed");
    check(pkt.regs.rd_ad == (bits(RegR5) | bits(RegT0)), "bit reversal ignores circular state");
    decode("ldh *r0, a1", "10 81 00");
    expect_ok(3);
    check(pkt.mov[0].hi && pkt.mov[0].dst == RegA1, "ldh");
    decode("ldh to t0", "10 84 00");
    expect_illegal(3);
    decode("ld zero field", "10 44 00");
    expect_illegal(3);
    decode("ld short form mode 8", "10 04 82");
    expect_illegal(3);
    decode("ld rptc", "10 2A 00");
    expect_illegal(3);
    decode("ld reserved", "10 3F 00");
    expect_illegal(3);
    decode("ld st1", "10 16 00");
    check(pkt.regs.serialize, "st1 write serializes");
    decode("ld st0", "10 15 00");
    check(pkt.regs.wr_w == bits(RegSt0), "flags");

    decode("st t1, *r4-", "11 05 28");
    expect_ok(3);
    check(memop_is(pkt.wr_e, 4, AmPostDec, 1, 0, 0, 0), "store address");
    check(pkt.st_e.sel == StReg && pkt.st_e.src == RegT1 && pkt.regs.rd_x == bits(RegT1),
          "store t1");
    decode("st r5, *r0", "11 0D 00");
    check(pkt.ptr_rd[0].valid && pkt.ptr_rd[0].ptr == 4'd5, "r5 value captured");
    check(pkt.regs.rd_ad == (bits(RegR5) | bits(RegR0)), "r5, r0 read in AD");
    decode("st brc0", "11 1A 00");
    check(pkt.regs.serialize, "brc0 read serializes");
    decode("st zero field", "11 85 00");
    expect_illegal(3);

    decode("sth a2, *r1, #-3, rnd", "12 BD 02");
    expect_ok(3);
    check(
        pkt.shift.valid && pkt.shift.op == ShOpStore && pkt.shift.src == 2'd2
          && pkt.shift.cnt_imm && pkt.shift.cnt == 6'h3D && pkt.shift.rnd,
        "high store shift");
    check(pkt.st_e.sel == StHigh && memop_is(pkt.wr_e, 1, AmNone, 0, 0, 0, 0), "high store");
    check(pkt.regs.wr_w == '0, "no flags");

    decode("ldl *r6+, a0", "13 00 1C");
    expect_ok(3);
    check(memop_is(pkt.rd_c, 6, AmPostInc, 1, 1, 0, 0) && pkt.mov[0].wide, "Lmem load");
    decode("stl a3, *r7", "14 03 0E");
    check(memop_is(pkt.wr_e, 7, AmNone, 0, 1, 0, 0) && pkt.st_e.src == RegA3, "Lmem store");
    decode("ldl zero field", "13 80 1C");
    expect_illegal(3);

    decode("add *r1, a2 hi", "15 0A 02");
    expect_ok(3);
    check(
        pkt.alu.valid && pkt.alu.fn == AluAdd && pkt.alu.src_sel == SrcMemC && pkt.alu.hi
          && pkt.alu.dst == 2'd2,
        "alu with memory");
    check(pkt.regs.wr_w == (bits(RegA2) | bits(RegSt0)) && pkt.regs.rd_x == bits(RegA2), "regs");
    decode("alu mem zero field", "15 0B 02");
    expect_illegal(3);

    decode("add2 Lmem", "16 10 02");
    expect_ok(3);
    check(pkt.alu.mode == AluModeDual && pkt.alu.wide && pkt.rd_c.wide && pkt.alu.dst == 2'd1,
          "dual with pair");
    decode("dual mem zero field", "16 11 02");
    expect_illegal(3);

    decode("macr *r2, t1, a3", "17 6E 04");
    expect_ok(3);
    check(
        pkt.mac[0].valid && pkt.mac[0].kind == MacMac && pkt.mac[0].rnd && pkt.mac[0].dst == 2'd3
          && pkt.mac[0].x_sel == SrcMemC && pkt.mac[0].y_sel == SrcReg && pkt.mac[0].y_t == 2'd1,
        "mac with memory");
    check(!pkt.mac[1].valid, "one lane");
    check(pkt.regs.rd_x == (bits(RegT1) | bits(RegA3)), "reads t1 and a3");
    check(pkt.regs.wr_w == (bits(RegA3) | bits(RegSt0)), "writes a3 and OV3");
    decode("mpy *r2, t1, a3", "17 0E 04");
    check(pkt.regs.rd_x == bits(RegT1), "mpy does not read a3");
    decode("mac kind 3", "17 C0 04");
    expect_illegal(3);

    decode("mpy t0, t1, a1", "18 02 40");
    expect_ok(3);
    check(
        pkt.mac[0].valid && pkt.mac[0].kind == MacMpy && pkt.mac[0].x_sel == SrcReg
          && pkt.mac[0].x_t == 2'd0 && pkt.mac[0].y_sel == SrcReg && pkt.mac[0].y_t == 2'd1
          && pkt.mac[0].dst == 2'd1,
        "mac on t registers");
    check(!pkt.rd_c.valid, "no memory");
    decode("mpy zero field", "18 02 41");
    expect_illegal(3);

    decode("mas *r2+, *c+, a0", "19 81 28");
    expect_ok(3);
    check(memop_is(pkt.rd_c, 2, AmPostInc, 1, 0, 0, 0), "Xmem");
    check(memop_is(pkt.rd_b, PtrC, AmPostInc, 1, 0, 0, 0), "Cmem");
    check(pkt.mac[0].kind == MacMas && pkt.mac[0].x_sel == SrcMemC && pkt.mac[0].y_sel == SrcMemB,
          "coefficient product");
    check(
        pkt.regs.rd_ad[RegC] && pkt.regs.wr_ad[RegC] && pkt.regs.rd_ad[RegBkc]
          && pkt.regs.rd_ad[RegBsac],
        "c stepped");
    decode("mac *r2, *c+t0%, a0", "19 47 08");
    check(memop_is(pkt.rd_b, PtrC, AmPostT0, 1, 0, 1, 0) && pkt.regs.rd_ad[RegT0], "Cmem t0");
    decode("Xmem mode 7", "19 41 E8");
    expect_illegal(3);
    decode("Xmem zero field", "19 41 29");
    expect_illegal(3);

    decode("bset #3, *r1, TC2", "1A 63 02");
    expect_ok(3);
    check(pkt.bitop.valid && pkt.bitop.kind == BitSet && pkt.bitop.k == 4'd3 && pkt.bitop.tc,
          "bit set");
    check(pkt.rd_c.valid && pkt.wr_e.valid && pkt.wr_e_is_rd_c && pkt.st_e.sel == StBit,
          "read-modify-write");
    check(pkt.regs.wr_w == bits(RegSt0), "TC2");
    decode("bclr #0, *r1+, TC1", "1A 80 12");
    check(pkt.rd_c.step && !pkt.wr_e.step && pkt.regs.wr_ad == bits(RegR1), "stepped once");
    decode("btst #15, *r1", "1A 0F 02");
    check(pkt.bitop.kind == BitTest && !pkt.wr_e.valid, "test only reads");
    decode("bit zero field", "1A 1F 02");
    expect_illegal(3);

    decode("sftl a0, #-2, a1", "1B 44 F8");
    expect_ok(3);
    check(
        pkt.shift.valid && pkt.shift.kind == ShiftLogical && pkt.shift.cnt_imm
          && pkt.shift.cnt == 6'h3E && pkt.shift.src == 2'd0 && pkt.shift.dst == 2'd1,
        "sftl #k");
    check(pkt.regs.wr_w == bits(RegA1), "no flags");
    decode("sfta a0, #4, a1", "1B 04 10");
    check(pkt.regs.wr_w == (bits(RegA1) | bits(RegSt0)), "arithmetic shift checks overflow");
    decode("shift #k zero field 1", "1B 45 F8");
    expect_illegal(3);
    decode("shift #k zero field 2", "1B 44 F9");
    expect_illegal(3);

    decode("mov t0, r3", "1C 04 0B");
    expect_ok(3);
    check(
        pkt.mov[0].valid && pkt.mov[0].dst == RegR3 && pkt.mov[0].src_sel == SrcReg
          && pkt.mov[0].src == RegT0,
        "register move");
    check(pkt.regs.rd_x == bits(RegT0) && pkt.regs.wr_w == bits(RegR3), "regs");
    decode("mov r1, t2", "1C 09 06");
    check(pkt.ptr_rd[0].valid && pkt.ptr_rd[0].ptr == 4'd1 && pkt.regs.rd_ad == bits(RegR1),
          "pointer source");
    decode("mov a0, rptc", "1C 00 2A");
    expect_illegal(3);
    decode("mov rptc, t0", "1C 2A 04");
    expect_ok(3);
    check(pkt.regs.serialize, "rptc read serializes");
    decode("mov t0, ssp user", "1C 04 12", WindowBytes, 1'b1);
    expect_fault(FaultPrivilege, 3);
    decode("mov ssp, t0 user", "1C 12 04", WindowBytes, 1'b1);
    expect_ok(3);
    decode("mov t0, st2", "1C 04 17");
    check(pkt.regs.serialize, "st2 write serializes");
    decode("mov t0, bk3", "1C 04 23");
    check(!pkt.regs.serialize && pkt.regs.wr_w == bits(RegBk3), "bk3 at W");
    decode("mov reserved", "1C 04 39");
    expect_illegal(3);
    decode("mov zero field", "1C 44 04");
    expect_illegal(3);

    decode("mov *r1+, *r2+", "1D 24 28");
    expect_ok(3);
    check(memop_is(pkt.rd_c, 1, AmPostInc, 1, 0, 0, 0), "Xmem read");
    check(memop_is(pkt.wr_e, 2, AmPostInc, 1, 0, 0, 0), "Ymem write");
    check(pkt.st_e.sel == StMemC, "memory move");
    decode("mov *r1+, *r1+", "1D 24 24");
    expect_illegal(3);
    decode("mov *r1, *r1", "1D 04 04");
    expect_ok(3);
    decode("mov mm zero field", "1D 25 28");
    expect_illegal(3);

    decode("add r1, t0", "1E 08 10");
    expect_ok(3);
    check(
        pkt.au.valid && pkt.au.fn == AuAdd && pkt.au.dst == 4'd8 && pkt.au.src == 4'd1
          && !pkt.au.src_imm,
        "AU add");
    check(pkt.ptr_rd[0].valid && pkt.ptr_rd[0].ptr == 4'd1 && !pkt.ptr_rd[1].valid, "r1 value");
    check(pkt.regs.rd_x == bits(RegT0) && pkt.regs.rd_ad == bits(RegR1), "reads");
    check(pkt.regs.wr_w == bits(RegT0) && pkt.regs.wr_ad == '0, "t0 at W");
    decode("mov t1, sp", "1E 5D 90");
    check(pkt.au.fn == AuMov && pkt.regs.rd_x == bits(RegT1) && pkt.regs.wr_w == bits(RegSp
          ) && !pkt.ptr_rd[0].valid, "mov does not read sp");
    decode("AU fn 9", "1E 98 10");
    expect_illegal(3);
    decode("AU d 14", "1E 0E 10");
    expect_illegal(3);
    decode("AU s 15", "1E 08 F0");
    expect_illegal(3);
    decode("AU zero field", "1E 08 11");
    expect_illegal(3);

    decode("aadd t1, r2", "1F 02 90");
    expect_ok(3);
    check(pkt.adop.valid && pkt.adop.fn == AuAdd && pkt.adop.dst == 4'd2 && pkt.adop.src == 4'd9,
          "AD add");
    check(pkt.regs.rd_ad == (bits(RegT1) | bits(RegR2)) && pkt.regs.wr_ad == bits(RegR2
          ) && pkt.regs.wr_w == '0, "in AD");
    decode("aadd to t0", "1F 08 90");
    expect_illegal(3);
    decode("asub c, sp", "1F 1D C0");
    expect_ok(3);
    check(pkt.regs.wr_ad == bits(RegSp), "sp in AD");

    decode("b -4", "20 FC FF");
    expect_ok(3);
    check(pkt.flow.kind == FlowB && pkt.flow.target == BasePc - 24'd4 && pkt.flow.pred_taken,
          "relative branch");
    decode("call +0x100", "21 00 01");
    expect_ok(3);
    check(pkt.flow.kind == FlowCall && pkt.flow.target == BasePc + 24'h100, "call target");
    check(memop_is(pkt.wr_e, PtrSp, AmFrame, 1, 1, 0, 'hFFFC), "reta pair, sp stepped");
    check(memop_is(pkt.wr_f, PtrSp, AmFrame, 0, 1, 0, 'hFFFE), "cfct, st1 pair");
    check(
        pkt.st_e.sel == StFrame && !pkt.st_e.frame_hi && pkt.st_f.sel == StFrame
          && pkt.st_f.frame_hi,
        "frame words");
    check(pkt.regs.wr_ad == bits(RegSp) && pkt.regs.rd_ad == bits(RegSp), "sp");

    decode("rptb 255, +10", "22 FF 0A");
    expect_ok(3);
    check(
        pkt.flow.kind == FlowRptb && pkt.flow.count == 16'd255
          && pkt.flow.target == BasePc + 24'd13,
        "block end after rptb");
    decode("rptb 255, end || lda r4, #buf", "22 FF 0A AC 34 12");
    expect_ok(6);
    check(pkt.paired && pkt.flow.target == BasePc + 24'd16, "block end after the pair");
    check(
        pkt.adop.valid && pkt.adop.fn == AuMov && pkt.adop.dst == 4'd4 && pkt.adop.src_imm
          && pkt.adop.k == 16'h1234,
        "lda in AD");
    check(pkt.regs.wr_ad == bits(RegR4), "r4 in AD");

    decode("btst #39, a1, TC1", "23 40 9C");
    expect_ok(3);
    check(
        pkt.alu.valid && pkt.alu.mode == AluModeBtst && pkt.alu.src == 2'd1 && !pkt.alu.tc
          && pkt.alu.bit_k == 6'd39,
        "accumulator bit test");
    check(pkt.regs.rd_x == bits(RegA1) && pkt.regs.wr_w == bits(RegSt0), "regs");
    decode("btst #40", "23 40 A0");
    expect_illegal(3);
    decode("btst zero field", "23 41 9C");
    expect_illegal(3);

    decode("lda r5, #0x1234", "2D 34 12");
    expect_ok(3);
    check(
        pkt.adop.valid && pkt.adop.fn == AuMov && pkt.adop.dst == 4'd5 && pkt.adop.src_imm
          && pkt.adop.k == 16'h1234,
        "lda");
  endtask

  // ---------------------------------------------------------------------------
  // FOUR TO SIX BYTES
  // ---------------------------------------------------------------------------
  task automatic test_long();
    decode("ld #0xBEEF, t2", "30 06 EF BE");
    expect_ok(4);
    check(
        pkt.mov[0].valid && pkt.mov[0].dst == RegT2 && pkt.mov[0].src_sel == SrcImm
          && pkt.mov[0].k == 32'h0000_BEEF,
        "constant load");
    decode("ld #k zero field", "30 46 EF BE");
    expect_illegal(4);

    decode("and #0x00FF, a1", "31 24 FF 00");
    expect_ok(4);
    check(
        pkt.alu.valid && pkt.alu.fn == AluAnd && pkt.alu.src_sel == SrcImm && pkt.alu.dst == 2'd1
          && pkt.st_k == 16'h00FF,
        "ALU constant in st_k");

    decode("add #5, sp", "32 0D 05 00");
    expect_ok(4);
    check(pkt.au.valid && pkt.au.src_imm && pkt.au.k == 16'd5 && pkt.au.dst == 4'd13, "AU #k");
    check(pkt.ptr_rd[0].valid && pkt.ptr_rd[0].ptr == 4'd9, "sp value");
    check(pkt.regs.wr_w == bits(RegSp), "sp at W");

    decode("amov #7, c", "33 5C 07 00");
    expect_ok(4);
    check(pkt.adop.valid && pkt.adop.fn == AuMov && pkt.adop.dst == 4'd12 && pkt.adop.k == 16'd7,
          "AD #k");
    check(pkt.regs.wr_ad == bits(RegC) && pkt.regs.rd_ad == '0, "c in AD");

    decode("bcc.nz a0 back", "34 01 F8 FF");
    expect_ok(4);
    check(
        pkt.flow.kind == FlowBcc && pkt.flow.cond == 8'h01 && pkt.flow.target == BasePc - 24'd8
          && pkt.flow.pred_taken,
        "backward predicted taken");
    check(pkt.regs.rd_r == bits(RegA0), "a0 in R");
    decode("bcc.nz a0 forward", "34 01 40 00");
    check(!pkt.flow.pred_taken && pkt.flow.target == BasePc + 24'h40, "forward not taken");
    decode("bcc.ov a2", "34 16 40 00");
    expect_ok(4);
    check(pkt.regs.rd_r == (bits(RegA2) | bits(RegSt0)), "OV flag");
    decode("bcc.ov t1", "34 2E 40 00");
    expect_illegal(4);
    decode("bcc.gt r3", "34 5C 40 00");
    expect_ok(4);
    check(pkt.ptr_rd[0].valid && pkt.ptr_rd[0].ptr == 4'd3 && pkt.regs.rd_ad == bits(RegR3
          ) && pkt.regs.rd_r == bits(RegR3), "r3 captured in AD for R");
    decode("bcc.le t2", "34 33 40 00");
    check(pkt.regs.rd_r == bits(RegT2), "t2 in R");
    decode("bcc always", "34 86 40 00");
    expect_ok(4);
    check(pkt.regs.rd_r == bits(RegSt0), "flags");
    decode("bcc flags test 7", "34 87 40 00");
    expect_illegal(4);
    decode("bcc operand 17", "34 88 40 00");
    expect_illegal(4);

    decode("ccall.tc1", "35 80 00 02");
    expect_ok(4);
    check(pkt.flow.kind == FlowCcall && pkt.flow.target == BasePc + 24'h200 && !pkt.flow.pred_taken,
          "conditional call");
    check(pkt.wr_e.valid && pkt.wr_f.valid && pkt.wr_e.mode == AmFrame, "frame");

    decode("mac2 a0, a1, *r2+%, *r3+%, *c+", "36 09 2A 2E");
    expect_ok(4);
    check(
        pkt.mac[0].valid && pkt.mac[0].kind == MacMac && pkt.mac[0].dst == 2'd0
          && pkt.mac[0].x_sel == SrcMemC && pkt.mac[0].y_sel == SrcMemB,
        "lane 0");
    check(
        pkt.mac[1].valid && pkt.mac[1].kind == MacMac && pkt.mac[1].dst == 2'd1
          && pkt.mac[1].x_sel == SrcMemD && pkt.mac[1].y_sel == SrcMemB,
        "lane 1");
    check(memop_is(pkt.rd_c, 2, AmPostInc, 1, 0, 1, 0), "Xmem circular");
    check(memop_is(pkt.rd_d, 3, AmPostInc, 1, 0, 1, 0), "Ymem circular");
    check(memop_is(pkt.rd_b, PtrC, AmPostInc, 1, 0, 0, 0), "Cmem");
    check(pkt.regs.wr_ad == (bits(RegR2) | bits(RegR3) | bits(RegC)), "three pointers stepped");
    check(pkt.regs.wr_w == (bits(RegA0) | bits(RegA1) | bits(RegSt0)), "two accumulators");
    decode("mpy2r", "B8 89 2A 2E");
    expect_illegal(4);
    decode("mpy2r a2, a3", "38 D9 2A 2E");
    expect_ok(4);
    check(
        pkt.mac[0].kind == MacMpy && pkt.mac[0].rnd && pkt.mac[0].dst == 2'd2
          && pkt.mac[1].dst == 2'd3 && pkt.regs.rd_x == '0,
        "mpy2r");
    decode("mas2 same accumulator", "37 79 2A 2E");
    expect_illegal(4);
    decode("mac2 one pointer stepped twice", "36 09 2A 2A");
    expect_illegal(4);
    decode("mac2 Ymem zero field", "36 09 2A 2F");
    expect_illegal(4);

    decode("b.l 0x123456", "3A 56 34 12");
    expect_ok(4);
    check(pkt.flow.kind == FlowB && pkt.flow.target == 24'h123456, "absolute branch");
    decode("call.l 0x020000", "3B 00 00 02");
    check(pkt.flow.kind == FlowCall && pkt.flow.target == 24'h020000 && pkt.wr_f.valid,
          "absolute call");

    decode("st #0x5555, *r2+", "3C 14 55 55");
    expect_ok(4);
    check(memop_is(pkt.wr_e, 2, AmPostInc, 1, 0, 0, 0
          ) && pkt.st_e.sel == StImm && pkt.st_k == 16'h5555, "constant store");

    decode("ld *r1(#5), t0", "40 04 82 05 00");
    expect_ok(5);
    check(memop_is(pkt.rd_c, 1, AmOffset, 0, 0, 0, 5) && pkt.regs.rd_ad == bits(RegR1), "offset");
    decode("ld *+r1(#5)%, t0", "40 04 93 05 00");
    check(memop_is(pkt.rd_c, 1, AmPreAdd, 1, 0, 1, 5) && pkt.regs.wr_ad == bits(RegR1), "pre-add");
    decode("ld *r6+(#-1), t0", "40 04 AC FF FF");
    check(memop_is(pkt.rd_c, 6, AmPostAdd, 1, 0, 0, 'hFFFF), "post-add");
    decode("ld *(#0x1234), t0", "40 04 B0 34 12");
    check(memop_is(pkt.rd_c, PtrAbs, AmAbs, 0, 0, 0, 'h1234) && pkt.regs.rd_ad == '0, "absolute");
    decode("ld *(#k) with ptr", "40 04 B2 34 12");
    expect_illegal(5);
    decode("ld *(#k) with pct", "40 04 B1 34 12");
    expect_illegal(5);
    decode("ld *sp(#3), t0", "40 04 C0 03 00");
    expect_ok(5);
    check(memop_is(pkt.rd_c, PtrSp, AmOffset, 0, 0, 0, 3) && pkt.regs.rd_ad == bits(RegSp),
          "sp relative");
    decode("Smem mode 13", "40 04 D0 03 00");
    expect_illegal(5);
    decode("long form mode 1", "40 04 12 03 00");
    expect_illegal(5);

    decode("st t0, *r1(#2)", "41 04 82 02 00");
    check(memop_is(pkt.wr_e, 1, AmOffset, 0, 0, 0, 2), "long st");
    decode("sth a1, *sp(#1)", "42 40 C0 01 00");
    check(pkt.shift.op == ShOpStore && memop_is(pkt.wr_e, PtrSp, AmOffset, 0, 0, 0, 1), "long sth");
    decode("ldl *(#0x40), a1", "43 01 B0 40 00");
    check(memop_is(pkt.rd_c, PtrAbs, AmAbs, 0, 1, 0, 'h40) && pkt.mov[0].wide, "long ldl");
    decode("stl a1, *r3(#4)", "44 01 86 04 00");
    check(memop_is(pkt.wr_e, 3, AmOffset, 0, 1, 0, 4), "long stl");
    decode("sub *(#9), a0", "45 10 B0 09 00");
    check(pkt.alu.fn == AluSub && memop_is(pkt.rd_c, PtrAbs, AmAbs, 0, 0, 0, 9), "long ALU");
    decode("add2 Lmem long", "46 00 86 04 00");
    check(pkt.alu.mode == AluModeDual && pkt.rd_c.wide && pkt.rd_c.k == 16'd4, "long dual");
    decode("mac *sp(#2), t0, a1", "47 42 C0 02 00");
    check(pkt.mac[0].valid && memop_is(pkt.rd_c, PtrSp, AmOffset, 0, 0, 0, 2), "long mac");
    decode("bnot #1, *(#0x20)", "48 C1 B0 20 00");
    expect_ok(5);
    check(pkt.bitop.kind == BitInvert && pkt.wr_e_is_rd_c && memop_is(
          pkt.wr_e, PtrAbs, AmAbs, 0, 0, 0, 'h20), "long bit op");

    decode("rptb.l 1000, +0x200", "49 E8 03 00 02");
    expect_ok(5);
    check(
        pkt.flow.kind == FlowRptb && pkt.flow.count == 16'd1000
          && pkt.flow.target == BasePc + 24'd5 + 24'h200,
        "long block repeat");

    decode("ldl #0x12345678, a2", "50 02 78 56 34 12");
    expect_ok(6);
    check(
        pkt.mov[0].valid && pkt.mov[0].dst == RegA2 && pkt.mov[0].src_sel == SrcImm
          && pkt.mov[0].wide && pkt.mov[0].k == 32'h12345678,
        "32-bit constant");
    decode("ldl #k32 zero field", "50 42 78 56 34 12");
    expect_illegal(6);

    decode("st #0xAAAA, *(#0x100)", "51 B0 00 01 AA AA");
    expect_ok(6);
    check(memop_is(pkt.wr_e, PtrAbs, AmAbs, 0, 0, 0, 'h100
          ) && pkt.st_e.sel == StImm && pkt.st_k == 16'hAAAA, "long constant store");
    decode("st #k short mode in long form", "51 02 00 01 AA AA");
    expect_illegal(6);
  endtask

  // ---------------------------------------------------------------------------
  // PAIRS
  // ---------------------------------------------------------------------------
  task automatic test_pairs();
    decode("mac *r2+, t0, a0 || ld *r3+, t1", "17 40 14 90 05 16");
    expect_ok(6);
    check(pkt.paired, "paired");
    check(memop_is(pkt.rd_c, 2, AmPostInc, 1, 0, 0, 0), "first on C");
    check(memop_is(pkt.rd_d, 3, AmPostInc, 1, 0, 0, 0), "second on D");
    check(
        pkt.mac[0].x_sel == SrcMemC && pkt.mov[1].valid && pkt.mov[1].src_sel == SrcMemD
          && pkt.mov[1].dst == RegT1 && !pkt.mov[0].valid,
        "sources follow ports");
    check(pkt.regs.wr_ad == (bits(RegR2) | bits(RegR3)), "two pointers");

    decode("ld *r1, t0 || bset #1, *r2", "10 04 02 9A 41 04");
    expect_ok(6);
    check(memop_is(pkt.rd_c, 2, AmNone, 0, 0, 0, 0) && pkt.wr_e_is_rd_c, "bit op keeps C");
    check(memop_is(pkt.rd_d, 1, AmNone, 0, 0, 0, 0) && pkt.mov[0].src_sel == SrcMemD,
          "load moves to D");
    check(pkt.wr_e.valid && !pkt.wr_f.valid, "write-back on E");

    decode("st t0, *r1 || st t1, *r2", "11 04 02 91 05 04");
    expect_ok(6);
    check(memop_is(pkt.wr_e, 1, AmNone, 0, 0, 0, 0) && pkt.st_e.src == RegT0, "first on E");
    check(memop_is(pkt.wr_f, 2, AmNone, 0, 0, 0, 0) && pkt.st_f.src == RegT1, "second on F");

    decode("st t0, *r1 || bset #1, *r2", "11 04 02 9A 41 04");
    expect_ok(6);
    check(memop_is(pkt.rd_c, 2, AmNone, 0, 0, 0, 0) && pkt.bitop.valid, "bit op reads on C");
    check(memop_is(pkt.wr_e, 1, AmNone, 0, 0, 0, 0) && pkt.st_e.sel == StReg, "store on E");
    check(memop_is(pkt.wr_f, 2, AmNone, 0, 0, 0, 0) && pkt.st_f.sel == StBit && !pkt.wr_e_is_rd_c,
          "write-back on F, written last");
    decode("ld *r1+, t0 || btst #2, *r3, TC2", "10 04 12 9A 22 06");
    expect_ok(6);
    check(memop_is(pkt.rd_c, 3, AmNone, 0, 0, 0, 0) && memop_is(pkt.rd_d, 1, AmPostInc, 1, 0, 0, 0
          ) && pkt.mov[0].src_sel == SrcMemD, "bit test keeps C");
    decode("st t0, *r1 || mov *r2+, *r3+", "11 04 02 9D 28 2C");
    expect_ok(6);
    check(memop_is(pkt.rd_c, 2, AmPostInc, 1, 0, 0, 0) && memop_is(
          pkt.wr_f, 3, AmPostInc, 1, 0, 0, 0) && pkt.st_f.sel == StMemC && pkt.st_e.sel == StReg,
          "memory move second");
    decode("mov *r1+, *r2+ || mov *r3+, *r4+", "1D 24 28 9D 2C 30");
    expect_illegal(6);
    decode("mov *r1+, *r2+ || bset", "1D 24 28 9A 41 08");
    expect_illegal(6);
    decode("bset || st t1, *r3", "1A 41 04 91 05 06");
    expect_ok(6);
    check(pkt.wr_e_is_rd_c && pkt.st_f.sel == StReg && pkt.wr_f.ptr == ptr_sel_e'(3),
          "store behind bit op on F");

    // One ALU and one shifter: every pair inside a unit is illegal, across units legal
    begin
      string names[5] = '{
          "add a1, a2",
          "add2 a0, a1",
          "cmpsel a2, a3, t0",
          "sfta a0, t1, a0",
          "exp a1, t2"
      };
      string first[5] = '{"08 06", "09 04", "0A B0", "0B 01", "0C 24"};
      string second[5] = '{"88 06", "89 04", "8A B0", "8B 01", "8C 24"};
      int unit[5] = '{0, 0, 0, 1, 1};
      for (int i = 0; i < 5; i++) begin
        for (int j = 0; j < 5; j++) begin
          if (i == j) continue;
          decode($sformatf("%s || %s", names[i], names[j]), {first[i], " ", second[j]});
          if (unit[i] == unit[j]) expect_illegal(4);
          else expect_ok(4);
        end
      end
    end

    decode("nop with P", "80");
    expect_illegal(1);
    decode("nop with P, then P", "80 80");
    expect_illegal(1);
    check(!pkt.paired, "a first instruction with P ends its packet");
    apply(1);
    check(pkt.valid, "without looking at the next byte");
    decode("too long", "30 04 01 00 90 05 02");
    expect_illegal(7);
    decode("nop || push", "00 8D 04");
    expect_illegal(3);
    decode("nop || rpt", "00 8F 04");
    expect_illegal(3);
    decode("nop || rptb", "00 A2 04 00");
    expect_illegal(4);
    decode("rpt 3 || mac", "0F 03 98 02 40");
    expect_ok(5);
    check(pkt.paired && pkt.flow.kind == FlowRpt && pkt.mac[0].valid, "rpt first");
    decode("nop || b", "00 A0 04 00");
    expect_illegal(4);
    decode("nop || reserved", "00 A4 00 00");
    expect_illegal(4);

    decode("add || sub", "08 06 88 1B");
    expect_illegal(4);
    decode("mpy || mpy", "18 00 00 98 02 40");
    expect_ok(6);
    check(pkt.mac[0].valid && pkt.mac[0].dst == 2'd0 && pkt.mac[1].valid && pkt.mac[1].dst == 2'd1,
          "two single MACs");
    decode("mpy t0, t1, a1 || macr", "18 02 40 98 62 00");
    expect_illegal(6);
    decode("mac2 || mpy, seven bytes", "36 09 2A 2E 98 02");
    check(pkt.fault == FaultIllegal && pkt.len == 4'd7, "three lanes");
    decode("sfta || exp", "0B 1E 8C 42");
    expect_illegal(4);
    decode("AU op || bit op", "1E 08 10 9A 0F 02");
    expect_illegal(6);
    decode("lda || lda", "28 00 00 A9 00 00");
    expect_illegal(6);
    decode("add a1, a2 || sfta a0, t0, a3", "08 06 8B 0C");
    expect_ok(4);
    check(pkt.alu.valid && pkt.shift.valid, "ALU and shifter");

    decode("mac2 || pop", "36 09 2A 2E 8E 00");
    expect_illegal(6);
    decode("mac *c || mac *c", "19 01 00 99 09 04");
    expect_illegal(6);
    decode("ld *r1, t0 || ld *r2, t0", "10 04 02 90 04 04");
    expect_illegal(6);
    decode("ld *r1+, t0 || st t1, *r1+", "10 04 12 91 05 12");
    expect_illegal(6);
    decode("lda r1 || ld *r1+", "29 00 00 90 04 12");
    expect_illegal(6);
    decode("lda r1 || ld *r1", "29 00 00 90 04 02");
    expect_ok(6);
    decode("cmpeq || btst TC1", "08 D3 9A 01 02");
    expect_illegal(5);
    decode("cmpeq || btst TC2", "08 D3 9A 21 02");
    expect_ok(5);
    check(pkt.regs.wr_w == bits(RegSt0), "both flags");
    decode("mac a0 || add a1", "18 00 00 88 06");
    expect_ok(5);
    check(pkt.regs.wr_w == (bits(RegA0) | bits(RegA2) | bits(RegSt0)), "OV0 and OV2, C");
    decode("add a1, a2 || mac a2", "08 06 98 04 00");
    expect_illegal(5);
    decode("ld #k, t0 || ld rptb", "22 01 00 90 1A 00");
    expect_illegal(6);

    decode("nop || mov t0, ssp user", "00 9C 04 12", WindowBytes, 1'b1);
    expect_fault(FaultPrivilege, 4);
    decode("nop || mov t0, ssp", "00 9C 04 12");
    expect_ok(4);
    check(pkt.regs.serialize, "ssp write serializes");

    decode("long || long", "40 04 82 05 00 C0 04 82 05 00");
    label = "pair over the window";
    apply(7);
    check(!pkt.valid, "not valid with 7 bytes");
    apply(8);
    expect_illegal(10);

    decode("mov r1, t0 || add r2, r3", "1C 09 04 9E 03 20");
    expect_ok(6);
    check(pkt.ptr_rd[0].valid && pkt.ptr_rd[0].ptr == 4'd1, "mov source first");
    check(pkt.ptr_rd[1].valid && pkt.ptr_rd[1].ptr == 4'd3, "AU destination");
    check(pkt.ptr_rd[2].valid && pkt.ptr_rd[2].ptr == 4'd2, "AU source");
    decode("add r2, r3 || mov r1, t0", "1E 03 20 9C 09 04");
    expect_ok(6);
    check(
        pkt.ptr_rd[0].ptr == 4'd3 && pkt.ptr_rd[1].ptr == 4'd2 && pkt.ptr_rd[2].valid
          && pkt.ptr_rd[2].ptr == 4'd1,
        "second instruction's pointer last");
  endtask

  // ---------------------------------------------------------------------------
  // FETCH FAULTS, PARTIAL WINDOWS AND BTB MARKS
  // ---------------------------------------------------------------------------
  task automatic test_fetch();
    decode("error on byte 0", "30 04 01 00");
    err[0] = FetchEcc;
    apply(1);
    expect_fault(FaultEcc, 1);

    decode("error inside", "30 04 01 00");
    err[2] = FetchBus;
    apply(3);
    expect_fault(FaultFetchBus, 4);

    decode("error on P byte", "08 06 88 1B");
    err[2] = FetchMpu;
    apply(3);
    expect_fault(FaultMpuFetch, 2);

    decode("error in second", "08 06 8B 0C");
    err[3] = FetchAccess;
    apply(4);
    expect_fault(FaultFetchAccess, 4);

    decode("error after non-pairable", "01 88");
    err[1] = FetchEcc;
    apply(2);
    expect_ok(1);

    decode("error after the packet", "08 06 00 00");
    err[3] = FetchEcc;
    apply();
    expect_ok(2);

    decode("fetch fault before illegal", "24 00 00");
    err[1] = FetchEcc;
    apply();
    expect_fault(FaultEcc, 3);

    decode("fetch fault before privilege", "06");
    err[0] = FetchMpu;
    apply(1, 1'b1);
    expect_fault(FaultMpuFetch, 1);

    // Partial windows of a pair
    decode("partial pair", "17 40 14 90 05 16");
    for (int count = 0; count <= WindowBytes; count++) begin
      apply(count);
      check(pkt.valid == (count >= 6), $sformatf("valid with %0d bytes", count));
    end
    decode("partial single", "17 40 14 10 05 16");
    for (int count = 0; count <= WindowBytes; count++) begin
      apply(count);
      check(pkt.valid == (count >= 4), $sformatf("single valid with %0d bytes", count));
    end
    decode("partial non-pairable", "21 00 01 90");
    for (int count = 0; count <= WindowBytes; count++) begin
      apply(count);
      check(pkt.valid == (count >= 3), $sformatf("call valid with %0d bytes", count));
    end

    decode("b with mark", "20 FC FF");
    mark[2] = 1'b1;
    apply(3);
    expect_ok(3);
    check(btb_taken && !btb_wrong && pkt.flow.pred_taken, "mark on the last byte");

    decode("bcc forward with mark", "34 01 40 00");
    mark[3] = 1'b1;
    apply(4);
    check(btb_taken && !btb_wrong && pkt.flow.pred_taken, "BTB predicts taken");

    decode("ret with mark", "01");
    mark[0] = 1'b1;
    apply(1);
    check(btb_taken && !btb_wrong, "ret marked");

    decode("mark inside b", "20 FC FF");
    mark[1] = 1'b1;
    apply(2);
    check(!pkt.valid && btb_wrong, "mark inside");

    decode("mark on pairable", "00 00");
    mark[0] = 1'b1;
    apply(1);
    check(!pkt.valid && btb_wrong, "pairable needs the next byte");

    decode("mark on push", "0D 04");
    mark[1] = 1'b1;
    apply(2);
    check(pkt.valid && btb_taken && btb_wrong, "no branch ends there");

    decode("mark after packet", "20 FC FF 00");
    mark[3] = 1'b1;
    apply(4);
    check(!btb_taken && !btb_wrong, "mark on the next packet");

    decode("mark inside pair", "08 06 8B 0C");
    mark[2] = 1'b1;
    apply(3);
    check(btb_wrong, "mark inside a pair");
  endtask

  // ---------------------------------------------------------------------------
  // FIELD SWEEPS
  // ---------------------------------------------------------------------------
  // A legal encoding and, per byte, the bits that are 0 fields
  typedef struct {
    string text;
    logic [7:0] zero[4];
  } zero_case_t;

  task automatic test_zero_fields();
    zero_case_t cases[$];
    cases.push_back('{"09 44", '{8'h00, 8'h03, 8'h00, 8'h00}});
    cases.push_back('{"0A B0", '{8'h00, 8'h01, 8'h00, 8'h00}});
    cases.push_back('{"0C 42", '{8'h00, 8'h01, 8'h00, 8'h00}});
    cases.push_back('{"0D 04", '{8'h00, 8'hC0, 8'h00, 8'h00}});
    cases.push_back('{"0E 04", '{8'h00, 8'hC0, 8'h00, 8'h00}});
    cases.push_back('{"10 04 00", '{8'h00, 8'h40, 8'h00, 8'h00}});
    cases.push_back('{"11 04 00", '{8'h00, 8'hC0, 8'h00, 8'h00}});
    cases.push_back('{"13 04 00", '{8'h00, 8'hC0, 8'h00, 8'h00}});
    cases.push_back('{"14 04 00", '{8'h00, 8'hC0, 8'h00, 8'h00}});
    cases.push_back('{"15 08 00", '{8'h00, 8'h01, 8'h00, 8'h00}});
    cases.push_back('{"16 10 00", '{8'h00, 8'h0F, 8'h00, 8'h00}});
    cases.push_back('{"17 40 00", '{8'h00, 8'h01, 8'h00, 8'h00}});
    cases.push_back('{"18 02 40", '{8'h00, 8'h01, 8'h3F, 8'h00}});
    cases.push_back('{"19 01 08", '{8'h00, 8'h00, 8'h01, 8'h00}});
    cases.push_back('{"1A 03 00", '{8'h00, 8'h10, 8'h00, 8'h00}});
    cases.push_back('{"1B 44 F8", '{8'h00, 8'h03, 8'h03, 8'h00}});
    cases.push_back('{"1C 04 0B", '{8'h00, 8'hC0, 8'hC0, 8'h00}});
    cases.push_back('{"1D 24 28", '{8'h00, 8'h01, 8'h01, 8'h00}});
    cases.push_back('{"1E 08 10", '{8'h00, 8'h00, 8'h0F, 8'h00}});
    cases.push_back('{"1F 02 90", '{8'h00, 8'h00, 8'h0F, 8'h00}});
    cases.push_back('{"23 40 9C", '{8'h00, 8'h1F, 8'h03, 8'h00}});
    cases.push_back('{"30 06 00 00", '{8'h00, 8'hC0, 8'h00, 8'h00}});
    cases.push_back('{"31 24 00 00", '{8'h00, 8'h01, 8'h00, 8'h00}});
    cases.push_back('{"36 09 2A 2E", '{8'h00, 8'h00, 8'h01, 8'h01}});
    cases.push_back('{"50 02 00 00 00 00", '{8'h00, 8'hC0, 8'h00, 8'h00}});
    cases.push_back('{"40 04 82 00 00", '{8'h00, 8'h40, 8'h00, 8'h00}});
    cases.push_back('{"41 04 82 00 00", '{8'h00, 8'hC0, 8'h00, 8'h00}});
    cases.push_back('{"43 04 82 00 00", '{8'h00, 8'hC0, 8'h00, 8'h00}});
    cases.push_back('{"44 04 82 00 00", '{8'h00, 8'hC0, 8'h00, 8'h00}});
    cases.push_back('{"45 08 82 00 00", '{8'h00, 8'h01, 8'h00, 8'h00}});
    cases.push_back('{"46 10 82 00 00", '{8'h00, 8'h0F, 8'h00, 8'h00}});
    cases.push_back('{"47 40 82 00 00", '{8'h00, 8'h01, 8'h00, 8'h00}});
    cases.push_back('{"48 03 82 00 00", '{8'h00, 8'h10, 8'h00, 8'h00}});

    foreach (cases[entry]) begin
      int length;
      decode({"zero fields of ", cases[entry].text}, cases[entry].text);
      length = table_length(int'(code[0]));
      expect_ok(length);
      for (int position = 0; position < 4; position++) begin
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          if (cases[entry].zero[position][bit_index]) begin
            label =
                $sformatf("%s with byte %0d bit %0d set", cases[entry].text, position, bit_index);
            code[position][bit_index] = 1'b1;
            apply();
            expect_illegal(length);
            code[position][bit_index] = 1'b0;
          end
        end
      end
    end
  endtask

  task automatic test_field_sweeps();
    // register indexes as source, destination and push
    for (int idx = 0; idx < 64; idx++) begin
      logic known;
      known = idx <= 'h2A || (idx >= 'h30 && idx <= 'h38);
      decode($sformatf("st %02h", idx), $sformatf("11 %02h 00", idx));
      check((pkt.fault == FaultNone) == known, "st source index");
      decode($sformatf("ld %02h", idx), $sformatf("10 %02h 00", idx));
      check((pkt.fault == FaultNone) == (known && idx != 'h2A), "ld destination index");
      if (known && idx != 'h2A) begin
        check(pkt.regs.wr_w[idx] && pkt.mov[0].dst == reg_idx_e'(idx), "ld destination");
        check(pkt.regs.serialize == (idx inside {'h12, 'h16, 'h17, ['h18 : 'h1F], 'h29}),
              "serializing destinations");
      end
      decode($sformatf("mov t0, %02h user", idx), $sformatf("1C 04 %02h", idx), WindowBytes, 1'b1);
      if (!known || idx == 'h2A) begin
        check(pkt.fault == FaultIllegal, "mov destination index");
      end else if (idx == 'h12 || idx == 'h29) begin
        check(pkt.fault == FaultPrivilege, "supervisor-only destination");
      end else begin
        check(pkt.fault == FaultNone, "user destination");
      end
      decode($sformatf("push %02h", idx), $sformatf("0D %02h", idx));
      check((pkt.fault == FaultNone) == known, "push index");
      if (known) begin
        check(
            pkt.wr_e.wide == (idx <= 3 || idx == 'h18 || (idx >= 'h1C && idx <= 'h1F)
                                || idx == 'h29),
            "wide registers push pairs");
        check(pkt.regs.serialize == (idx inside {['h18 : 'h1F], 'h2A}), "serializing reads");
      end
    end

    // Smem in the short and long forms
    for (int field = 0; field < 256; field++) begin
      int mode;
      int ptr;
      logic pct;
      logic steps;
      reg_mask_t expected;
      mode  = field >> 4;
      ptr   = (field >> 1) & 7;
      pct   = 1'(field & 1);
      steps = mode >= 1 && mode <= 7;
      decode($sformatf("short Smem %02h", field), $sformatf("10 04 %02h", field));
      if (mode > 7) begin
        expect_illegal(3);
      end else begin
        expect_ok(3);
        check(memop_is(
              pkt.rd_c, 4'(ptr), addr_mode_e'(mode), steps, 1'b0, pct && mode >= 1 && mode <= 6, '0
              ), "short Smem operand");
        expected = bits('h08 + ptr);
        if (mode inside {3, 4, 7}) expected |= bits(RegT0);
        if (mode inside {5, 6}) expected |= bits(RegT1);
        if (mode >= 1 && mode <= 6) expected |= bits(RegSt2) | bits('h20 + ptr) | bits('h30 + ptr);
        check(pkt.regs.rd_ad == expected, "short Smem AD reads");
        check(pkt.regs.wr_ad == (steps ? bits('h08 + ptr) : '0), "short Smem step");
      end

      decode($sformatf("long Smem %02h", field), $sformatf("40 04 %02h 21 43", field));
      if (mode inside {8, 9, 10} || (mode inside {11, 12} && (field & 'hF) == 0)) begin
        expect_ok(5);
        if (mode == 11) begin
          check(memop_is(pkt.rd_c, PtrAbs, AmAbs, 0, 0, 0, 'h4321), "absolute");
        end else if (mode == 12) begin
          check(memop_is(pkt.rd_c, PtrSp, AmOffset, 0, 0, 0, 'h4321), "sp offset");
        end else begin
          check(memop_is(
                pkt.rd_c, 4'(ptr), addr_mode_e'(mode), mode != 8, 1'b0, pct && mode != 8, 'h4321),
                "long Smem operand");
        end
      end else begin
        expect_illegal(5);
      end
    end

    // Xmem through mac Xmem, Cmem
    for (int field = 0; field < 256; field++) begin
      decode($sformatf("Xmem %02h", field), $sformatf("19 40 %02h", field));
      if ((field & 1) != 0 || (field >> 5) == 7) begin
        expect_illegal(3);
      end else begin
        expect_ok(3);
        check(memop_is(
              pkt.rd_c,
              4'((field >> 2) & 7),
              addr_mode_e'(field >> 5),
              (field >> 5) != 0,
              1'b0,
              ((field >> 1) & 1) != 0 && (field >> 5) != 0,
              '0
              ), "Xmem operand");
      end
    end

    // Cmem
    for (int field = 0; field < 8; field++) begin
      decode($sformatf("Cmem %0d", field), $sformatf("19 %02h 00", 'h40 | field));
      expect_ok(3);
      check(memop_is(
            pkt.rd_b,
            PtrC,
            addr_mode_e'(field & 3),
            (field & 3) != 0,
            1'b0,
            field >= 4 && (field & 3) != 0,
            '0
            ), "Cmem operand");
      check(pkt.regs.rd_ad[RegT0] == ((field & 3) == 3), "Cmem t0");
    end

    // Conditions
    for (int cond = 0; cond < 256; cond++) begin
      int   operand;
      int   test;
      logic legal;
      operand = cond >> 3;
      test = cond & 7;
      legal = operand < 4 || (operand < 16 && test <= 5) || (operand == 16 && test <= 6);
      decode($sformatf("bcc cond %02h", cond), $sformatf("34 %02h 10 00", cond));
      if (legal) begin
        expect_ok(4);
        check(pkt.flow.cond == 8'(cond) && pkt.flow.target == BasePc + 24'h10, "condition");
        if (operand < 4) begin
          check(pkt.regs.rd_r == (bits(operand) | (test >= 6 ? bits(RegSt0) : '0)), "acc operand");
        end else if (operand < 8) begin
          check(pkt.regs.rd_r == bits(RegT0 + operand - 4), "t operand");
        end else if (operand < 16) begin
          check(pkt.regs.rd_ad == bits(RegR0 + operand - 8
                ) && pkt.ptr_rd[0].valid && pkt.ptr_rd[0].ptr == 4'(operand - 8), "r operand");
        end else begin
          check(pkt.regs.rd_r == bits(RegSt0), "flag operand");
        end
      end else begin
        expect_illegal(4);
      end
    end

    // AU register numbers and functions
    for (int fn = 0; fn < 16; fn++) begin
      for (int dst = 0; dst < 16; dst++) begin
        for (int src = 0; src < 16; src++) begin
          decode($sformatf("AU %0d %0d %0d", fn, dst, src), $sformatf(
                 "1E %02h %02h", fn * 16 + dst, src * 16));
          check((pkt.fault == FaultNone) == (fn <= 8 && dst <= 13 && src <= 13), "X-stage AU op");
          decode($sformatf("AD %0d %0d %0d", fn, dst, src), $sformatf(
                 "1F %02h %02h", fn * 16 + dst, src * 16));
          check(
              (pkt.fault == FaultNone) == (fn <= 8 && (dst <= 7 || dst == 12 || dst == 13)
                                             && (src <= 9 || src == 12 || src == 13)),
              "AD-stage AU op");
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM WINDOWS
  // ---------------------------------------------------------------------------
  function automatic logic reg_known(input int idx);
    return idx <= 'h2A || (idx >= 'h30 && idx <= 'h38);
  endfunction

  // Packet length from the tables and P bits, without fetch errors
  function automatic int model_length();
    int first;
    int second;
    first = table_length(int'(code[0][6:0]));
    if (code[0][7] || !table_pairable(int'(code[0][6:0])) || !code[first][7]) return first;
    second = table_length(int'(code[first][6:0]));
    return first + second;
  endfunction

  task automatic test_random();
    packet_t   partial;
    reg_mask_t known;
    for (int idx = 0; idx < 64; idx++) known[idx] = reg_known(idx);

    for (int sample = 0; sample < RandomWindows; sample ++) begin
      int   valid_bytes;
      int   length;
      int   need;
      logic any_error;
      logic user_mode;
      logic marked;
      label = $sformatf("random %0d", sample);
      any_error = 1'b0;
      for (int index = 0; index < WindowBytes; index++) begin
        code[index] = 8'($urandom);
        err[index]  = ($urandom_range(0, 49) == 0) ? fetch_err_e'($urandom_range(1, 4)) : FetchOk;
        mark[index] = 1'b0;
      end
      if (sample % 4 == 0) code[0][7] = 1'b0;
      valid_bytes = $urandom_range(0, WindowBytes);
      marked = valid_bytes != 0 && $urandom_range(0, 9) == 0;
      if (marked) mark[valid_bytes-1] = 1'b1;
      user_mode = 1'($urandom);
      for (int index = 0; index < valid_bytes; index++) any_error |= err[index] != FetchOk;
      apply(valid_bytes, user_mode);

      check(!$isunknown(pkt) && !$isunknown(btb_taken) && !$isunknown(btb_wrong), "known outputs");
      if (pkt.valid) begin
        check(pkt.len >= 4'd1 && pkt.len <= 4'd12, "length range");
        if (!(pkt.fault inside {FaultEcc, FaultFetchBus, FaultMpuFetch, FaultFetchAccess})) begin
          need = int'(pkt.len) +
              ((table_pairable(int'(code[0][6:0])) && !code[0][7] && !pkt.paired) ? 1 : 0);
          check(valid_bytes >= (need > 8 ? 8 : need), "needed bytes present");
          length = model_length();
          check(int'(pkt.len) == length, $sformatf("model length %0d", length));
          check(pkt.paired == (length != table_length(int'(code[0][6:0]))), "model pairing");
        end
        check(pkt.pc == BasePc && pkt.user == user_mode, "header");
        if (pkt.fault == FaultNone) begin
          check(pkt.len <= 4'd6, "legal packet fits");
          check(!code[0][7], "legal packet has no P on its first byte");
          check(
              ((pkt.regs.rd_d | pkt.regs.rd_ad | pkt.regs.rd_r | pkt.regs.rd_x | pkt.regs.wr_ad
                  | pkt.regs.wr_w) & ~known) == '0,
              "masks name existing registers");
          check(!pkt.regs.wr_w[RegRptc] && !pkt.regs.wr_ad[RegRptc], "rptc never written");
          check(
              !user_mode || !(pkt.flow.kind inside {FlowReti, FlowIdle, FlowIsync, FlowEi, FlowDi}),
              "privilege");
          check(!user_mode || !(pkt.regs.wr_w[RegSsp] || pkt.regs.wr_w[RegVbr]),
                "privileged writes");
          check(!(pkt.mac[1].valid && !pkt.mac[0].valid), "lane 0 first");
          check(!(pkt.rd_d.valid && !pkt.rd_c.valid), "port C first");
          check(!(pkt.wr_f.valid && !pkt.wr_e.valid), "port E first");
          check(!any_error || !(valid_bytes >= 1 && err[0] != FetchOk), "byte 0 error faults");
        end else begin
          check(quiet(), "faulting packet has no effect from AD on");
        end

        // More bytes never change a packet that is already complete
        if (!marked) begin
          partial = pkt;
          apply(WindowBytes, user_mode);
          if (partial.fault == FaultNone) begin
            check(pkt == partial, "stable under more bytes");
          end else begin
            check(
                pkt.valid && pkt.len == partial.len && pkt.fault == partial.fault
                  && pkt.paired == partial.paired && quiet(),
                "fault stable under more bytes");
          end
        end
      end else begin
        check(valid_bytes < WindowBytes || marked, "full window always decodes");
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  initial begin
    passed = 0;
    failed = 0;
    window = '0;
    user   = 1'b0;
    sweep_opcodes();
    test_short();
    test_three();
    test_long();
    test_pairs();
    test_fetch();
    test_zero_fields();
    test_field_sweeps();
    test_random();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "decode checks failed");
    $finish;
  end

endmodule
