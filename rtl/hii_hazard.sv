// Interlocks of the execution pipeline: one stage hold vector and one flush vector.
`include "hii_assert.svh"

module hii_hazard
  import hii_pkg::*;
  import hii_core_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // candidate packet in D
    input  logic                       d_valid_i,
    input  logic                       d_entry_i,       // the candidate is an entry
    input  reg_use_t                   d_regs_i,
    input  logic                       d_alt_block_i,   // no alternate buffer or fill slot
    input  logic                       d_stop_i,        // debug run control keeps D
    // packets held in the stage registers AD to W
    input  packet_t    [NumStages-1:1] pkt_i,
    input  logic       [NumStages-1:1] mmr_i,           // memop in the register window
    // stalls from the data memory
    input  logic                       dm_ac1_hold_i,
    input  logic                       dm_w_hold_i,
    // external data unit
    input  logic                       r_ext_wait_i,    // R has external reads to finish
    input  logic                       w_space_wait_i,  // W waits for write-buffer space
    input  logic                       wait_flush_i,    // an entry flushes the waiting packet
    // restarts
    input  logic                       w_flush_i,       // exception, entry or refetch at W
    input  logic                       r_mispredict_i,
    input  logic                       preempt_i,       // an interrupt take flushes D, AD and AC1
    input  logic                       ac1_keep_i,      // except an AC1 packet that it keeps
    input  logic                       w_commit_i,
    output logic                       ac1_read_ok_o,   // AC1 may start its reads
    output stage_vec_t                 hold_o,
    output stage_vec_t                 flush_o
);

  // ---------------------------------------------------------------------------
  // STAGE SUMMARY
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // Only valid and addr of the memop take part.
  function automatic logic window_store(input memop_t op);
    return op.valid && op.addr >= MmrBase && op.addr <= MmrLast;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic [NumStages-1:1] valid;
  logic [NumStages-1:1] serial;
  logic [NumStages-1:1] serial_entry;  // what an entry waits for

  for (genvar stage = 1; stage < NumStages; stage++) begin : gen_stage
    assign valid[stage]  = pkt_i[stage].valid;
    assign serial[stage] = pkt_i[stage].valid && (pkt_i[stage].regs.serialize || mmr_i[stage]);
  end

  // An entry does not wait for a register window read, which made its access
  // in AC1 and leaves the registers the entry reads alone.
  logic [NumStages-1:1] window_write;

  for (genvar stage = 1; stage < NumStages; stage++) begin : gen_entry_stage
    assign window_write[stage] = window_store(pkt_i[stage].wr_e) || window_store(pkt_i[stage].wr_f);
    assign serial_entry[stage] = pkt_i[stage].valid &&
        (pkt_i[stage].regs.serialize || mmr_i[stage] && window_write[stage]);
  end

  // ---------------------------------------------------------------------------
  // D: REGISTER INTERLOCK
  // ---------------------------------------------------------------------------
  // A W-stage writer that leaves updates both copies at the end of this cycle,
  // so a read in AD next cycle already sees it. One that W keeps is still
  // pending, because the packet dispatched now can reach AD while W waits.
  // Registers read in D itself are read now.
  reg_mask_t pending_ad;
  reg_mask_t pending_d;
  logic      d_raw;
  logic      d_serial;
  logic      w_stays;

  assign w_stays = valid[StW] && (dm_w_hold_i || w_space_wait_i);

  always_comb begin
    pending_ad = '0;
    for (int unsigned stage = 32'(StAd); stage <= 32'(StX); stage++) begin
      if (valid[stage]) begin
        pending_ad |= pkt_i[stage].regs.wr_w;
      end
    end
    if (w_stays) begin
      pending_ad |= pkt_i[StW].regs.wr_w;
    end
    pending_d = pending_ad;
    if (valid[StW]) begin
      pending_d |= pkt_i[StW].regs.wr_w;
    end
  end

  assign d_raw = |(d_regs_i.rd_d & pending_d) || |((d_regs_i.rd_ad | d_regs_i.wr_ad) & pending_ad);

  assign d_serial = d_entry_i ? |serial_entry : |serial;

  // ---------------------------------------------------------------------------
  // AC1: MEMORY RAW AND SERIALIZATION
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // Only valid, wide and addr of the memops take part.
  function automatic logic overlap(input memop_t rd, input memop_t wr);
    logic pair;
    pair = rd.wide || wr.wide;
    return rd.valid && wr.valid &&
           (pair ? rd.addr[DataAddrWidth-1:1] == wr.addr[DataAddrWidth-1:1] : rd.addr == wr.addr);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic ac1_raw;
  logic ac1_serial_wait;

  always_comb begin
    ac1_raw = 1'b0;
    for (int unsigned stage = 32'(StAc2); stage <= 32'(StW); stage++) begin
      if (valid[stage]) begin
        ac1_raw |= overlap(pkt_i[StAc1].rd_b, pkt_i[stage].wr_e);
        ac1_raw |= overlap(pkt_i[StAc1].rd_b, pkt_i[stage].wr_f);
        ac1_raw |= overlap(pkt_i[StAc1].rd_c, pkt_i[stage].wr_e);
        ac1_raw |= overlap(pkt_i[StAc1].rd_c, pkt_i[stage].wr_f);
        ac1_raw |= overlap(pkt_i[StAc1].rd_d, pkt_i[stage].wr_e);
        ac1_raw |= overlap(pkt_i[StAc1].rd_d, pkt_i[stage].wr_f);
      end
    end
  end

  assign ac1_serial_wait = serial[StAc1] && (valid[StAc2] || valid[StR] || valid[StX] ||
                                             valid[StW]);

  assign ac1_read_ok_o = !ac1_raw && !ac1_serial_wait;

  // ---------------------------------------------------------------------------
  // R: CONDITION OPERANDS
  // ---------------------------------------------------------------------------
  // The X/W register is bypassed to R, so only a writer still in X stalls.
  logic r_cond_wait;

  assign r_cond_wait = valid[StX] && |(pkt_i[StR].regs.rd_r & pkt_i[StX].regs.wr_w);

  // ---------------------------------------------------------------------------
  // HOLD AND FLUSH VECTORS
  // ---------------------------------------------------------------------------
  stage_vec_t hold_src;
  stage_vec_t full;  // the stage holds a packet

  always_comb begin
    hold_src = '0;
    hold_src[StD] = d_valid_i && (d_raw || d_serial || d_alt_block_i || d_stop_i);
    hold_src[StAc1] = valid[StAc1] && (dm_ac1_hold_i || ac1_raw || ac1_serial_wait);
    hold_src[StR] = valid[StR] && (r_cond_wait || r_ext_wait_i);
    hold_src[StW] = w_stays;
  end

  assign full = {valid, 1'b1};

  // A hold freezes its stage and the full stages behind it up to the first
  // bubble, which the stage behind the bubble then fills. Each stage ORs the
  // causes ahead of it through masks of the valid flops rather than rippling
  // the chain, so that a cause in W reaches D through one AND-OR level.
  always_comb begin
    logic chain;
    for (int unsigned stage = 0; stage < NumStages; stage++) begin
      chain = 1'b1;
      hold_o[stage] = 1'b0;
      for (int unsigned ahead = stage; ahead < NumStages; ahead++) begin
        chain &= full[ahead];
        hold_o[stage] |= chain && hold_src[ahead];
      end
    end
  end

  // An entry flush takes the waiting packet itself and everything behind it
  always_comb begin
    flush_o = '0;
    if (w_flush_i) begin
      flush_o = stage_vec_t'((1 << StW) - 1);
    end else if (wait_flush_i) begin
      if (valid[StW] && w_space_wait_i) begin
        flush_o = stage_vec_t'((1 << (StW + 1)) - 1);
      end else begin
        flush_o = stage_vec_t'((1 << (StR + 1)) - 1);
      end
    end else if (r_mispredict_i) begin
      flush_o = stage_vec_t'((1 << StR) - 1);
    end else if (preempt_i) begin
      flush_o[StD]   = 1'b1;
      flush_o[StAd]  = 1'b1;
      flush_o[StAc1] = !ac1_keep_i;
    end
  end

  // ---------------------------------------------------------------------------
  // UNUSED
  // ---------------------------------------------------------------------------
  logic unused_inputs;

  assign unused_inputs = ^{d_regs_i.rd_r, d_regs_i.rd_x, d_regs_i.wr_w, d_regs_i.serialize};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  for (genvar stage = 1; stage < NumStages; stage++) begin : gen_check
    // a hold reaches back to the first bubble and no further
    `HII_ASSERT(HoldBehind_A, !hold_o[stage] || !full[stage-1] || hold_o[stage-1], clk_i, rst_ni)
    `HII_ASSERT(BubbleNotHeld_A, valid[stage] || !hold_o[stage], clk_i, rst_ni)
    // a held stage keeps its packet
    `HII_ASSERT(HeldKeeps_A, hold_o[stage] && !flush_o[stage] |=> $stable(pkt_i[stage]), clk_i,
                rst_ni)
    // one packet per stage: the stage ahead of a hold receives a bubble
    if (stage >= 2) begin : gen_bubble
      `HII_ASSERT(BubbleAhead_A, hold_o[stage-1] && !hold_o[stage] |=> !pkt_i[stage].valid, clk_i,
                  rst_ni)
    end
  end

  // a flushed packet never reaches W, and only a clean packet commits
  `HII_ASSERT(FlushedNotInW_A, flush_o[StX] && !hold_o[StW] |=> !pkt_i[StW].valid, clk_i, rst_ni)
  `HII_ASSERT(CommitClean_A, !w_commit_i || valid[StW] && pkt_i[StW].fault == FaultNone, clk_i,
              rst_ni)
  `HII_ASSERT(NoFlushOnHeldW_A, !(w_flush_i && hold_o[StW]), clk_i, rst_ni)
  `HII_ASSERT(MispredictNotHeld_A, !(r_mispredict_i && hold_o[StR]), clk_i, rst_ni)
  `HII_ASSERT(WaitFlushOnWait_A, wait_flush_i |-> r_ext_wait_i || valid[StW] && w_space_wait_i,
              clk_i, rst_ni)
  `HII_ASSERT(EntryAfterFlush_A, !(d_valid_i && d_entry_i && valid[StAd]), clk_i, rst_ni)
  `HII_ASSERT(PreemptAlone_A, !(preempt_i && (w_flush_i || r_mispredict_i)), clk_i, rst_ni)
  `HII_ASSERT_KNOWN(HoldKnown_A, hold_o, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(FlushKnown_A, flush_o, clk_i, rst_ni)

endmodule
