// Address generation unit against a reference written from the instruction set.
module tb_agu;

  import hii_pkg::*;

  localparam int unsigned DtcmWords = 32768;
  localparam int unsigned RandomPackets = 20000;

  logic clk;
  logic rst_n;
  packet_t ad_pkt_in;
  logic ad_advance;
  packet_t ad_pkt_out;
  logic ad_mmr;
  word_t t0;
  word_t t1;
  logic [1:0] t_par_bad;
  reg_idx_e par_reg;
  logic frame_bad;
  logic rd_par_bad;
  word_t st1;
  hii_core_pkg::w_writes_t w_writes;  // fixed positions, DU result slots first
  logic w_commit;
  logic flush;
  logic mispredict;
  ad_write_t [2:0][AdWrites-1:0] replay;
  reg_idx_e rd_idx;
  acc_t rd_val;

  hii_agu #(
      .DTCM_WORDS(DtcmWords)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .ad_pkt_i    (ad_pkt_in),
      .ad_advance_i(ad_advance),
      .ad_pkt_o    (ad_pkt_out),
      .ad_mmr_o    (ad_mmr),
      .par_reg_o   (par_reg),
      .frame_bad_o (frame_bad),
      .t0_i        (t0),
      .t1_i        (t1),
      .t_par_bad_i (t_par_bad),
      .st1_i       (st1),
      .w_writes_i  (w_writes),
      .w_commit_i  (w_commit),
      .flush_i     (flush),
      .mispredict_i(mispredict),
      .replay_i    (replay),
      .rd_idx_i    (rd_idx),
      .rd_val_o    (rd_val),
      .rd_par_bad_o(rd_par_bad)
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
  // REFERENCE STATE
  // ---------------------------------------------------------------------------
  int ref_spec[NumPtr];
  int ref_com[NumPtr];
  int ref_bsa[9];
  int ref_bk[9];
  int ref_st2;

  // Address arithmetic on plain integers, as the instruction set states it
  function automatic int circ_update(input int ptr, input int step, input int bsa, input int bk);
    int sum;
    sum = ptr + step;
    if (bk == 0) begin
      return sum & 16'hFFFF;
    end
    if (sum >= bsa + bk) begin
      return (sum - bk) & 16'hFFFF;
    end
    if (sum < bsa) begin
      return (sum + bk) & 16'hFFFF;
    end
    return sum & 16'hFFFF;
  endfunction

  // Add with the carry running from bit 15 towards bit 0
  function automatic int reverse_carry_add(input int ptr, input int offset);
    int carry;
    int result;
    carry = 0;
    result = 0;
    for (int index = 15; index >= 0; index--) begin
      int total;
      total = ((ptr >> index) & 1) + ((offset >> index) & 1) + carry;
      result |= (total & 1) << index;
      carry = total >> 1;
    end
    return result;
  endfunction

  function automatic int signed16(input int value);
    value = value & 16'hFFFF;
    return value >= 32768 ? value - 65536 : value;
  endfunction

  typedef struct {
    int  addr;
    int  ptr_after;
    bit  writes;
  } ref_gen_t;

  function automatic ref_gen_t ref_generate(input memop_t op, input int t0_value,
                                            input int t1_value);
    ref_gen_t result;
    int ptr;
    int ring;
    bit circular;
    int step;
    int size;
    int aligned;
    ptr = op.ptr < PtrAbs ? ref_spec[op.ptr] : 0;
    ring = op.ptr <= PtrIdxC ? int'(op.ptr) : -1;
    circular = ring >= 0 && (op.circ || ((ref_st2 >> ring) & 1) == 1);
    size = op.wide ? 2 : 1;
    aligned = op.wide ? ptr & 16'hFFFE : ptr;
    result.addr = ptr;
    result.ptr_after = ptr;
    result.writes = op.step;
    step = 0;
    case (op.mode)
      AmPostInc: step = size;
      AmPostDec: step = -size;
      AmPostT0: step = signed16(t0_value);
      AmPostSubT0: step = -signed16(t0_value);
      AmPostT1: step = signed16(t1_value);
      AmPostSubT1: step = -signed16(t1_value);
      AmPreAdd, AmPostAdd, AmOffset: step = signed16(op.k);
      default: ;
    endcase
    case (op.mode)
      AmNone: ;
      AmPostInc, AmPostDec, AmPostT0, AmPostSubT0, AmPostT1, AmPostSubT1, AmPostAdd:
      result.ptr_after = circular ? circ_update(ptr, step, ref_bsa[ring], ref_bk[ring]) :
          (ptr + step) & 16'hFFFF;
      AmPreAdd: begin
        result.ptr_after = circular ? circ_update(ptr, step, ref_bsa[ring], ref_bk[ring]) :
            (ptr + step) & 16'hFFFF;
        result.addr = result.ptr_after;
      end
      AmBitRev: result.ptr_after = reverse_carry_add(ptr, t0_value);
      AmOffset: result.addr = (ptr + step) & 16'hFFFF;
      AmAbs: result.addr = op.k;
      AmPush: begin
        result.ptr_after = (aligned - size) & 16'hFFFF;
        result.addr = result.ptr_after;
      end
      AmPop: begin
        result.addr = aligned;
        result.ptr_after = (aligned + size) & 16'hFFFF;
      end
      AmFrame: begin
        result.addr = ((ptr & 16'hFFFE) + op.k) & 16'hFFFF;
        result.ptr_after = result.addr;
      end
      default: ;
    endcase
    if (op.wide) begin
      result.addr = result.addr & 16'hFFFE;
    end
    return result;
  endfunction

  function automatic bit legal_address(input int addr);
    return addr < DtcmWords || (addr >= 'h8000 && addr <= 'h83FF) || addr >= 'hC000;
  endfunction

  // 16-bit AU operations from the instruction set
  function automatic int ref_au(input au_fn_e fn, input int dst, input int src, input bit sata);
    int value;
    int count;
    bit saturating;
    saturating = 0;
    count = src & 31;
    if (count >= 16) begin
      count -= 32;
    end
    case (fn)
      AuAdd: begin
        value = signed16(dst) + signed16(src);
        saturating = 1;
      end
      AuSub: begin
        value = signed16(dst) - signed16(src);
        saturating = 1;
      end
      AuNeg: begin
        value = -signed16(src);
        saturating = 1;
      end
      AuSfta: begin
        longint wide;
        wide = count >= 0 ? longint'(signed16(dst)) * (longint'(1) << count) :
            longint'(signed16(dst)) >>> (-count);
        // without SATA the shift wraps to 16 bits; with it the clamp below applies
        if (!sata) value = int'(wide & 64'hFFFF);
        else if (wide > 32767) value = 32768;
        else if (wide < -32768) value = -32769;
        else value = int'(wide);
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

  function automatic int au_ptr(input int au);
    if (au == 12) return PtrIdxC;
    if (au == 13) return PtrIdxSp;
    return au;
  endfunction

  // ---------------------------------------------------------------------------
  // DRIVERS
  // ---------------------------------------------------------------------------
  task automatic idle_inputs();
    ad_pkt_in = '0;
    ad_advance = 1'b0;
    w_writes = '0;
    w_commit = 1'b0;
    flush = 1'b0;
    mispredict = 1'b0;
    replay = '0;
  endtask

  // Commit register writes at W (both copies of a pointer), in the DU result
  // slots, which can name any register
  localparam int unsigned AnySlots = hii_core_pkg::WSlotAd;

  task automatic commit_regs(input reg_idx_e idx[$], input int values[$]);
    if (idx.size() > AnySlots) begin
      commit_regs(idx[AnySlots:$], values[AnySlots:$]);
      idx = idx[0:AnySlots-1];
      values = values[0:AnySlots-1];
    end
    @(negedge clk);
    idle_inputs();
    w_commit = 1'b1;
    foreach (idx[entry]) begin
      w_writes[entry].valid = 1'b1;
      w_writes[entry].idx = idx[entry];
      w_writes[entry].value = acc_t'(values[entry]);
      if (idx[entry] >= RegR0 && idx[entry] <= RegSsp) begin
        ref_spec[idx[entry]-RegR0] = values[entry] & 16'hFFFF;
        ref_com[idx[entry]-RegR0] = values[entry] & 16'hFFFF;
      end else if (idx[entry] >= RegBk0 && idx[entry] <= RegBkc) begin
        ref_bk[idx[entry]-RegBk0] = values[entry] & 16'hFFFF;
      end else if (idx[entry] >= RegBsa0 && idx[entry] <= RegBsac) begin
        ref_bsa[idx[entry]-RegBsa0] = values[entry] & 16'hFFFF;
      end else if (idx[entry] == RegSt2) begin
        ref_st2 = values[entry] & 16'h01FF;
      end
    end
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  task automatic commit_one(input reg_idx_e idx, input int value);
    reg_idx_e idxs[$];
    int values[$];
    idxs.push_back(idx);
    values.push_back(value);
    commit_regs(idxs, values);
  endtask

  // Read the speculative file through three captured pointer reads
  task automatic check_spec_file(input string what);
    for (int base = 0; base < NumPtr; base += PtrReads) begin
      @(negedge clk);
      idle_inputs();
      ad_pkt_in.valid = 1'b1;
      for (int slot = 0; slot < PtrReads; slot++) begin
        ad_pkt_in.ptr_rd[slot].valid = base + slot < NumPtr;
        ad_pkt_in.ptr_rd[slot].ptr = 4'((base + slot) % NumPtr);
      end
      #1;
      for (int slot = 0; slot < PtrReads && base + slot < NumPtr; slot++) begin
        check(int'(ad_pkt_out.ptr_rd[slot].value) == ref_spec[base+slot],
              $sformatf("%s: speculative ptr %0d = %h, expected %h", what, base + slot,
                        ad_pkt_out.ptr_rd[slot].value, ref_spec[base+slot]));
      end
    end
    @(negedge clk);
    idle_inputs();
  endtask

  // Upset of one stored parity bit, written into the unit between clock edges
  task automatic flip_stored_parity(input reg_idx_e idx, input bit committed);
    int index;
    @(negedge clk);
    if (idx >= RegR0 && idx <= RegSsp) begin
      index = idx - RegR0;
      if (committed) dut.com_par_q[index] = ~dut.com_par_q[index];
      else dut.spec_par_q[index] = ~dut.spec_par_q[index];
    end else if (idx >= RegBk0 && idx <= RegBkc) begin
      index = idx - RegBk0;
      dut.bk_par_q[index] = ~dut.bk_par_q[index];
    end else if (idx >= RegBsa0 && idx <= RegBsac) begin
      index = idx - RegBsa0;
      dut.bsa_par_q[index] = ~dut.bsa_par_q[index];
    end else if (idx == RegSt2) begin
      dut.st2_par_q[0] = ~dut.st2_par_q[0];
    end
  endtask

  function automatic bit no_pointer_writes(input ad_write_t [AdWrites-1:0] writes);
    foreach (writes[slot]) begin
      if (writes[slot].valid) return 0;
    end
    return 1;
  endfunction

  task automatic check_committed(input string what);
    for (int index = 0; index < NumPtr; index++) begin
      rd_idx = reg_idx_e'(RegR0 + index);
      #1;
      check(int'(rd_val) == ref_com[index],
            $sformatf("%s: committed ptr %0d = %h, expected %h", what, index, rd_val,
                      ref_com[index]));
    end
  endtask

  // Drive a packet in AD, compare addresses, writes and faults, advance it
  task automatic run_packet(input packet_t pkt, input bit advance, input string what);
    memop_t ops[5];
    ref_gen_t gens[5];
    ad_write_t expected[$];
    bit bad_address;
    bit mmr;
    bit ccall;
    fault_e expected_fault;

    @(negedge clk);
    ad_pkt_in = pkt;
    ad_advance = advance;
    ops = '{pkt.rd_b, pkt.rd_c, pkt.rd_d, pkt.wr_e, pkt.wr_f};
    bad_address = 0;
    mmr = 0;
    for (int op = 0; op < 5; op++) begin
      gens[op] = ref_generate(ops[op], int'(t0), int'(t1));
      if (op == 3 && pkt.wr_e_is_rd_c) begin
        gens[op].addr = gens[1].addr;
        continue;
      end
      if (ops[op].valid) begin
        bad_address |= !legal_address(gens[op].addr);
        mmr |= gens[op].addr >= 'h8000 && gens[op].addr <= 'h83FF;
      end
      if (ops[op].valid && gens[op].writes && ops[op].ptr < PtrAbs) begin
        ad_write_t write;
        write.valid = 1'b1;
        write.ptr = ops[op].ptr;
        write.value = word_t'(gens[op].ptr_after);
        expected.push_back(write);
      end
    end
    if (pkt.adop.valid) begin
      int src;
      ad_write_t write;
      if (pkt.adop.src_imm) src = pkt.adop.k;
      else if (pkt.adop.src >= 8 && pkt.adop.src <= 11)
        src = pkt.adop.src == 8 ? int'(t0) : pkt.adop.src == 9 ? int'(t1) : 0;
      else src = ref_spec[au_ptr(pkt.adop.src)];
      write.valid = 1'b1;
      write.ptr = 4'(au_ptr(pkt.adop.dst));
      write.value = word_t'(ref_au(pkt.adop.fn, ref_spec[au_ptr(pkt.adop.dst)], src,
                                   st1[St1Sata]));
      expected.push_back(write);
    end
    // The frame of a ccall faults only in R, once the ccall is found taken
    ccall = pkt.flow.kind == FlowCcall;
    expected_fault = pkt.fault != FaultNone ? pkt.fault :
        bad_address && !ccall ? FaultDataAccess : FaultNone;
    #1;

    check(frame_bad == (ccall && bad_address),
          $sformatf("%s: frame_bad %b, expected %b", what, frame_bad, ccall && bad_address));

    check(ad_pkt_out.fault == expected_fault,
          $sformatf("%s: fault %s, expected %s", what, ad_pkt_out.fault.name(),
                    expected_fault.name()));
    check(ad_mmr == mmr, $sformatf("%s: mmr %b, expected %b", what, ad_mmr, mmr));
    for (int op = 0; op < 5; op++) begin
      daddr_t got;
      got = op == 0 ? ad_pkt_out.rd_b.addr : op == 1 ? ad_pkt_out.rd_c.addr :
          op == 2 ? ad_pkt_out.rd_d.addr : op == 3 ? ad_pkt_out.wr_e.addr :
          ad_pkt_out.wr_f.addr;
      if (ops[op].valid) begin
        check(int'(got) == gens[op].addr,
              $sformatf("%s: operand %0d mode %s ptr %0d addr %h, expected %h", what, op,
                        ops[op].mode.name(), ops[op].ptr, got, gens[op].addr));
      end
    end
    if (expected_fault != FaultNone) begin
      expected.delete();
    end
    for (int slot = 0; slot < AdWrites; slot++) begin
      if (slot < expected.size()) begin
        check(ad_pkt_out.ad_wr[slot] == expected[slot],
              $sformatf("%s: ad_wr[%0d] %0d:%h v%b, expected %0d:%h", what, slot,
                        ad_pkt_out.ad_wr[slot].ptr, ad_pkt_out.ad_wr[slot].value,
                        ad_pkt_out.ad_wr[slot].valid, expected[slot].ptr, expected[slot].value));
      end else begin
        check(!ad_pkt_out.ad_wr[slot].valid, $sformatf("%s: ad_wr[%0d] not expected", what, slot));
      end
    end
    for (int slot = 0; slot < PtrReads; slot++) begin
      if (pkt.ptr_rd[slot].valid) begin
        check(int'(ad_pkt_out.ptr_rd[slot].value) == ref_spec[pkt.ptr_rd[slot].ptr],
              $sformatf("%s: captured ptr %0d", what, pkt.ptr_rd[slot].ptr));
      end
    end
    @(posedge clk);
    #1;
    // A ccall's sp step waits for R
    if (advance && !ccall) begin
      foreach (expected[index]) begin
        ref_spec[expected[index].ptr] = int'(expected[index].value);
      end
    end
    idle_inputs();
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM OPERANDS
  // ---------------------------------------------------------------------------
  function automatic memop_t random_memop(input bit coefficient, input int ptr_choice);
    memop_t op;
    int mode;
    op = '0;
    op.valid = 1'b1;
    op.wide = $urandom_range(0, 3) == 0;
    op.circ = $urandom_range(0, 1);
    op.k = word_t'($urandom_range(0, 65535));
    if (coefficient) begin
      op.ptr = PtrC;
      mode = $urandom_range(0, 3);
    end else begin
      op.ptr = ptr_sel_e'(ptr_choice);
      mode = $urandom_range(0, 12);
    end
    unique case (mode)
      0: op.mode = AmNone;
      1: op.mode = AmPostInc;
      2: op.mode = AmPostDec;
      3: op.mode = AmPostT0;
      4: op.mode = AmPostSubT0;
      5: op.mode = AmPostT1;
      6: op.mode = AmPostSubT1;
      7: op.mode = AmBitRev;
      8: op.mode = AmOffset;
      9: op.mode = AmPreAdd;
      10: op.mode = AmPostAdd;
      11: begin
        op.mode = AmAbs;
        op.ptr = PtrAbs;
        op.circ = 1'b0;
      end
      default: begin
        op.mode = AmOffset;
        op.ptr = PtrSp;
        op.circ = 1'b0;
      end
    endcase
    op.step = !(op.mode inside {AmNone, AmOffset, AmAbs});
    return op;
  endfunction

  // Pointers near a random circular buffer, with small k for legal addresses
  task automatic randomize_state();
    reg_idx_e idxs[$];
    int values[$];
    for (int ring = 0; ring < 9; ring++) begin
      int bsa;
      int bk;
      bk = $urandom_range(0, 4) == 0 ? 0 : $urandom_range(1, 64);
      bsa = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, DtcmWords - 100);
      idxs.push_back(reg_idx_e'(RegBsa0 + ring));
      values.push_back(bsa);
      idxs.push_back(reg_idx_e'(RegBk0 + ring));
      values.push_back(bk);
    end
    idxs.push_back(RegSt2);
    values.push_back($urandom_range(0, 511));
    commit_regs(idxs, values);
    idxs.delete();
    values.delete();
    for (int ptr = 0; ptr < NumPtr; ptr++) begin
      int ring;
      int value;
      ring = ptr <= 8 ? ptr : 0;
      value = ref_bk[ring] > 0 ? ref_bsa[ring] + $urandom_range(0, ref_bk[ring] - 1) :
          $urandom_range(0, 65535);
      if ($urandom_range(0, 7) == 0) value = $urandom_range(0, 65535);
      idxs.push_back(reg_idx_e'(RegR0 + ptr));
      values.push_back(value);
    end
    commit_regs(idxs, values);
  endtask

  function automatic word_t random_offset();
    unique case ($urandom_range(0, 3))
      0: return word_t'($urandom_range(0, 64));
      1: return word_t'(-$urandom_range(0, 64));
      2: return 16'h8000;
      default: return word_t'($urandom_range(0, 65535));
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic test_random_single();
    for (int count = 0; count < RandomPackets; count++) begin
      packet_t pkt;
      int which;
      if (count % 500 == 0) begin
        randomize_state();
      end
      t0 = random_offset();
      t1 = random_offset();
      st1 = word_t'($urandom_range(0, 65535));
      pkt = '0;
      pkt.valid = 1'b1;
      which = $urandom_range(0, 4);
      unique case (which)
        0: pkt.rd_b = random_memop(1, 0);
        1: pkt.rd_c = random_memop(0, $urandom_range(0, 7));
        2: pkt.rd_d = random_memop(0, $urandom_range(0, 7));
        3: pkt.wr_e = random_memop(0, $urandom_range(0, 7));
        default: pkt.wr_f = random_memop(0, $urandom_range(0, 7));
      endcase
      run_packet(pkt, $urandom_range(0, 3) != 0, $sformatf("random single %0d", count));
    end
    check_spec_file("after random single");
  endtask

  // Up to three operands on distinct pointers, maybe with an AD AU op
  task automatic test_random_multi();
    for (int count = 0; count < RandomPackets / 2; count++) begin
      packet_t pkt;
      int ptrs[$];
      if (count % 500 == 0) begin
        randomize_state();
      end
      t0 = random_offset();
      t1 = random_offset();
      st1 = word_t'($urandom_range(0, 65535));
      for (int index = 0; index < 8; index++) ptrs.push_back(index);
      ptrs.shuffle();
      pkt = '0;
      pkt.valid = 1'b1;
      if ($urandom_range(0, 1)) pkt.rd_b = random_memop(1, 0);
      if ($urandom_range(0, 1)) pkt.rd_c = random_memop(0, ptrs[0]);
      if ($urandom_range(0, 1)) pkt.rd_d = random_memop(0, ptrs[1]);
      if ($urandom_range(0, 3) == 0) begin
        pkt.wr_e_is_rd_c = pkt.rd_c.valid;
        pkt.wr_e = pkt.rd_c;
        pkt.wr_e.step = 1'b0;
      end else if ($urandom_range(0, 2) == 0) begin
        pkt.wr_e = random_memop(0, ptrs[2]);
      end
      if ($urandom_range(0, 2) == 0 && 32'(pkt.rd_b.step) + 32'(pkt.rd_c.step) +
          32'(pkt.rd_d.step) + 32'(pkt.wr_e.step) < AdWrites) begin
        pkt.adop.valid = 1'b1;
        pkt.adop.fn = au_fn_e'($urandom_range(0, 8));
        pkt.adop.dst = 4'(ptrs[3]);
        pkt.adop.src_imm = $urandom_range(0, 1);
        pkt.adop.src = 4'($urandom_range(0, 13));
        if (pkt.adop.src inside {4'd10, 4'd11}) pkt.adop.src = 4'd8;
        pkt.adop.k = random_offset();
      end
      // Pointers used as data by X
      for (int slot = 0; slot < PtrReads; slot++) begin
        pkt.ptr_rd[slot].valid = $urandom_range(0, 1);
        pkt.ptr_rd[slot].ptr = 4'($urandom_range(0, NumPtr - 1));
      end
      run_packet(pkt, $urandom_range(0, 3) != 0, $sformatf("random multi %0d", count));
    end
    check_spec_file("after random multi");
  endtask

  // Captured pointer reads give the values prior the packet
  task automatic test_capture_before();
    packet_t pkt;
    randomize_state();
    pkt = '0;
    pkt.valid = 1'b1;
    pkt.rd_c = random_memop(0, 2);
    pkt.rd_c.mode = AmPostInc;
    pkt.rd_c.step = 1'b1;
    pkt.rd_c.circ = 1'b0;
    pkt.ptr_rd[0].valid = 1'b1;
    pkt.ptr_rd[0].ptr = 4'd2;
    @(negedge clk);
    ad_pkt_in = pkt;
    #1;
    check(int'(ad_pkt_out.ptr_rd[0].value) == ref_spec[2], "capture: r2 before the step");
    idle_inputs();
  endtask

  task automatic test_circular_directed();
    packet_t pkt;
    int bsa_values[3] = '{'h0100, 0, DtcmWords - 16};
    foreach (bsa_values[which]) begin
      commit_one(RegBsa5, bsa_values[which]);
      commit_one(RegBk5, 10);
      commit_one(RegSt2, 0);
      // Walk up across the top and down across the bottom, with '%'
      commit_one(RegR5, bsa_values[which] + 8);
      for (int index = 0; index < 25; index++) begin
        pkt = '0;
        pkt.valid = 1'b1;
        pkt.rd_c.valid = 1'b1;
        pkt.rd_c.ptr = ptr_sel_e'(5);
        pkt.rd_c.mode = index < 12 ? AmPostInc : AmPostDec;
        pkt.rd_c.circ = 1'b1;
        pkt.rd_c.step = 1'b1;
        run_packet(pkt, 1, $sformatf("circular walk base %h step %0d", bsa_values[which], index));
        check(ref_spec[5] >= bsa_values[which] && ref_spec[5] < bsa_values[which] + 10,
              $sformatf("circular walk stays in the buffer (%h)", ref_spec[5]));
      end
      // Through st2 with t0 steps of +-bk and a wide step
      commit_one(RegSt2, 1 << 5);
      t0 = 16'd10;
      for (int index = 0; index < 6; index++) begin
        pkt = '0;
        pkt.valid = 1'b1;
        pkt.rd_c.valid = 1'b1;
        pkt.rd_c.ptr = ptr_sel_e'(5);
        pkt.rd_c.mode = index[0] ? AmPostSubT0 : AmPostT0;
        pkt.rd_c.step = 1'b1;
        run_packet(pkt, 1, "circular st2 t0 step of bk");
        pkt.rd_c.mode = index[0] ? AmPostDec : AmPostInc;
        pkt.rd_c.wide = 1'b1;
        run_packet(pkt, 1, "circular wide step");
      end
    end
    commit_one(RegSt2, 0);
  endtask

  // Radix-2 FFT orders with t0 = N/2 on a buffer aligned to N words
  task automatic test_bit_reverse();
    int sizes[4] = '{8, 16, 256, 1024};
    foreach (sizes[which]) begin
      int size;
      int base;
      size = sizes[which];
      base = 'h2000;
      commit_one(RegR3, base);
      commit_one(RegSt2, 'h1FF);
      t0 = word_t'(size / 2);
      for (int index = 0; index < size; index++) begin
        packet_t pkt;
        int reversed;
        int expected;
        reversed = 0;
        for (int bit_index = 0; bit_index < $clog2(size); bit_index++) begin
          reversed |= ((index >> bit_index) & 1) << ($clog2(size) - 1 - bit_index);
        end
        expected = base + reversed;
        pkt = '0;
        pkt.valid = 1'b1;
        pkt.rd_d.valid = 1'b1;
        pkt.rd_d.ptr = ptr_sel_e'(3);
        pkt.rd_d.mode = AmBitRev;
        pkt.rd_d.circ = 1'b1;
        pkt.rd_d.step = 1'b1;
        check(ref_spec[3] == expected, $sformatf("fft %0d: access %0d at %h, expected %h", size,
                                                 index, ref_spec[3], expected));
        run_packet(pkt, 1, $sformatf("bit-reversed fft %0d", size));
      end
    end
    commit_one(RegSt2, 0);
  endtask

  task automatic test_stack_modes();
    int sp_values[4] = '{'h1000, 'h1001, 'h0001, DtcmWords};
    foreach (sp_values[which]) begin
      for (int wide = 0; wide < 2; wide++) begin
        packet_t pkt;
        commit_one(RegSp, sp_values[which]);
        commit_one(RegSsp, sp_values[which] ^ 1);
        // push then pop
        pkt = '0;
        pkt.valid = 1'b1;
        pkt.wr_e.valid = 1'b1;
        pkt.wr_e.wide = 1'(wide);
        pkt.wr_e.ptr = PtrSp;
        pkt.wr_e.mode = AmPush;
        pkt.wr_e.step = 1'b1;
        run_packet(pkt, 1, $sformatf("push wide %0d sp %h", wide, sp_values[which]));
        pkt = '0;
        pkt.valid = 1'b1;
        pkt.rd_c.valid = 1'b1;
        pkt.rd_c.wide = 1'(wide);
        pkt.rd_c.ptr = PtrSp;
        pkt.rd_c.mode = AmPop;
        pkt.rd_c.step = 1'b1;
        run_packet(pkt, 1, $sformatf("pop wide %0d", wide));
        // call frame on sp, return frame on ssp
        pkt = '0;
        pkt.valid = 1'b1;
        pkt.wr_e.valid = 1'b1;
        pkt.wr_e.wide = 1'b1;
        pkt.wr_e.ptr = PtrSp;
        pkt.wr_e.mode = AmFrame;
        pkt.wr_e.k = -16'sd4;
        pkt.wr_e.step = 1'b1;
        pkt.wr_f = pkt.wr_e;
        pkt.wr_f.k = -16'sd2;
        pkt.wr_f.step = 1'b0;
        run_packet(pkt, 1, "call frame");
        pkt.flow.kind = FlowCcall;
        run_packet(pkt, 1, "ccall frame");
        pkt = '0;
        pkt.valid = 1'b1;
        pkt.rd_c.valid = 1'b1;
        pkt.rd_c.wide = 1'b1;
        pkt.rd_c.ptr = PtrSsp;
        pkt.rd_c.mode = AmFrame;
        pkt.rd_c.k = 16'd0;
        pkt.rd_d = pkt.rd_c;
        pkt.rd_d.k = 16'd2;
        pkt.adop.valid = 1'b0;
        run_packet(pkt, 1, "return frame");
      end
    end
  endtask

  // A ccall's frame outside every data region raises no fault here, and its sp step leaves the
  // speculative file alone
  task automatic test_ccall_frames();
    int sp_values[6] = '{'hA000, 'hC002, 'h8004, 'h0004, DtcmWords + 4, 'hFFFF};
    foreach (sp_values[which]) begin
      packet_t pkt;
      commit_one(RegSp, sp_values[which]);
      pkt = '0;
      pkt.valid = 1'b1;
      pkt.flow.kind = FlowCcall;
      pkt.wr_e.valid = 1'b1;
      pkt.wr_e.wide = 1'b1;
      pkt.wr_e.ptr = PtrSp;
      pkt.wr_e.mode = AmFrame;
      pkt.wr_e.k = -16'sd4;
      pkt.wr_e.step = 1'b1;
      pkt.wr_f = pkt.wr_e;
      pkt.wr_f.k = -16'sd2;
      pkt.wr_f.step = 1'b0;
      run_packet(pkt, 1, $sformatf("ccall frame sp %h", sp_values[which]));
      check_spec_file($sformatf("after ccall frame sp %h", sp_values[which]));
      pkt.fault = FaultIllegal;
      run_packet(pkt, 1, $sformatf("faulting ccall frame sp %h", sp_values[which]));
    end
  endtask

  task automatic test_address_ranges();
    int addresses[12] = '{0, DtcmWords - 1, DtcmWords, 'h7FFF, 'h8000, 'h83FF, 'h8400, 'hBFFF,
                          'hC000, 'hFFFF, 'h9000, 'h4000};
    foreach (addresses[which]) begin
      packet_t pkt;
      pkt = '0;
      pkt.valid = 1'b1;
      pkt.rd_d.valid = 1'b1;
      pkt.rd_d.ptr = PtrAbs;
      pkt.rd_d.mode = AmAbs;
      pkt.rd_d.k = word_t'(addresses[which]);
      run_packet(pkt, 1, $sformatf("absolute %h", addresses[which]));
      pkt.fault = FaultIllegal;
      run_packet(pkt, 1, "earlier fault kept");
    end
  endtask

  // Flush restores the committed copy, mispredict the committed copy overlaid
  // by the AD writes of the packets that stay
  task automatic test_restores();
    for (int round = 0; round < 200; round++) begin
      int prior_com[NumPtr];
      ad_write_t [2:0][AdWrites-1:0] kept;
      bit do_mispredict;
      randomize_state();
      for (int count = 0; count < 6; count++) begin
        packet_t pkt;
        pkt = '0;
        pkt.valid = 1'b1;
        pkt.rd_c = random_memop(0, $urandom_range(0, 7));
        pkt.rd_c.wide = 1'b0;
        run_packet(pkt, 1, "restore setup");
      end
      prior_com = ref_com;
      do_mispredict = $urandom_range(0, 1);
      kept = '0;
      for (int stage = 0; stage < 3; stage++) begin
        for (int slot = 0; slot < AdWrites; slot++) begin
          kept[stage][slot].valid = $urandom_range(0, 1);
          kept[stage][slot].ptr = 4'($urandom_range(0, NumPtr - 1));
          kept[stage][slot].value = word_t'($urandom_range(0, 65535));
        end
      end
      @(negedge clk);
      idle_inputs();
      // A W commit in the same cycle lands first
      w_commit = $urandom_range(0, 1);
      w_writes[0].valid = 1'b1;
      w_writes[0].idx = reg_idx_e'(RegR0 + $urandom_range(0, NumPtr - 1));
      w_writes[0].value = acc_t'($urandom_range(0, 65535));
      if (w_commit) begin
        ref_com[w_writes[0].idx-RegR0] = int'(w_writes[0].value);
      end
      ad_pkt_in.valid = 1'b1;
      ad_pkt_in.rd_c = random_memop(0, 1);
      ad_advance = 1'b1;
      if (do_mispredict) begin
        mispredict = 1'b1;
        replay = kept;
      end else begin
        flush = 1'b1;
      end
      @(posedge clk);
      #1;
      idle_inputs();
      ref_spec = ref_com;
      if (do_mispredict) begin
        for (int stage = 0; stage < 3; stage++) begin
          for (int slot = 0; slot < AdWrites; slot++) begin
            if (kept[stage][slot].valid) begin
              ref_spec[kept[stage][slot].ptr] = int'(kept[stage][slot].value);
            end
          end
        end
      end
      check_spec_file(do_mispredict ? "mispredict restore" : "flush restore");
      check_committed("restore");
      prior_com = prior_com;
    end
  endtask

  // The echo of the committing packet's own AD write leaves a newer
  // speculative value alone, other W writes go to both copies
  task automatic test_commit_echo();
    packet_t pkt;
    commit_one(RegR1, 'h100);
    pkt = '0;
    pkt.valid = 1'b1;
    pkt.rd_c.valid = 1'b1;
    pkt.rd_c.ptr = ptr_sel_e'(1);
    pkt.rd_c.mode = AmPostInc;
    pkt.rd_c.step = 1'b1;
    run_packet(pkt, 1, "echo first step");
    run_packet(pkt, 1, "echo second step");
    @(negedge clk);
    idle_inputs();
    w_commit = 1'b1;
    w_writes[0].valid = 1'b1;
    w_writes[0].idx = RegR1;
    w_writes[0].value = acc_t'('h101);
    replay[0][0].valid = 1'b1;
    replay[0][0].ptr = 4'd1;
    replay[0][0].value = 16'h0101;
    @(posedge clk);
    #1;
    idle_inputs();
    ref_com[1] = 'h101;
    check_spec_file("echo keeps the newer speculative value");
    check_committed("echo commits");
    commit_one(RegR1, 'h5555);
    check_spec_file("a load result writes both copies");
    // One packet writing sp both in AD and from X: the last bus entry decides
    // in both copies
    commit_one(RegSp, 'h0200);
    pkt = '0;
    pkt.valid = 1'b1;
    pkt.rd_c.valid = 1'b1;
    pkt.rd_c.ptr = PtrSp;
    pkt.rd_c.mode = AmPop;
    pkt.rd_c.step = 1'b1;
    run_packet(pkt, 1, "pop sp");
    for (int order = 0; order < 2; order++) begin
      @(negedge clk);
      idle_inputs();
      w_commit = 1'b1;
      w_writes[order].valid = 1'b1;
      w_writes[order].idx = RegSp;
      w_writes[order].value = acc_t'('h1234);
      w_writes[1-order].valid = 1'b1;
      w_writes[1-order].idx = RegSp;
      w_writes[1-order].value = acc_t'(ref_spec[PtrIdxSp]);
      replay[0][0].valid = 1'b1;
      replay[0][0].ptr = PtrIdxSp;
      replay[0][0].value = word_t'(ref_spec[PtrIdxSp]);
      @(posedge clk);
      #1;
      idle_inputs();
      if (order == 1) begin
        ref_spec[PtrIdxSp] = 'h1234;
      end
      ref_com[PtrIdxSp] = ref_spec[PtrIdxSp];
      check_spec_file($sformatf("pop sp, loaded value %s", order ? "last" : "first"));
      check_committed("pop sp");
      commit_one(RegSp, 'h0201);
    end
  endtask

  task automatic test_parity();
    reg_idx_e targets[6] = '{RegR3, RegC, RegSp, RegBk3, RegBsa3, RegSt2};
    foreach (targets[which]) begin
      packet_t pkt;
      int prior;
      randomize_state();
      commit_one(RegBk3, 16);
      commit_one(RegBsa3, 'h400);
      commit_one(RegR3, 'h404);
      commit_one(RegSt2, 0);
      flip_stored_parity(targets[which], 1'b0);
      pkt = '0;
      pkt.valid = 1'b1;
      pkt.rd_c.valid = 1'b1;
      pkt.rd_c.ptr = targets[which] == RegC ? PtrC : targets[which] == RegSp ? PtrSp :
          ptr_sel_e'(3);
      pkt.rd_c.mode = AmPostInc;
      // st2 is checked on a non-circular update too
      pkt.rd_c.circ = targets[which] != RegSt2;
      pkt.rd_c.step = 1'b1;
      prior = ref_spec[pkt.rd_c.ptr];
      @(negedge clk);
      ad_pkt_in = pkt;
      ad_advance = 1'b1;
      #1;
      check(ad_pkt_out.fault == FaultParity,
            $sformatf("parity %s: fault %s", targets[which].name(), ad_pkt_out.fault.name()));
      check(par_reg == targets[which],
            $sformatf("parity %s: reported %s", targets[which].name(), par_reg.name()));
      check(no_pointer_writes(ad_pkt_out.ad_wr), "parity: no pointer writes");
      @(posedge clk);
      #1;
      idle_inputs();
      check_spec_file("parity blocks the speculative write");
      check(ref_spec[pkt.rd_c.ptr] == prior, "parity: pointer unchanged");
      // Rewriting the register clears the error
      commit_one(targets[which], targets[which] == RegBk3 ? 16 :
                                 targets[which] == RegBsa3 ? 'h400 :
                                 targets[which] == RegSt2 ? 0 : 'h404);
      pkt.fault = FaultNone;
      run_packet(pkt, 1, "parity cleared by a write");
    end
    // Committed copy parity travels with a flush
    commit_one(RegR6, 'h1234);
    flip_stored_parity(RegR6, 1'b1);
    rd_idx = RegR6;
    #1;
    check(rd_par_bad, "parity of the committed copy on the read port");
    @(negedge clk);
    flush = 1'b1;
    @(posedge clk);
    #1;
    idle_inputs();
    ref_spec = ref_com;
    begin
      packet_t pkt;
      pkt = '0;
      pkt.valid = 1'b1;
      pkt.ptr_rd[1].valid = 1'b1;
      pkt.ptr_rd[1].ptr = 4'd6;
      @(negedge clk);
      ad_pkt_in = pkt;
      #1;
      check(ad_pkt_out.fault == FaultParity, "parity of the committed copy restored by a flush");
      check(par_reg == RegR6, "parity of the restored copy reports r6");
      idle_inputs();
    end
    commit_one(RegR6, 'h1234);
    check(!rd_par_bad, "committed copy parity cleared by a write");
    rd_idx = RegR0;
  endtask

  // The offsets t0 and t1 are checked in AD: a failing offset faults the
  // packet and blocks its pointer writes, the address is still computed
  task automatic test_offset_parity();
    for (int which = 0; which < 2; which++) begin
      packet_t pkt;
      commit_one(RegR2, 'h0200);
      commit_one(RegSt2, 0);
      t0 = 16'd3;
      t1 = 16'd5;
      pkt = '0;
      pkt.valid = 1'b1;
      pkt.rd_c.valid = 1'b1;
      pkt.rd_c.ptr = ptr_sel_e'(2);
      pkt.rd_c.mode = which == 0 ? AmPostT0 : AmPostT1;
      pkt.rd_c.step = 1'b1;
      pkt.regs.rd_ad[RegR2] = 1'b1;
      pkt.regs.rd_ad[RegT0+which] = 1'b1;
      // the other offset failing does not matter
      t_par_bad = which == 0 ? 2'b10 : 2'b01;
      run_packet(pkt, 1, $sformatf("t%0d step, other offset failing", which));
      t_par_bad = which == 0 ? 2'b01 : 2'b10;
      @(negedge clk);
      ad_pkt_in = pkt;
      ad_advance = 1'b1;
      #1;
      check(ad_pkt_out.fault == FaultParity, $sformatf("t%0d offset parity faults in AD", which));
      check(par_reg == reg_idx_e'(RegT0 + which), $sformatf("t%0d offset parity reported", which));
      check(no_pointer_writes(ad_pkt_out.ad_wr), "offset parity: no pointer writes");
      check(int'(ad_pkt_out.rd_c.addr) == ref_spec[2], "offset parity: address computed");
      @(posedge clk);
      #1;
      idle_inputs();
      check_spec_file("offset parity blocks the speculative write");
      // an earlier fault is kept
      pkt.fault = FaultIllegal;
      @(negedge clk);
      ad_pkt_in = pkt;
      #1;
      check(ad_pkt_out.fault == FaultIllegal, "offset parity: earlier fault kept");
      idle_inputs();
      // the AD AU op reading t0 or t1
      pkt = '0;
      pkt.valid = 1'b1;
      pkt.adop.valid = 1'b1;
      pkt.adop.fn = AuAdd;
      pkt.adop.dst = 4'd4;
      pkt.adop.src = 4'(8 + which);
      pkt.regs.rd_ad[RegR4] = 1'b1;
      pkt.regs.rd_ad[RegT0+which] = 1'b1;
      @(negedge clk);
      ad_pkt_in = pkt;
      ad_advance = 1'b1;
      #1;
      check(ad_pkt_out.fault == FaultParity && no_pointer_writes(ad_pkt_out.ad_wr),
            $sformatf("AD AU op reading t%0d faults", which));
      @(posedge clk);
      #1;
      idle_inputs();
      t_par_bad = 2'b00;
      run_packet(pkt, 1, $sformatf("AD AU op reading t%0d after the repair", which));
    end
  endtask

  task automatic test_adop_directed();
    int values[6] = '{'h7FFF, 'h8000, 'h0001, 'hFFFF, 'h4000, 0};
    for (int sata = 0; sata < 2; sata++) begin
      st1 = sata ? 16'h0020 : 16'h0000;
      foreach (values[a]) begin
        foreach (values[b]) begin
          for (int fn = 0; fn <= 8; fn++) begin
            packet_t pkt;
            commit_one(RegR4, values[a]);
            pkt = '0;
            pkt.valid = 1'b1;
            pkt.adop.valid = 1'b1;
            pkt.adop.fn = au_fn_e'(fn);
            pkt.adop.dst = 4'd4;
            pkt.adop.src_imm = 1'b1;
            pkt.adop.k = word_t'(values[b]);
            run_packet(pkt, 1, $sformatf("adop %s sata %0d", pkt.adop.fn.name(), sata));
          end
        end
      end
      for (int count = -16; count < 16; count++) begin
        packet_t pkt;
        commit_one(RegR4, 'hC123);
        pkt = '0;
        pkt.valid = 1'b1;
        pkt.adop.valid = 1'b1;
        pkt.adop.fn = $urandom_range(0, 1) ? AuSfta : AuSftl;
        pkt.adop.dst = 4'd4;
        pkt.adop.src_imm = 1'b1;
        pkt.adop.k = word_t'(count);
        run_packet(pkt, 1, $sformatf("adop shift %0d", count));
      end
    end
    st1 = '0;
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    passed = 0;
    failed = 0;
    idle_inputs();
    t0 = '0;
    t1 = '0;
    t_par_bad = '0;
    st1 = '0;
    rd_idx = RegR0;
    rst_n = 1'b0;
    for (int index = 0; index < NumPtr; index++) begin
      ref_spec[index] = 0;
      ref_com[index] = 0;
    end
    for (int index = 0; index < 9; index++) begin
      ref_bsa[index] = 0;
      ref_bk[index] = 0;
    end
    ref_st2 = 0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    check_spec_file("reset");
    check_committed("reset");
    test_capture_before();
    test_circular_directed();
    test_bit_reverse();
    test_stack_modes();
    test_address_ranges();
    test_ccall_frames();
    test_adop_directed();
    test_commit_echo();
    test_restores();
    test_parity();
    test_offset_parity();
    test_random_single();
    test_random_multi();
    check_committed("end");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_agu failed");
    end
    $finish;
  end

endmodule
