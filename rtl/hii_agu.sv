// Address generation, address-stage AU and the pointer register files.
`include "hii_assert.svh"

module hii_agu
  import hii_pkg::*;
  import hii_core_pkg::first_reg;
  import hii_core_pkg::WWrites;
  import hii_core_pkg::w_writes_t;
  import hii_core_pkg::slot_names_ptr;
  import hii_core_pkg::slot_names_any;
#(
    parameter int unsigned DTCM_WORDS    = 32768,
    parameter int unsigned REPLAY_STAGES = 3       // W, X, R, then younger stages kept
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  packet_t                                     ad_pkt_i,
    input  logic                                        ad_advance_i,
    output packet_t                                     ad_pkt_o,
    output logic                                        ad_mmr_o,
    output reg_idx_e                                    par_reg_o,     // first failing register
    output logic                                        frame_bad_o,   // ccall frame unmapped
    input  word_t                                       t0_i,
    input  word_t                                       t1_i,
    input  logic      [              1:0]               t_par_bad_i,   // t0, t1 fail parity
    input  word_t                                       st1_i,
    // the flow unit's slots never name a register of this unit
    // verilator lint_off UNUSEDSIGNAL
    input  w_writes_t                                   w_writes_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                        w_commit_i,
    input  logic                                        flush_i,
    input  logic                                        mispredict_i,  // or an interrupt take
    input  ad_write_t [REPLAY_STAGES-1:0][AdWrites-1:0] replay_i,
    input  reg_idx_e                                    rd_idx_i,
    output acc_t                                        rd_val_o,
    output logic                                        rd_par_bad_o
);

  localparam int unsigned NumCirc = 9;  // r0..r7 and c have a circular buffer
  localparam int unsigned NumMemops = 5;  // B, C, D, E, F
  localparam int unsigned NumCand = NumMemops + 1;  // memops and the AD AU op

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

  // ---------------------------------------------------------------------------
  // OPERAND ADDRESSES
  // ---------------------------------------------------------------------------
  memop_t [NumMemops-1:0] memops;
  daddr_t [NumMemops-1:0] addrs;
  word_t  [NumMemops-1:0] ptr_next;
  logic   [NumMemops-1:0] circ_reg;  // pointer with a circular buffer
  logic   [NumMemops-1:0] ptr_par_bad;
  logic   [NumMemops-1:0] st2_par_bad;
  logic   [NumMemops-1:0] bsa_par_bad;
  logic   [NumMemops-1:0] bk_par_bad;
  logic   [NumMemops-1:0] addr_bad;
  logic   [NumMemops-1:0] addr_mmr;

  assign memops = {ad_pkt_i.wr_f, ad_pkt_i.wr_e, ad_pkt_i.rd_d, ad_pkt_i.rd_c, ad_pkt_i.rd_b};

  hii_agu_addr #(
      .DTCM_WORDS(DTCM_WORDS)
  ) u_addr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ad_pkt_i     (ad_pkt_i),
      .t0_i         (t0_i),
      .t1_i         (t1_i),
      .spec_i       (spec_q),
      .spec_par_i   (spec_par_q),
      .bsa_i        (bsa_q),
      .bsa_par_i    (bsa_par_q),
      .bk_i         (bk_q),
      .bk_par_i     (bk_par_q),
      .st2_i        (st2_q[0]),
      .st2_par_i    (st2_par_q[0]),
      .addr_o       (addrs),
      .ptr_next_o   (ptr_next),
      .circ_reg_o   (circ_reg),
      .ptr_par_bad_o(ptr_par_bad),
      .st2_par_bad_o(st2_par_bad),
      .bsa_par_bad_o(bsa_par_bad),
      .bk_par_bad_o (bk_par_bad),
      .addr_bad_o   (addr_bad),
      .addr_mmr_o   (addr_mmr)
  );

  // ---------------------------------------------------------------------------
  // ADDRESS-STAGE AU OP
  // ---------------------------------------------------------------------------
  logic [3:0] adop_dst;
  logic [3:0] adop_src;
  word_t adop_result;
  logic adop_dst_par_bad;
  logic adop_src_par_bad;

  hii_agu_adop u_adop (
      .adop_i       (ad_pkt_i.adop),
      .t0_i         (t0_i),
      .t1_i         (t1_i),
      .sata_i       (st1_i[St1Sata]),
      .spec_i       (spec_q),
      .spec_par_i   (spec_par_q),
      .dst_o        (adop_dst),
      .src_o        (adop_src),
      .result_o     (adop_result),
      .dst_par_bad_o(adop_dst_par_bad),
      .src_par_bad_o(adop_src_par_bad)
  );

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

  // A ccall's only stores are its frame, whose slot 12 waits for R to find it taken
  logic ccall;

  assign ccall = ad_pkt_i.flow.kind == FlowCcall;
  assign frame_bad_o = ccall && |addr_bad;

  always_comb begin
    fault = ad_pkt_i.fault;
    if (fault == FaultNone && parity_bad) begin
      fault = FaultParity;
    end else if (fault == FaultNone && |addr_bad && !ccall) begin
      fault = FaultDataAccess;
    end
  end

  always_comb begin
    for (int unsigned op = 0; op < NumMemops; op++) begin
      cand[op].valid = memops[op].valid && memops[op].step && memops[op].ptr < PtrAbs &&
          !(op == 3 && ad_pkt_i.wr_e_is_rd_c);
      cand[op].ptr = memops[op].ptr;
      cand[op].value = ptr_next[op];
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
    ad_pkt_o.rd_b.addr = addrs[0];
    ad_pkt_o.rd_c.addr = addrs[1];
    ad_pkt_o.rd_d.addr = addrs[2];
    ad_pkt_o.wr_e.addr = addrs[3];
    ad_pkt_o.wr_f.addr = addrs[4];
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
  // W write naming a register decides, in both copies. Each write's parity and
  // echo are found beside its value and chosen with it.
  logic [WWrites-1:0] slot_par;
  logic [WWrites-1:0] slot_st2_par;
  logic [WWrites-1:0][AdWrites-1:0] slot_replayed;  // the value of a W-stage AD write

  always_comb begin
    for (int unsigned slot = 0; slot < WWrites; slot++) begin
      slot_par[slot] = ^w_writes_i[slot].value[WordWidth-1:0];
      slot_st2_par[slot] = ^(w_writes_i[slot].value[WordWidth-1:0] & St2WriteMask);
      for (int unsigned step = 0; step < AdWrites; step++) begin
        slot_replayed[slot][step] = replay_i[0][step].valid &&
            replay_i[0][step].value == w_writes_i[slot].value[WordWidth-1:0];
      end
    end
  end

  always_comb begin
    logic  echo;
    logic  com_we;
    word_t value;
    logic  value_par;
    com_we = 1'b0;
    echo = 1'b0;
    value = '0;
    value_par = 1'b0;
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
      for (int unsigned index = 0; index < NumPtr; index++) begin
        com_we = 1'b0;
        echo = 1'b0;
        value = '0;
        value_par = 1'b0;
        for (int unsigned slot = 0; slot < WWrites; slot++) begin
          if (slot_names_ptr(
                  slot
              ) && w_writes_i[slot].valid &&
                  w_writes_i[slot].idx == reg_idx_e'(RegR0 + 6'(index))) begin
            com_we = 1'b1;
            value = w_writes_i[slot].value[WordWidth-1:0];
            value_par = slot_par[slot];
            echo = 1'b0;
            for (int unsigned step = 0; step < AdWrites; step++) begin
              if (slot_replayed[slot][step] && replay_i[0][step].ptr == 4'(index)) begin
                echo = 1'b1;
              end
            end
          end
        end
        if (com_we) begin
          com_d[index] = value;
          com_par_d[index] = value_par;
          if (!echo) begin
            spec_d[index] = value;
            spec_par_d[index] = value_par;
          end
        end
      end
      for (int unsigned slot = 0; slot < WWrites; slot++) begin
        if (slot_names_any(slot) && w_writes_i[slot].valid) begin
          for (int unsigned index = 0; index < NumCirc; index++) begin
            if (w_writes_i[slot].idx == reg_idx_e'(RegBk0 + 6'(index))) begin
              bk_d[index] = w_writes_i[slot].value[WordWidth-1:0];
              bk_par_d[index] = slot_par[slot];
            end
            if (w_writes_i[slot].idx == reg_idx_e'(RegBsa0 + 6'(index))) begin
              bsa_d[index] = w_writes_i[slot].value[WordWidth-1:0];
              bsa_par_d[index] = slot_par[slot];
            end
          end
          if (w_writes_i[slot].idx == RegSt2) begin
            st2_d = w_writes_i[slot].value[WordWidth-1:0] & St2WriteMask;
            st2_par_d[0] = slot_st2_par[slot];
          end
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
    end else if (ad_advance_i && ad_pkt_i.flow.kind != FlowCcall) begin
      // A ccall's sp step waits for R: its mispredict replays the step when taken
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
  logic        adop_dst_pointer;  // r0..r7, c or sp, never a t register

  assign adop_dst_pointer = ad_pkt_i.adop.dst[3:2] != 2'b10 && ad_pkt_i.adop.dst <= AuSp;

  always_comb begin
    step_count = 0;
    for (int unsigned index = 0; index < NumCand; index++) begin
      step_count += 32'(cand[index].valid);
    end
  end

  `HII_ASSERT(AdWritesFit_A, !ad_pkt_i.valid || step_count <= AdWrites, clk_i, rst_ni)
  `HII_ASSERT(AdopDstPointer_A, ad_pkt_i.valid && ad_pkt_i.adop.valid |-> adop_dst_pointer, clk_i,
              rst_ni)
  `HII_ASSERT_KNOWN(AdAdvanceKnown_A, ad_advance_i, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(RestoreKnown_A, {flush_i, mispredict_i, w_commit_i}, clk_i, rst_ni)

endmodule
