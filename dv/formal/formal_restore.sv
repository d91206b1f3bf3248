// Proof harness of the repeat-state restores on the flow unit with its pipeline.
module formal_restore
  import hii_pkg::*;
  import hii_core_pkg::*;
#(
    parameter int unsigned SLOTS = 4,  // packets of the program, repeated over the address space
    parameter int unsigned COUNT_WIDTH = 2,
    parameter bit FAULTS = 1'b1,  // faults at W and takes at a waiting packet
    parameter bit MISPREDICTS = 1'b1,
    parameter bit IRQS = 1'b1,
    parameter bit RETURNS = 1'b1,
    parameter bit COVER = 1'b0
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    // program: kind (0 plain, 1 rpt, 2 rptb, 3 bcc, 4 ret, 5 reti), count, slot of the body's
    // last packet or of the branch target, and the branch prediction
    input logic       [SLOTS-1:0][              2:0] prog_kind_i,
    input logic       [SLOTS-1:0][  COUNT_WIDTH-1:0] prog_count_i,
    input logic       [SLOTS-1:0][$clog2(SLOTS)-1:0] prog_last_i,
    input logic       [SLOTS-1:0]                    prog_taken_i,
    // frame that every ret and reti reloads
    input pc_t                                       frame_reta_i,
    input word_t                                     frame_cfct_i,
    // queue, holds and restarts
    input logic                                      fetch_valid_i,
    input logic                                      body_held_i,
    input logic                                      d_stop_i,
    input logic                                      dm_ac1_hold_i,
    input logic                                      dm_w_hold_i,
    input logic                                      r_ext_wait_i,
    input logic                                      w_space_wait_i,
    input fault_e                                    w_fault_i,
    input logic                                      taken_i,         // outcome of the branch in R
    input irq_offer_t                                irq_offer_i,
    input logic                                      ac1_keep_i
);

  localparam int unsigned PacketBytes = 2;
  localparam int unsigned SlotWidth = $clog2(SLOTS);
  localparam logic [2:0] KindPlain = 3'd0;
  localparam logic [2:0] KindRpt = 3'd1;
  localparam logic [2:0] KindRptb = 3'd2;
  localparam logic [2:0] KindBcc = 3'd3;
  localparam logic [2:0] KindRet = 3'd4;
  localparam logic [2:0] KindReti = 3'd5;

  // Flag bits of cfct that the repeat state is saved in
  function automatic word_t cfct_flags(input word_t cfct);
    return flags_of(restore_flags('0, cfct));
  endfunction

  // Repeat state as the instruction set sees it: counters only while in use
  function automatic logic same_repeat(input flow_state_t actual, input flow_state_t expected);
    logic same;
    same = actual.rpt_active == expected.rpt_active &&
        (!expected.rpt_active || actual.rptc == expected.rptc);
    for (int unsigned level = 0; level < 2; level++) begin
      same &= actual.level[level].active == expected.level[level].active;
      if (expected.level[level].active) begin
        same &= actual.level[level].brc == expected.level[level].brc &&
            actual.level[level].rsa == expected.level[level].rsa &&
            actual.level[level].rea == expected.level[level].rea;
      end
    end
    return same;
  endfunction

  // ---------------------------------------------------------------------------
  // FLOW UNIT
  // ---------------------------------------------------------------------------
  iq_window_t window;
  packet_t dec_pkt;
  stage_vec_t hold;
  stage_vec_t flush;
  logic d_valid;
  logic d_entry;
  reg_use_t d_regs;
  logic d_alt_block;
  logic d_dispatch;
  packet_t d_pkt;
  side_t d_side;
  logic [3:0] consume;
  redirect_t redirect;
  loop_level_t [1:0] loop;
  logic loop_back;
  logic r_mispredict;
  packet_t r_pkt;
  side_t r_side;
  logic w_commit;
  logic w_flush;
  flow_state_t com_state;
  logic preempt;
  logic wait_ready;
  pc_t wait_pc;
  logic wait_take;
  acc_t [3:0] acc_r;

  // verilator lint_off UNUSEDSIGNAL
  logic user, loop_load, vbr_par_bad, idle, ac1_read_ok;
  logic [1:0] alt_release;
  alt_fill_t alt_fill;
  btb_update_t btb_update;
  reg_write_t [9:0] w_pfu;
  flow_par_t com_par_bad;
  pc_t vbr;
  irq_answer_t irq_answer;
  kept_level_t wait_level;
  // verilator lint_on UNUSEDSIGNAL

  packet_t [NumStages-1:1] pkt_q;
  side_t [NumStages-1:1] side_q;
  flow_state_t [NumStages-1:1] snap_q;  // reference state after each packet in flight

  // a0 is zero exactly when the branch in R is taken
  always_comb begin
    acc_r = '0;
    acc_r[0] = acc_t'(!taken_i);
  end

  hii_pfu u_pfu (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fetch_en_i     (1'b1),
      .boot_addr_i    ('0),
      .window_i       (window),
      .dec_pkt_i      (dec_pkt),
      .dec_btb_taken_i(1'b0),
      .dec_btb_wrong_i(1'b0),
      .user_o         (user),
      .d_valid_o      (d_valid),
      .d_entry_o      (d_entry),
      .d_regs_o       (d_regs),
      .d_alt_block_o  (d_alt_block),
      .alt_free_i     (2'b11),
      .alt_left_i     ('0),
      .alt_older_i    (1'b0),
      .itcm_ext_i     (1'b0),
      .alt_release_o  (alt_release),
      .hold_i         (hold),
      .d_dispatch_o   (d_dispatch),
      .d_pkt_o        (d_pkt),
      .d_side_o       (d_side),
      .consume_o      (consume),
      .redirect_o     (redirect),
      .alt_fill_o     (alt_fill),
      .btb_update_o   (btb_update),
      .loop_o         (loop),
      .loop_load_o    (loop_load),
      .loop_back_i    (loop_back),
      .pkt_i          (pkt_q),
      .side_i         (side_q),
      .acc_r_i        (acc_r),
      .t_r_i          ('0),
      .st0_r_i        ('0),
      .r_par_bad_i    ('0),
      .r_mispredict_o (r_mispredict),
      .r_pkt_o        (r_pkt),
      .r_side_o       (r_side),
      .w_fault_i      (w_fault_i),
      .w_watch_i      (1'b0),
      .dbg_write_i    (1'b0),
      .w_commit_o     (w_commit),
      .w_flush_o      (w_flush),
      .w_ext_i        ('0),
      .w_pfu_o        (w_pfu),
      .com_state_o    (com_state),
      .com_par_bad_o  (com_par_bad),
      .vbr_o          (vbr),
      .vbr_par_bad_o  (vbr_par_bad),
      .irq_offer_i    (irq_offer_i),
      .irq_wake_i     (1'b0),
      .irq_answer_o   (irq_answer),
      .ac1_keep_i     (ac1_keep_i),
      .preempt_o      (preempt),
      .wait_ready_i   (wait_ready),
      .wait_pc_i      (wait_pc),
      .wait_take_o    (wait_take),
      .wait_level_o   (wait_level),
      .idle_o         (idle)
  );

  // ---------------------------------------------------------------------------
  // PIPELINE
  // ---------------------------------------------------------------------------
  // Stage registers advance as in hii_core, with the interlocks of hii_hazard.
  // The frame words reach a ret or reti on its way from R to X.
  hii_hazard u_hazard (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .d_valid_i     (d_valid),
      .d_entry_i     (d_entry),
      .d_regs_i      (d_regs),
      .d_alt_block_i (d_alt_block),
      .d_stop_i      (d_stop_i),
      .pkt_i         (pkt_q),
      .mmr_i         ('0),
      .dm_ac1_hold_i (dm_ac1_hold_i),
      .dm_w_hold_i   (dm_w_hold_i),
      .r_ext_wait_i  (r_ext_wait_i),
      .w_space_wait_i(w_space_wait_i),
      .wait_flush_i  (wait_take),
      .w_flush_i     (w_flush),
      .r_mispredict_i(r_mispredict),
      .preempt_i     (preempt),
      .ac1_keep_i    (ac1_keep_i),
      .w_commit_i    (w_commit),
      .ac1_read_ok_o (ac1_read_ok),
      .hold_o        (hold),
      .flush_o       (flush)
  );

  // The oldest packet waits on the external data unit
  always_comb begin
    wait_ready = 1'b0;
    wait_pc = '0;
    if (pkt_q[StW].valid && w_space_wait_i) begin
      wait_ready = 1'b1;
      wait_pc = pkt_q[StW].pc;
    end else if (pkt_q[StR].valid && r_ext_wait_i && !pkt_q[StX].valid && !pkt_q[StW].valid) begin
      wait_ready = 1'b1;
      wait_pc = pkt_q[StR].pc;
    end
  end

  packet_t [NumStages-1:1] pkt_in;
  side_t [NumStages-1:1] side_in;
  flow_state_t [NumStages-1:1] snap_in;
  flow_state_t ref_after;  // reference state after the dispatched packet

  always_comb begin
    pkt_in = pkt_q;
    side_in = side_q;
    snap_in = snap_q;
    pkt_in[StAd] = d_pkt;
    pkt_in[StAd].valid = d_dispatch;
    side_in[StAd] = d_side;
    snap_in[StAd] = ref_after;
    for (int unsigned stage = 32'(StAc1); stage < NumStages; stage++) begin
      pkt_in[stage]  = pkt_q[stage-1];
      side_in[stage] = side_q[stage-1];
      snap_in[stage] = snap_q[stage-1];
    end
    pkt_in[StX] = r_pkt;
    side_in[StX] = r_side;
    side_in[StX].opnd_c = 32'(frame_reta_i);
    side_in[StX].opnd_d = 32'(frame_cfct_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_q  <= '0;
      side_q <= '0;
      snap_q <= '0;
    end else begin
      for (int unsigned stage = 1; stage < NumStages; stage++) begin
        if (hold[stage]) begin
          if (flush[stage]) begin
            pkt_q[stage].valid <= 1'b0;
          end
        end else if (hold[stage-1] || flush[stage-1]) begin
          pkt_q[stage].valid <= 1'b0;
        end else begin
          pkt_q[stage]  <= pkt_in[stage];
          side_q[stage] <= side_in[stage];
          snap_q[stage] <= snap_in[stage];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // QUEUE AND DECODE
  // ---------------------------------------------------------------------------
  // The head follows redirects at once and loops back as in formal_repeat.
  // The program repeats every SLOTS packets, so that vectors and return
  // addresses land in it.
  pc_t head_pc_q;
  logic fetching_q;
  logic [SlotWidth-1:0] head_slot;
  logic [2:0] head_kind;
  logic [1:0] level_back;
  pc_t back_start;

  for (genvar level = 0; level < 2; level++) begin : gen_back
    assign level_back[level] = loop[level].active && head_pc_q == loop[level].last &&
        loop[level].count != '0;
  end

  assign loop_back  = body_held_i && |level_back;
  assign back_start = level_back[1] ? loop[1].start : loop[0].start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_pc_q  <= '0;
      fetching_q <= 1'b0;
    end else if (redirect.valid) begin
      head_pc_q  <= redirect.target;
      fetching_q <= 1'b1;
    end else if (loop_back && consume != '0) begin
      head_pc_q <= back_start;
    end else begin
      head_pc_q <= head_pc_q + pc_t'(consume);
    end
  end

  assign head_slot = head_pc_q[1+:SlotWidth];
  assign head_kind = prog_kind_i[head_slot];

  always_comb begin
    window = '0;
    window.pc = head_pc_q;
    for (int unsigned index = 0; index < WindowBytes; index++) begin
      window.bytes[index].valid = fetch_valid_i && fetching_q;
    end
    // The alternate-path fill knows a bcc by its window bytes. A bcc is four
    // bytes long, so its offset is scaled from these packets to keep the
    // branch to the next packet at offset 4.
    if (head_kind == KindBcc) begin
      window.bytes[0].data = 8'(OpBcc);
      {window.bytes[3].data, window.bytes[2].data} =
          word_t'((pc_t'(PacketBytes) * pc_t'(prog_last_i[head_slot]) - head_pc_q) *
                  pc_t'(4 / PacketBytes));
    end
    dec_pkt = '0;
    dec_pkt.valid = 1'b1;
    dec_pkt.pc = head_pc_q;
    dec_pkt.len = 4'(PacketBytes);
    dec_pkt.flow.count = word_t'(prog_count_i[head_slot]);
    dec_pkt.flow.target = pc_t'(PacketBytes) * pc_t'(prog_last_i[head_slot]);
    dec_pkt.flow.pred_taken = prog_taken_i[head_slot];
    unique case (head_kind)
      KindRpt:  dec_pkt.flow.kind = FlowRpt;
      KindRptb: dec_pkt.flow.kind = FlowRptb;
      KindBcc:  dec_pkt.flow.kind = FlowBcc;
      KindRet:  dec_pkt.flow.kind = FlowRet;
      KindReti: dec_pkt.flow.kind = FlowReti;
      default:  ;
    endcase
    // Register use of ret and reti as the decoder gives it. D adds the reads
    // of a ret itself but not those of a reti, so without them here a reti
    // would pass D beside a ret in flight and restore from its stale cfct.
    if (head_kind inside {KindRet, KindReti}) begin
      dec_pkt.regs.rd_ad[head_kind == KindRet ? RegSp : RegSsp] = 1'b1;
      dec_pkt.regs.wr_ad = dec_pkt.regs.rd_ad;
      dec_pkt.regs.rd_d[RegReta] = 1'b1;
      dec_pkt.regs.rd_d[RegCfct] = 1'b1;
      dec_pkt.regs.wr_w = dec_pkt.regs.rd_d;
    end
    if (head_kind == KindReti) begin
      dec_pkt.regs.wr_w[RegSt1] = 1'b1;
      dec_pkt.regs.serialize = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  // The speculative reference steps at each dispatch. Each packet carries the
  // reference state after itself, the committed reference follows W, and each
  // restart sets the speculative reference to the state the instruction set
  // gives: the committed state for a fault at W or a take at a waiting
  // packet, the state after the branch for a mispredict, and the state after
  // the youngest packet left in place for an interrupt take. A reti restores
  // its flags at W, where it restarts the pipeline.
  flow_state_t com_ref_q;
  flow_state_t com_ref_d;
  flow_state_t keep_ref;
  flow_state_t restore_state;
  logic restore;
  logic ref_repeat;
  logic [1:0] ref_active;
  logic [1:0] ref_kind;

  always_comb begin
    com_ref_d = com_ref_q;
    if (w_commit) begin
      com_ref_d = snap_q[StW];
      if (pkt_q[StW].flow.kind == FlowReti) begin
        com_ref_d = restore_flags(snap_q[StW], snap_q[StW].cfct);
        com_ref_d.cfct = frame_cfct_i;
      end
    end
    keep_ref = com_ref_d;
    for (int stage = NumStages - 1; stage >= 32'(StAc1); stage--) begin
      if (pkt_q[stage].valid && (stage != 32'(StAc1) || ac1_keep_i)) begin
        keep_ref = snap_q[stage];
      end
    end
    restore = w_flush || wait_take || r_mispredict || preempt;
    if (w_flush || wait_take) begin
      restore_state = com_ref_d;
    end else if (r_mispredict) begin
      restore_state = snap_q[StR];
    end else begin
      restore_state = keep_ref;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      com_ref_q <= '0;
    end else begin
      com_ref_q <= com_ref_d;
    end
  end

  assign ref_kind = head_kind == KindRpt ? 2'd1 : head_kind == KindRptb ? 2'd2 : 2'd0;

  repeat_reference #(
      .PACKET_BYTES(PacketBytes),
      .COUNT_WIDTH (COUNT_WIDTH),
      .RESTORE     (1'b1)
  ) u_reference (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dispatch_i     (d_dispatch),
      .pc_i           (head_pc_q),
      .kind_i         (d_entry ? 2'd0 : ref_kind),
      .count_i        (prog_count_i[head_slot]),
      .last_i         (dec_pkt.flow.target),
      .fault_i        (d_pkt.fault),
      .next_pc_i      (d_side.next_pc),
      .repeat_i       (consume == '0 && !d_entry),
      .rpt_active_i   (d_side.state.rpt_active),
      .rptc_i         (d_side.state.rptc),
      .level_i        (loop),
      .rpt_now_i      (u_pfu.spec.rpt_active),
      .rptc_now_i     (u_pfu.spec.rptc),
      .entry_i        (d_entry),
      .ret_i          (!d_entry && head_kind == KindRet),
      .free_next_i    (d_entry || head_kind inside {KindBcc, KindRet, KindReti}),
      .frame_cfct_i   (frame_cfct_i),
      .restore_i      (restore),
      .restore_state_i(restore_state),
      .repeat_o       (ref_repeat),
      .level_active_o (ref_active),
      .state_o        (ref_after)
  );

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // A cfct writer at W (ret, reti) leaves the speculative cfct stale until it
  // commits, and D reads cfct only once none is in flight.
  logic cfct_pending;
  logic restore_q;
  flow_state_t restored_q;  // what the restore gives
  logic [3:0] cause_q;  // fault or wait take, mispredict, interrupt take, return commit

  always_comb begin
    cfct_pending = 1'b0;
    for (int unsigned stage = 1; stage < NumStages; stage++) begin
      cfct_pending |= pkt_q[stage].valid && pkt_q[stage].regs.wr_w[RegCfct];
    end
  end

  // what the properties compare
  logic spec_restored;  // speculative state as the restore gives it
  logic com_matches;  // committed state and saved flags as the reference
  logic cfct_matches;  // speculative saved flags as the reference

  assign spec_restored = same_repeat(u_pfu.spec, restored_q);
  assign com_matches = same_repeat(
      com_state, com_ref_q
  ) && cfct_flags(
      com_state.cfct
  ) == cfct_flags(
      com_ref_q.cfct
  );
  assign cfct_matches = cfct_flags(u_pfu.spec.cfct) == cfct_flags(u_reference.ref_cfct_q);

  // A take meets a held W, and its entry moves from AD to AC1 while W holds
  logic take_under_hold;
  logic entry_passes;
  logic entry_ad_held_q;  // an entry in AD while W holds

  assign take_under_hold = preempt && pkt_q[StW].valid && hold[StW];
  assign entry_passes = entry_ad_held_q && pkt_q[StAc1].valid &&
      side_q[StAc1].entry == EntryIrq && pkt_q[StAc2].valid && hold[StW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_ad_held_q <= 1'b0;
    end else begin
      entry_ad_held_q <= pkt_q[StAd].valid && side_q[StAd].entry == EntryIrq && hold[StW] &&
          !flush[StAd];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_q  <= 1'b0;
      restored_q <= '0;
      cause_q    <= '0;
    end else begin
      restore_q <= restore;
      restored_q <= restore_state;
      cause_q <= {
        w_commit && pkt_q[StW].flow.kind inside {FlowRet, FlowReti},
        preempt && !w_flush && !wait_take,
        r_mispredict,
        (w_flush && !w_commit) || wait_take
      };
    end
  end

`ifdef FORMAL
  logic started_q;
  logic [SLOTS-1:0][2:0] kind_q;
  logic [SLOTS-1:0][COUNT_WIDTH-1:0] count_q;
  logic [SLOTS-1:0][SlotWidth-1:0] last_q;
  logic [SLOTS-1:0] taken_q;
  pc_t frame_reta_q;
  word_t frame_cfct_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    kind_q <= prog_kind_i;
    count_q <= prog_count_i;
    last_q <= prog_last_i;
    taken_q <= prog_taken_i;
    frame_reta_q <= frame_reta_i;
    frame_cfct_q <= frame_cfct_i;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // committed copy and speculative copy after every restore
      assert (com_matches);
      assert (!restore_q || spec_restored);
      // saved flags as an entry or ret reads them
      assert (cfct_pending || cfct_matches);
      if (COVER) begin
        cover (cause_q[0] && (u_pfu.spec.level[0].active || u_pfu.spec.rpt_active));
        cover (cause_q[1] && u_pfu.spec.level[0].active);
        cover (cause_q[2] && pkt_q[StAc2].valid && u_pfu.spec.level[0].active);
        cover (cause_q[3]);
        cover (d_dispatch && d_entry && u_pfu.spec.level[0].active);
        cover (take_under_hold && u_pfu.spec.level[0].active);
        cover (entry_passes);
        cover (r_mispredict && pkt_q[StW].valid && hold[StW]);
      end
    end
  end

  always @(posedge clk_i) begin
    // reset in the first cycle only
    assume (rst_ni == started_q);

    // LEGAL PROGRAMS
    // One program for the whole run and one frame. The packet after rpt and the
    // last packet of a body are plain, a body ends after its rptb, no rptb meets
    // two active levels, and the frame has no repeat flag set.
    if (started_q) begin
      assume (prog_kind_i == kind_q && prog_count_i == count_q && prog_last_i == last_q &&
              prog_taken_i == taken_q && frame_reta_i == frame_reta_q &&
              frame_cfct_i == frame_cfct_q);
    end
    assume (frame_reta_i[0] == 1'b0 && frame_cfct_i[CfctRptb1Act:CfctRptAct] == '0);
    for (int unsigned index = 0; index < SLOTS; index++) begin
      assume (prog_kind_i[index] <= KindReti);
      assume (MISPREDICTS || prog_kind_i[index] != KindBcc);
      assume (RETURNS || !(prog_kind_i[index] inside {KindRet, KindReti}));
      if (prog_kind_i[index] == KindRpt) begin
        assume (index + 1 < SLOTS && prog_kind_i[index+1] == KindPlain);
      end
      if (prog_kind_i[index] == KindRptb) begin
        assume (32'(prog_last_i[index]) > index && prog_kind_i[prog_last_i[index]] == KindPlain);
      end
    end
    if (d_dispatch && !d_entry && !ref_repeat && head_kind == KindRptb) begin
      assume (!(&ref_active));
    end

    // EVENTS
    // No fault on an entry at W, whose frame push takes the slot 14 path, and
    // none on a packet that is not there. The AC1 read is under way only for a
    // packet that reads.
    if (!FAULTS || !pkt_q[StW].valid || side_q[StW].entry != EntryNone) begin
      assume (w_fault_i == FaultNone);
    end
    // Every vector lands on the first packet of the program, so one slot of
    // each kind stands for all of them.
    assume (w_fault_i == FaultNone || w_fault_i == FaultIllegal);
    assume (irq_offer_i.slot == (irq_offer_i.nmi ? 8'd1 : 8'd16));
    if (!FAULTS) begin
      assume (!r_ext_wait_i && !w_space_wait_i);
    end
    // An entry pushes its frame into the DTCM or pushes nothing, so it never
    // waits on the external data unit.
    if (pkt_q[StW].valid && side_q[StW].entry != EntryNone) begin
      assume (!w_space_wait_i);
    end
    if (pkt_q[StR].valid && side_q[StR].entry != EntryNone) begin
      assume (!r_ext_wait_i);
    end
    if (!IRQS) begin
      assume (!irq_offer_i.valid);
    end
    assume (!ac1_keep_i || pkt_q[StAc1].valid && !pkt_q[StAc1].regs.serialize);
  end
`endif

endmodule
