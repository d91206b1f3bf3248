// Address generation, address-stage AU and the pointer register files.
`include "hii_assert.svh"

module hii_agu
  import hii_pkg::*;
  import hii_arith_pkg::au_compute;
  import hii_core_pkg::first_reg;
#(
    parameter int unsigned DTCM_WORDS    = 32768,
    parameter int unsigned REPLAY_STAGES = 3       // W, X, R, then younger stages kept
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  packet_t                                       ad_pkt_i,
    input  logic                                          ad_advance_i,
    output packet_t                                       ad_pkt_o,
    output logic                                          ad_mmr_o,
    output reg_idx_e                                      par_reg_o,     // first failing register
    input  word_t                                         t0_i,
    input  word_t                                         t1_i,
    input  logic       [               1:0]               t_par_bad_i,   // t0, t1 fail parity
    input  word_t                                         st1_i,
    input  reg_write_t [TraceRegWrites-1:0]               w_bus_i,
    input  logic                                          w_commit_i,
    input  logic                                          flush_i,
    input  logic                                          mispredict_i,  // or an interrupt take
    input  ad_write_t  [ REPLAY_STAGES-1:0][AdWrites-1:0] replay_i,
    input  reg_idx_e                                      rd_idx_i,
    output acc_t                                          rd_val_o,
    output logic                                          rd_par_bad_o
);

  localparam int unsigned NumCirc = 9;  // r0..r7 and c have a circular buffer
  localparam int unsigned NumMemops = 5;  // B, C, D, E, F
  localparam int unsigned NumCand = NumMemops + 1;  // memops and the AD AU op
  localparam int unsigned SumWidth = 20;  // pointer, step, start and size, exact

  typedef logic signed [SumWidth-1:0] sum_t;

  typedef struct packed {
    logic legal;  // DTCM, register window or external window
    logic mmr;    // register window
  } addr_check_t;

  typedef struct packed {
    daddr_t addr;
    addr_check_t check;  // checks of addr
    word_t ptr_next;
    logic circ;  // update goes through the wrap
    logic reads_st2;  // update of r0..r7 or c that may be circular
    logic reads_ptr;
  } agen_t;

  // ---------------------------------------------------------------------------
  // REGISTER FILES
  // ---------------------------------------------------------------------------
  // Values and their even parity sit in unpacked arrays, so that an upset
  // testbench can write stored bits without a second driver in lint.
  word_t spec_q[NumPtr];
  logic spec_par_q[NumPtr];
  word_t com_q[NumPtr];
  logic com_par_q[NumPtr];
  word_t bsa_q[NumCirc];
  logic bsa_par_q[NumCirc];
  word_t bk_q[NumCirc];
  logic bk_par_q[NumCirc];
  word_t st2_q[1];
  logic st2_par_q[1];

  word_t spec_d[NumPtr];
  logic spec_par_d[NumPtr];
  word_t com_d[NumPtr];
  logic com_par_d[NumPtr];
  word_t bsa_d[NumCirc];
  logic bsa_par_d[NumCirc];
  word_t bk_d[NumCirc];
  logic bk_par_d[NumCirc];
  word_t st2_d;
  logic st2_par_d[1];

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic reg_idx_e ptr_idx(input logic [3:0] ptr);
    return reg_idx_e'(RegR0 + 6'(ptr < PtrAbs ? ptr : 4'd0));
  endfunction

  function automatic word_t bit_reverse(input word_t value);
    word_t result;
    for (int unsigned index = 0; index < WordWidth; index++) begin
      result[index] = value[WordWidth-1-index];
    end
    return result;
  endfunction

  function automatic sum_t sext_word(input word_t value);
    return sum_t'(signed'(value));
  endfunction

  // AU register number to pointer index (r0..r7, c, sp)
  function automatic logic [3:0] au_to_ptr(input logic [3:0] au);
    if (au == AuC) begin
      return PtrIdxC;
    end else if (au == AuSp) begin
      return PtrIdxSp;
    end
    return {1'b0, au[2:0]};
  endfunction

  function automatic logic au_is_t(input logic [1:0] au_high);
    return au_high == 2'b10;
  endfunction

  function automatic addr_check_t check_addr(input daddr_t addr, input logic wide);
    addr_check_t check;
    daddr_t word;
    word = {addr[WordWidth-1:1], addr[0] && !wide};
    check.mmr = word >= MmrBase && word <= MmrLast;
    check.legal = 32'(word) < DTCM_WORDS || check.mmr || word >= ExtDataBase;
    return check;
  endfunction

  // One memory operand: address and pointer after. The circ and step fields
  // are decided by the caller, and the address field is the output.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic agen_t agen(input memop_t op, input word_t ptr, input word_t t0,
                                 input word_t t1, input logic circ_en, input word_t bsa,
                                 input word_t bk);
    agen_t result;
    sum_t base;
    sum_t step;
    sum_t sum;
    sum_t bsa_ext;
    sum_t bk_ext;
    sum_t below;
    sum_t beyond;
    sum_t wrap_down;
    sum_t wrap_up;
    word_t wrapped;
    word_t aligned;
    word_t size;
    logic circular;

    addr_check_t sum_check;
    addr_check_t wrapped_check;

    base = sum_t'({4'b0000, ptr});
    aligned = op.wide ? {ptr[WordWidth-1:1], 1'b0} : ptr;
    size = op.wide ? 16'd2 : 16'd1;
    circular = 1'b0;
    unique case (op.mode)
      AmPostInc: step = sum_t'(size);
      AmPostDec: step = -sum_t'(size);
      AmPostT0: step = sext_word(t0);
      AmPostSubT0: step = -sext_word(t0);
      AmPostT1: step = sext_word(t1);
      AmPostSubT1: step = -sext_word(t1);
      AmOffset, AmPreAdd, AmPostAdd: step = sext_word(op.k);
      default: step = '0;
    endcase
    sum = base + step;

    // Once-wrapped circular update. The wrapped sums and the two compares
    // against the buffer are separate sums of the same rows, so they run in
    // parallel and one select follows.
    bsa_ext = sum_t'({4'b0000, bsa});
    bk_ext = sum_t'({4'b0000, bk});
    below = base + step - bsa_ext;
    beyond = base + step - bsa_ext - bk_ext;
    wrap_down = base + step - bk_ext;
    wrap_up = base + step + bk_ext;

    // The address checks run on each candidate beside the adds, and the mode
    // picks a check as it picks the address, so no compare follows the select.
    sum_check = check_addr(sum[WordWidth-1:0], op.wide);
    if (bk == '0) begin
      wrapped = sum[WordWidth-1:0];
      wrapped_check = sum_check;
    end else if (!beyond[SumWidth-1]) begin
      wrapped = wrap_down[WordWidth-1:0];
      wrapped_check = check_addr(wrap_down[WordWidth-1:0], op.wide);
    end else if (below[SumWidth-1]) begin
      wrapped = wrap_up[WordWidth-1:0];
      wrapped_check = check_addr(wrap_up[WordWidth-1:0], op.wide);
    end else begin
      wrapped = sum[WordWidth-1:0];
      wrapped_check = sum_check;
    end

    result.reads_ptr = op.valid && op.ptr != PtrAbs && op.mode != AmAbs;
    result.reads_st2 = 1'b0;
    result.addr = ptr;
    result.check = check_addr(ptr, op.wide);
    result.ptr_next = ptr;
    unique case (op.mode)
      AmPostInc, AmPostDec, AmPostT0, AmPostSubT0, AmPostT1, AmPostSubT1, AmPostAdd: begin
        circular = circ_en;
        result.ptr_next = circular ? wrapped : sum[WordWidth-1:0];
      end
      AmPreAdd: begin
        circular = circ_en;
        result.ptr_next = circular ? wrapped : sum[WordWidth-1:0];
        result.addr = result.ptr_next;
        result.check = circular ? wrapped_check : sum_check;
      end
      AmBitRev: result.ptr_next = bit_reverse(bit_reverse(ptr) + bit_reverse(t0));
      AmOffset: begin
        result.addr  = sum[WordWidth-1:0];
        result.check = sum_check;
      end
      AmAbs: begin
        result.addr  = op.k;
        result.check = check_addr(op.k, op.wide);
      end
      AmPush: begin
        result.ptr_next = aligned - size;
        result.addr = result.ptr_next;
        result.check = check_addr(result.addr, op.wide);
      end
      AmPop: begin
        result.addr = aligned;
        result.check = check_addr(aligned, op.wide);
        result.ptr_next = aligned + size;
      end
      AmFrame: begin
        result.addr = {ptr[WordWidth-1:1], 1'b0} + op.k;
        result.check = check_addr(result.addr, op.wide);
        result.ptr_next = result.addr;
      end
      default:  ;
    endcase
    if (op.wide) begin
      result.addr[0] = 1'b0;
    end
    result.circ = circular;
    result.reads_st2 = op.mode inside {AmPostInc, AmPostDec, AmPostT0, AmPostSubT0, AmPostT1,
                                       AmPostSubT1, AmPostAdd, AmPreAdd};
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // OPERAND ADDRESSES
  // ---------------------------------------------------------------------------
  memop_t [NumMemops-1:0] memops;
  agen_t  [NumMemops-1:0] agens;
  logic   [NumMemops-1:0] circ_en;
  logic   [NumMemops-1:0] circ_reg;  // pointer with a circular buffer
  logic   [NumMemops-1:0] ptr_par_bad;
  logic   [NumMemops-1:0] st2_par_bad;
  logic   [NumMemops-1:0] bsa_par_bad;
  logic   [NumMemops-1:0] bk_par_bad;
  logic   [NumMemops-1:0] addr_bad;
  logic   [NumMemops-1:0] addr_mmr;

  assign memops = {ad_pkt_i.wr_f, ad_pkt_i.wr_e, ad_pkt_i.rd_d, ad_pkt_i.rd_c, ad_pkt_i.rd_b};

  always_comb begin
    for (int unsigned op = 0; op < NumMemops; op++) begin
      logic [3:0] ptr;
      logic [3:0] ring;
      ptr = memops[op].ptr < PtrAbs ? memops[op].ptr : 4'd0;
      circ_reg[op] = ptr <= PtrIdxC;
      ring = circ_reg[op] ? ptr : 4'd0;
      circ_en[op] = circ_reg[op] && (memops[op].circ || st2_q[0][ring]);
      agens[op] = agen(memops[op], spec_q[ptr], t0_i, t1_i, circ_en[op], bsa_q[ring], bk_q[ring]);
      ptr_par_bad[op] = agens[op].reads_ptr && (spec_par_q[ptr] != ^spec_q[ptr]);
      // st2 is read by every update that could be circular, bsa and bk by the
      // circular ones
      st2_par_bad[op] = memops[op].valid && circ_reg[op] && agens[op].reads_st2 &&
          st2_par_q[0] != ^st2_q[0];
      bsa_par_bad[op] = memops[op].valid && circ_reg[op] && agens[op].circ &&
          bsa_par_q[ring] != ^bsa_q[ring];
      bk_par_bad[op] = memops[op].valid && circ_reg[op] && agens[op].circ &&
          bk_par_q[ring] != ^bk_q[ring];
      addr_bad[op] = memops[op].valid && !agens[op].check.legal;
      addr_mmr[op] = memops[op].valid && agens[op].check.mmr;
    end

    // Read-modify-write stores back to the word read on C
    if (ad_pkt_i.wr_e_is_rd_c) begin
      agens[3].addr = agens[1].addr;
      agens[3].reads_ptr = 1'b0;
      addr_bad[3] = 1'b0;
      addr_mmr[3] = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // ADDRESS-STAGE AU OP
  // ---------------------------------------------------------------------------
  logic [3:0] adop_dst;
  logic [3:0] adop_src;
  word_t adop_src_val;
  word_t adop_result;
  logic adop_dst_read;
  logic adop_src_ptr;
  logic adop_dst_par_bad;
  logic adop_src_par_bad;

  assign adop_dst = au_to_ptr(ad_pkt_i.adop.dst);
  assign adop_src = au_to_ptr(ad_pkt_i.adop.src);
  assign adop_dst_read = ad_pkt_i.adop.fn != AuMov && ad_pkt_i.adop.fn != AuNeg;
  assign adop_src_ptr = !ad_pkt_i.adop.src_imm && !au_is_t(ad_pkt_i.adop.src[3:2]);

  word_t adop_dst_val;
  logic  adop_dst_par;
  word_t adop_src_reg;
  logic  adop_src_par;

  // Reads by index are written as muxes over the file
  always_comb begin
    adop_dst_val = '0;
    adop_dst_par = 1'b0;
    adop_src_reg = '0;
    adop_src_par = 1'b0;
    for (int unsigned index = 0; index < NumPtr; index++) begin
      if (adop_dst == 4'(index)) begin
        adop_dst_val = spec_q[index];
        adop_dst_par = spec_par_q[index];
      end
      if (adop_src == 4'(index)) begin
        adop_src_reg = spec_q[index];
        adop_src_par = spec_par_q[index];
      end
    end
  end

  // t2 and t3 have no AD-stage read port, so they read as zero here
  always_comb begin
    if (ad_pkt_i.adop.src_imm) begin
      adop_src_val = ad_pkt_i.adop.k;
    end else if (au_is_t(ad_pkt_i.adop.src[3:2])) begin
      unique case (ad_pkt_i.adop.src[1:0])
        2'd0: adop_src_val = t0_i;
        2'd1: adop_src_val = t1_i;
        default: adop_src_val = '0;
      endcase
    end else begin
      adop_src_val = adop_src_reg;
    end
  end

  assign adop_result = au_compute(ad_pkt_i.adop.fn, adop_dst_val, adop_src_val, st1_i[St1Sata]);

  assign adop_dst_par_bad = ad_pkt_i.adop.valid && adop_dst_read && adop_dst_par != ^adop_dst_val;
  assign adop_src_par_bad = ad_pkt_i.adop.valid && adop_src_ptr && adop_src_par != ^adop_src_reg;

  // ---------------------------------------------------------------------------
  // CAPTURED POINTER READS
  // ---------------------------------------------------------------------------
  ptr_read_t [PtrReads-1:0] ptr_reads;
  logic [PtrReads-1:0] ptr_rd_par_bad;

  always_comb begin
    for (int unsigned index = 0; index < PtrReads; index++) begin
      logic [3:0] ptr;
      ptr = ad_pkt_i.ptr_rd[index].ptr < PtrAbs ? ad_pkt_i.ptr_rd[index].ptr : 4'd0;
      ptr_reads[index] = ad_pkt_i.ptr_rd[index];
      ptr_reads[index].value = spec_q[ptr];
      ptr_rd_par_bad[index] = ad_pkt_i.ptr_rd[index].valid && spec_par_q[ptr] != ^spec_q[ptr];
    end
  end

  // ---------------------------------------------------------------------------
  // FAULTS AND POINTER WRITES
  // ---------------------------------------------------------------------------
  fault_e fault;
  reg_mask_t par_fail;  // registers read here whose parity fails
  logic parity_bad;
  ad_write_t [NumCand-1:0] cand;
  ad_write_t [AdWrites-1:0] ad_writes;
  int unsigned cand_count;

  // The offsets t0 and t1 come from the DU file, so their check runs beside
  // the address adds and only reaches the fault and the write enables. The
  // failing register is found apart from the fault, off its path.
  logic [1:0] t_bad;

  assign t_bad = {ad_pkt_i.regs.rd_ad[RegT1], ad_pkt_i.regs.rd_ad[RegT0]} & t_par_bad_i;
  assign parity_bad = |ptr_par_bad || |st2_par_bad || |bsa_par_bad || |bk_par_bad ||
      adop_dst_par_bad || adop_src_par_bad || |ptr_rd_par_bad || |t_bad;

  always_comb begin
    par_fail = '0;
    for (int unsigned op = 0; op < NumMemops; op++) begin
      logic [3:0] ring;
      ring = circ_reg[op] ? memops[op].ptr : 4'd0;
      if (ptr_par_bad[op]) par_fail[ptr_idx(memops[op].ptr)] = 1'b1;
      if (st2_par_bad[op]) par_fail[RegSt2] = 1'b1;
      if (bsa_par_bad[op]) par_fail[RegBsa0+6'(ring)] = 1'b1;
      if (bk_par_bad[op]) par_fail[RegBk0+6'(ring)] = 1'b1;
    end
    if (adop_dst_par_bad) par_fail[ptr_idx(adop_dst)] = 1'b1;
    if (adop_src_par_bad) par_fail[ptr_idx(adop_src)] = 1'b1;
    for (int unsigned index = 0; index < PtrReads; index++) begin
      if (ptr_rd_par_bad[index]) par_fail[ptr_idx(ad_pkt_i.ptr_rd[index].ptr)] = 1'b1;
    end
    par_fail[RegT0] = t_bad[0];
    par_fail[RegT1] = t_bad[1];
  end

  assign par_reg_o = first_reg(par_fail);

  always_comb begin
    fault = ad_pkt_i.fault;
    if (fault == FaultNone && parity_bad) begin
      fault = FaultParity;
    end else if (fault == FaultNone && |addr_bad) begin
      fault = FaultDataAccess;
    end
  end

  always_comb begin
    for (int unsigned op = 0; op < NumMemops; op++) begin
      cand[op].valid = memops[op].valid && memops[op].step && memops[op].ptr < PtrAbs &&
          !(op == 3 && ad_pkt_i.wr_e_is_rd_c);
      cand[op].ptr = memops[op].ptr;
      cand[op].value = agens[op].ptr_next;
    end
    cand[NumMemops].valid = ad_pkt_i.adop.valid;
    cand[NumMemops].ptr = adop_dst;
    cand[NumMemops].value = adop_result;

    ad_writes = '0;
    cand_count = 0;
    for (int unsigned index = 0; index < NumCand; index++) begin
      if (cand[index].valid && cand_count < AdWrites) begin
        ad_writes[cand_count[1:0]] = cand[index];
        cand_count = cand_count + 1;
      end
    end
    // A faulting packet keeps its values and loses only the enables
    if (!ad_pkt_i.valid || fault != FaultNone) begin
      for (int unsigned slot = 0; slot < AdWrites; slot++) begin
        ad_writes[slot].valid = 1'b0;
      end
    end
  end

  always_comb begin
    ad_pkt_o = ad_pkt_i;
    ad_pkt_o.rd_b.addr = agens[0].addr;
    ad_pkt_o.rd_c.addr = agens[1].addr;
    ad_pkt_o.rd_d.addr = agens[2].addr;
    ad_pkt_o.wr_e.addr = agens[3].addr;
    ad_pkt_o.wr_f.addr = agens[4].addr;
    ad_pkt_o.ptr_rd = ptr_reads;
    ad_pkt_o.ad_wr = ad_writes;
    ad_pkt_o.fault = ad_pkt_i.valid ? fault : ad_pkt_i.fault;
  end

  assign ad_mmr_o = ad_pkt_i.valid && |addr_mmr;

  // ---------------------------------------------------------------------------
  // NEXT STATE
  // ---------------------------------------------------------------------------
  // A committed pointer write also goes to the speculative copy, except the
  // echo of the committing packet's own AD write: a younger packet may have
  // stepped that pointer again since, and its newer value must stay. The last
  // bus entry of a pointer decides, as it does for the committed copy.
  always_comb begin
    logic  echo;
    word_t value;
    echo  = 1'b0;
    value = '0;
    for (int unsigned index = 0; index < NumPtr; index++) begin
      com_d[index] = com_q[index];
      com_par_d[index] = com_par_q[index];
      spec_d[index] = spec_q[index];
      spec_par_d[index] = spec_par_q[index];
    end
    for (int unsigned index = 0; index < NumCirc; index++) begin
      bsa_d[index] = bsa_q[index];
      bsa_par_d[index] = bsa_par_q[index];
      bk_d[index] = bk_q[index];
      bk_par_d[index] = bk_par_q[index];
    end
    st2_d = st2_q[0];
    st2_par_d[0] = st2_par_q[0];

    // W commits
    if (w_commit_i) begin
      for (int unsigned entry = 0; entry < TraceRegWrites; entry++) begin
        value = w_bus_i[entry].value[WordWidth-1:0];
        for (int unsigned index = 0; index < NumPtr; index++) begin
          if (w_bus_i[entry].valid && w_bus_i[entry].idx == reg_idx_e'(RegR0 + 6'(index))) begin
            com_d[index] = value;
            com_par_d[index] = ^value;
            echo = 1'b0;
            for (int unsigned slot = 0; slot < AdWrites; slot++) begin
              if (replay_i[0][slot].valid && replay_i[0][slot].ptr == 4'(index) &&
                  replay_i[0][slot].value == value) begin
                echo = 1'b1;
              end
            end
            if (echo) begin
              spec_d[index] = spec_q[index];
              spec_par_d[index] = spec_par_q[index];
            end else begin
              spec_d[index] = value;
              spec_par_d[index] = ^value;
            end
          end
        end
        for (int unsigned index = 0; index < NumCirc; index++) begin
          if (w_bus_i[entry].valid && w_bus_i[entry].idx == reg_idx_e'(RegBk0 + 6'(index))) begin
            bk_d[index] = value;
            bk_par_d[index] = ^value;
          end
          if (w_bus_i[entry].valid && w_bus_i[entry].idx == reg_idx_e'(RegBsa0 + 6'(index))) begin
            bsa_d[index] = value;
            bsa_par_d[index] = ^value;
          end
        end
        if (w_bus_i[entry].valid && w_bus_i[entry].idx == RegSt2) begin
          st2_d = value & St2WriteMask;
          st2_par_d[0] = ^(value & St2WriteMask);
        end
      end
    end

    // Restores and AD writes
    if (flush_i) begin
      for (int unsigned index = 0; index < NumPtr; index++) begin
        spec_d[index] = com_d[index];
        spec_par_d[index] = com_par_d[index];
      end
    end else if (mispredict_i) begin
      for (int unsigned index = 0; index < NumPtr; index++) begin
        spec_d[index] = com_d[index];
        spec_par_d[index] = com_par_d[index];
      end
      for (int unsigned stage = 0; stage < REPLAY_STAGES; stage++) begin
        for (int unsigned slot = 0; slot < AdWrites; slot++) begin
          if (replay_i[stage][slot].valid && replay_i[stage][slot].ptr < PtrAbs) begin
            spec_d[replay_i[stage][slot].ptr] = replay_i[stage][slot].value;
            spec_par_d[replay_i[stage][slot].ptr] = ^replay_i[stage][slot].value;
          end
        end
      end
    end else if (ad_advance_i) begin
      for (int unsigned slot = 0; slot < AdWrites; slot++) begin
        if (ad_writes[slot].valid) begin
          spec_d[ad_writes[slot].ptr] = ad_writes[slot].value;
          spec_par_d[ad_writes[slot].ptr] = ^ad_writes[slot].value;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < NumPtr; index++) begin
        spec_q[index] <= '0;
        spec_par_q[index] <= 1'b0;
        com_q[index] <= '0;
        com_par_q[index] <= 1'b0;
      end
      for (int unsigned index = 0; index < NumCirc; index++) begin
        bsa_q[index] <= '0;
        bsa_par_q[index] <= 1'b0;
        bk_q[index] <= '0;
        bk_par_q[index] <= 1'b0;
      end
      st2_q[0] <= '0;
      st2_par_q[0] <= 1'b0;
    end else begin
      for (int unsigned index = 0; index < NumPtr; index++) begin
        spec_q[index] <= spec_d[index];
        spec_par_q[index] <= spec_par_d[index];
        com_q[index] <= com_d[index];
        com_par_q[index] <= com_par_d[index];
      end
      for (int unsigned index = 0; index < NumCirc; index++) begin
        bsa_q[index] <= bsa_d[index];
        bsa_par_q[index] <= bsa_par_d[index];
        bk_q[index] <= bk_d[index];
        bk_par_q[index] <= bk_par_d[index];
      end
      st2_q[0] <= st2_d;
      st2_par_q[0] <= st2_par_d[0];
    end
  end

  // ---------------------------------------------------------------------------
  // COMMITTED READ PORT
  // ---------------------------------------------------------------------------
  always_comb begin
    rd_val_o = '0;
    rd_par_bad_o = 1'b0;
    for (int unsigned index = 0; index < NumPtr; index++) begin
      if (rd_idx_i == reg_idx_e'(RegR0 + 6'(index))) begin
        rd_val_o = acc_t'(com_q[index]);
        rd_par_bad_o = com_par_q[index] != ^com_q[index];
      end
    end
    for (int unsigned index = 0; index < NumCirc; index++) begin
      if (rd_idx_i == reg_idx_e'(RegBk0 + 6'(index))) begin
        rd_val_o = acc_t'(bk_q[index]);
        rd_par_bad_o = bk_par_q[index] != ^bk_q[index];
      end
      if (rd_idx_i == reg_idx_e'(RegBsa0 + 6'(index))) begin
        rd_val_o = acc_t'(bsa_q[index]);
        rd_par_bad_o = bsa_par_q[index] != ^bsa_q[index];
      end
    end
    if (rd_idx_i == RegSt2) begin
      rd_val_o = acc_t'(st2_q[0]);
      rd_par_bad_o = st2_par_q[0] != ^st2_q[0];
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  int unsigned step_count;

  always_comb begin
    step_count = 0;
    for (int unsigned index = 0; index < NumCand; index++) begin
      step_count += 32'(cand[index].valid);
    end
  end

  `HII_ASSERT(AdWritesFit_A, !ad_pkt_i.valid || step_count <= AdWrites, clk_i, rst_ni)
  `HII_ASSERT(AdopDstPointer_A, !(ad_pkt_i.valid && ad_pkt_i.adop.valid) || !au_is_t(
              ad_pkt_i.adop.dst[3:2]) && ad_pkt_i.adop.dst <= AuSp, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(AdAdvanceKnown_A, ad_advance_i, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(RestoreKnown_A, {flush_i, mispredict_i, w_commit_i}, clk_i, rst_ni)

  for (genvar op = 0; op < NumMemops; op++) begin : gen_check
    `HII_ASSERT(AddrCheckMatches_A,
                ad_pkt_i.valid && memops[op].valid && !(op == 3 && ad_pkt_i.wr_e_is_rd_c) |->
                    agens[op].check == check_addr(
                    agens[op].addr, 1'b0
                ),
                clk_i, rst_ni)
  end

endmodule
