// Program flow: dispatch, repeats, prediction, branch resolution, entries and returns.
`include "hii_assert.svh"

module hii_pfu
  import hii_pkg::*;
  import hii_core_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        fetch_en_i,
    input  pc_t                         boot_addr_i,
    // D: queue head and decode
    input  iq_window_t                  window_i,
    input  packet_t                     dec_pkt_i,
    input  logic                        dec_btb_taken_i,
    input  logic                        dec_btb_wrong_i,
    output logic                        user_o,           // speculative mode for decode
    // D: candidate, interlock and dispatch
    output logic                        d_valid_o,
    output logic                        d_entry_o,
    output reg_use_t                    d_regs_o,
    output logic                        d_alt_block_o,
    input  logic        [          1:0] alt_free_i,       // alternate buffers idle in fetch
    input  logic        [          3:0] alt_left_i,       // words each fill has to request
    input  logic                        alt_older_i,      // buffer whose fill goes first
    input  logic                        itcm_ext_i,       // slave or debug access to the ITCM
    output logic        [          1:0] alt_release_o,    // owner resolved or flushed
    input  stage_vec_t                  hold_i,
    output logic                        d_dispatch_o,
    output packet_t                     d_pkt_o,
    output side_t                       d_side_o,
    output logic        [          3:0] consume_o,        // bytes leaving the queue head
    // fetch control
    output redirect_t                   redirect_o,
    output alt_fill_t                   alt_fill_o,
    output btb_update_t                 btb_update_o,
    output loop_level_t [          1:0] loop_o,
    output logic                        loop_load_o,
    input  logic                        loop_back_i,      // the queue loops back on consume
    // packets in AD to W
    input  packet_t     [NumStages-1:1] pkt_i,
    input  side_t       [NumStages-1:1] side_i,
    // R: condition operands bypassed from the X/W register
    input  acc_t        [          3:0] acc_r_i,
    input  word_t       [          3:0] t_r_i,
    input  word_t                       st0_r_i,
    input  reg_mask_t                   r_par_bad_i,      // those values failing parity
    output logic                        r_mispredict_o,
    output packet_t                     r_pkt_o,          // packet leaving R, as it goes on
    output side_t                       r_side_o,
    // W
    input  fault_e                      w_fault_i,        // packet fault or register parity
    input  logic                        w_watch_i,        // a debug watchpoint stops the packet
    input  logic                        dbg_write_i,      // w_ext_i holds a debug register write
    output logic                        w_commit_o,
    output logic                        w_flush_o,        // flush everything younger than W
    input  ext_writes_t                 w_ext_i,          // normalized DU and window writes
    output reg_write_t  [          9:0] w_pfu_o,          // flow registers the packet changed
    output flow_state_t                 com_state_o,      // committed copies
    output flow_par_t                   com_par_bad_o,    // committed copies failing parity
    output pc_t                         vbr_o,
    output logic                        vbr_par_bad_o,
    // interrupts and idle
    input  irq_offer_t                  irq_offer_i,
    input  logic                        irq_wake_i,
    output irq_answer_t                 irq_answer_o,
    input  logic                        ac1_keep_i,       // the take keeps the AC1 packet
    output logic                        preempt_o,        // an entry flushes D, AD and AC1
    input  logic                        wait_ready_i,     // oldest packet waits on the bus
    input  pc_t                         wait_pc_i,
    output logic                        wait_take_o,      // an entry flushes that packet
    output kept_level_t                 wait_level_o,     // level that keeps its load answer
    output logic                        idle_o            // idle committed, pipeline empty
);

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  flow_state_t       spec;
  flow_state_t       spec_d;
  flow_state_t       com;
  flow_state_t       com_d;
  flow_par_t         spec_par;
  flow_par_t         spec_par_d;
  flow_par_t         com_par;
  flow_par_t         com_par_d;
  pc_t               vbr;
  pc_t               vbr_d;
  logic              vbr_par;
  logic              vbr_par_d;
  flow_par_t         com_bad;  // committed fields failing parity
  logic              vbr_bad;
  pc_t               entry_base;  // vector base of entries
  pc_t               npc_q;  // address of the packet D dispatches next
  pc_t               npc_d;
  logic              npc_known_q;
  logic              npc_known_d;
  logic              npc_loop_q;  // npc is a loop-back start address
  logic              npc_loop_d;
  redirect_t         redirect_q;
  redirect_t         redirect_d;
  btb_update_t       btb_update_q;
  btb_update_t       btb_update_d;
  logic              loop_load_q;
  logic              loop_load_d;
  logic              idle_q;
  logic              idle_d;
  logic        [2:0] irq_level_q;
  logic              started_q;

  entry_req_t        entry_q;
  entry_req_t        entry_d;

  localparam flow_state_t ResetState = '{
      rpt_active: 1'b0,
      rptc: '0,
      level: '0,
      reta: '0,
      cfct: '0,
      st1: St1ResetValue
  };

  // The flow registers and their parity sit in unpacked arrays, so that an
  // upset testbench can write stored bits without a second driver in lint.
  flow_state_t spec_q[1];
  flow_state_t com_q[1];
  flow_par_t spec_par_q[1];
  flow_par_t com_par_q[1];
  pc_t vbr_q[1];
  logic vbr_par_q[1];

  assign spec     = spec_q[0];
  assign com      = com_q[0];
  assign spec_par = spec_par_q[0];
  assign com_par  = com_par_q[0];
  assign vbr      = vbr_q[0];
  assign vbr_par  = vbr_par_q[0];

  // ---------------------------------------------------------------------------
  // IN-FLIGHT SUMMARY
  // ---------------------------------------------------------------------------
  logic [1:0] alt_busy;
  logic       irq_in_flight;
  logic       nmi_in_flight;
  logic       pipe_empty;

  always_comb begin
    alt_busy = '0;
    irq_in_flight = 1'b0;
    nmi_in_flight = 1'b0;
    pipe_empty = 1'b1;
    for (int unsigned stage = 1; stage < NumStages; stage++) begin
      if (pkt_i[stage].valid) begin
        pipe_empty = 1'b0;
        if (side_i[stage].entry == EntryIrq) begin
          if (side_i[stage].nmi) begin
            nmi_in_flight = 1'b1;
          end else begin
            irq_in_flight = 1'b1;
          end
        end
        if (stage <= 32'(StR) && side_i[stage].alt) begin
          alt_busy[side_i[stage].alt_tag] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // W: COMMIT, EXCEPTIONS AND RESTARTS
  // ---------------------------------------------------------------------------
  // W looks at the flow fields of its packet only
  // verilator lint_off UNUSEDSIGNAL
  packet_t    w_pkt;
  side_t      w_side;
  // verilator lint_on UNUSEDSIGNAL
  logic       w_commit;
  logic       w_restart;  // D and fetch restart from W
  redirect_t  w_redirect;
  entry_req_t w_entry;
  logic       w_st1_write;
  flow_par_t  ext_fields;

  assign w_pkt  = pkt_i[StW];
  assign w_side = side_i[StW];

  hii_pfu_commit u_commit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .w_pkt_i     (w_pkt),
      .w_side_i    (w_side),
      .hold_w_i    (hold_i[StW]),
      .w_fault_i   (w_fault_i),
      .w_watch_i   (w_watch_i),
      .dbg_write_i (dbg_write_i),
      .w_ext_i     (w_ext_i),
      .com_i       (com),
      .com_par_i   (com_par),
      .vbr_i       (vbr),
      .vbr_par_i   (vbr_par),
      .commit_o    (w_commit),
      .restart_o   (w_restart),
      .redirect_o  (w_redirect),
      .entry_o     (w_entry),
      .st1_write_o (w_st1_write),
      .ext_fields_o(ext_fields),
      .com_d_o     (com_d),
      .com_par_d_o (com_par_d),
      .vbr_d_o     (vbr_d),
      .vbr_par_d_o (vbr_par_d),
      .com_bad_o   (com_bad),
      .vbr_bad_o   (vbr_bad),
      .entry_base_o(entry_base),
      .w_pfu_o     (w_pfu_o),
      .irq_answer_o(irq_answer_o)
  );

  assign w_commit_o = w_commit;
  assign w_flush_o  = w_restart;

  // ---------------------------------------------------------------------------
  // R: BRANCH RESOLUTION
  // ---------------------------------------------------------------------------
  // R looks at the flow fields of its packet only
  // verilator lint_off UNUSEDSIGNAL
  packet_t       r_pkt;
  side_t         r_side;
  // verilator lint_on UNUSEDSIGNAL
  logic          r_mispredict;
  logic          wait_take;  // an entry flushes a packet waiting on the bus
  pc_t           r_target;
  logic          btb_mark_wrong;
  logic    [2:0] btb_mark_len;

  assign r_pkt  = pkt_i[StR];
  assign r_side = side_i[StR];

  // A take at a packet waiting in W flushes R too, and R may resolve beside it now that a W
  // hold stops only the full stages behind it
  hii_pfu_resolve u_resolve (
      .r_pkt_i     (r_pkt),
      .r_side_i    (r_side),
      .hold_r_i    (hold_i[StR]),
      .restart_i   (w_restart || wait_take),
      .acc_r_i     (acc_r_i),
      .t_r_i       (t_r_i),
      .st0_r_i     (st0_r_i),
      .r_par_bad_i (r_par_bad_i),
      .r_pkt_o     (r_pkt_o),
      .r_side_o    (r_side_o),
      .mispredict_o(r_mispredict),
      .target_o    (r_target),
      .mark_wrong_i(btb_mark_wrong),
      .mark_pc_i   (window_i.pc),
      .mark_len_i  (btb_mark_len),
      .btb_update_o(btb_update_d)
  );

  assign r_mispredict_o = r_mispredict;

  // ---------------------------------------------------------------------------
  // D: CANDIDATE
  // ---------------------------------------------------------------------------
  logic       win_valid;
  logic       win_match;
  logic       win_ready;
  logic       cand_entry;
  // verilator lint_off UNUSEDSIGNAL
  entry_req_t cand_req;  // valid is implied by cand_entry
  // verilator lint_on UNUSEDSIGNAL
  packet_t    cand_pkt;
  side_t      cand_side;
  logic       cand_valid;
  logic       repeat_again;
  logic       alt_tag;
  logic       bcc_next;  // the head is a bcc to the next packet
  redirect_t  d_redirect;
  redirect_t  cand_redirect;
  logic       d_loop_load;
  logic       d_npc_loop;
  logic       dispatch;

  assign win_valid = window_i.bytes[0].valid;
  assign win_match = win_valid && (!npc_known_q || window_i.pc == npc_q);
  assign win_ready = !idle_q && !redirect_q.valid && win_match && dec_pkt_i.valid;

  // INTERRUPT TAKE
  flow_state_t keep_state;  // D state after the packets an entry leaves in place
  flow_state_t keep_changed_held;
  logic        ac1_flush;
  pc_t         take_pc;
  logic        preempt;
  entry_req_t  wait_entry;

  hii_pfu_irq u_irq (
      .pkt_i          (pkt_i),
      .side_i         (side_i),
      .hold_w_i       (hold_i[StW]),
      .r_state_i      (r_side_o.state),
      .r_changed_i    (r_side_o.changed),
      .com_i          (com),
      .ac1_keep_i     (ac1_keep_i),
      .npc_i          (npc_q),
      .npc_known_i    (npc_known_q),
      .busy_i         (entry_q.valid || redirect_q.valid),
      .restart_i      (w_restart || r_mispredict),
      .irq_offer_i    (irq_offer_i),
      .irq_in_flight_i(irq_in_flight),
      .nmi_in_flight_i(nmi_in_flight),
      .irq_level_i    (irq_level_q),
      .wait_ready_i   (wait_ready_i),
      .wait_pc_i      (wait_pc_i),
      .preempt_o      (preempt),
      .ac1_flush_o    (ac1_flush),
      .take_pc_o      (take_pc),
      .keep_state_o   (keep_state),
      .keep_changed_o (keep_changed_held),
      .wait_take_o    (wait_take),
      .wait_entry_o   (wait_entry),
      .wait_level_o   (wait_level_o)
  );

  assign wait_take_o = wait_take;

  always_comb begin
    cand_entry = entry_q.valid;
    cand_req   = entry_q;
  end

  hii_pfu_dispatch u_dispatch (
      .pc_i           (window_i.pc),
      .dec_pkt_i      (dec_pkt_i),
      .dec_btb_taken_i(dec_btb_taken_i),
      .spec_i         (spec),
      .vbr_i          (entry_base),
      .entry_i        (cand_entry),
      .entry_req_i    (cand_req),
      .window_ready_i (win_ready),
      .alt_tag_i      (alt_tag),
      .bcc_next_i     (bcc_next),
      .valid_o        (cand_valid),
      .pkt_o          (cand_pkt),
      .side_o         (cand_side),
      .repeat_o       (repeat_again),
      .redirect_o     (cand_redirect),
      .loop_load_o    (d_loop_load),
      .npc_loop_o     (d_npc_loop)
  );

  packet_t  d_pkt;
  reg_idx_e d_par_reg;

  hii_pfu_check u_check (
      .window_i        (window_i),
      .dec_btb_taken_i (dec_btb_taken_i),
      .dec_btb_wrong_i (dec_btb_wrong_i),
      .dec_fault_i     (dec_pkt_i.fault),
      .open_i          (!idle_q && !redirect_q.valid),
      .win_match_i     (win_match),
      .npc_i           (npc_q),
      .npc_known_i     (npc_known_q),
      .npc_loop_i      (npc_loop_q),
      .spec_i          (spec),
      .spec_par_i      (spec_par),
      .com_st1_bad_i   (com_bad[0]),
      .vbr_bad_i       (vbr_bad),
      .cand_valid_i    (cand_valid),
      .cand_entry_i    (cand_entry),
      .cand_fallback_i (cand_req.kind == EntryFallback),
      .cand_pkt_i      (cand_pkt),
      .cand_next_pc_i  (cand_side.next_pc),
      .cand_redirect_i (cand_redirect),
      .dispatch_i      (dispatch),
      .redirect_o      (d_redirect),
      .pkt_o           (d_pkt),
      .par_reg_o       (d_par_reg),
      .btb_mark_wrong_o(btb_mark_wrong),
      .btb_mark_len_o  (btb_mark_len)
  );

  assign d_valid_o = cand_valid;
  assign d_entry_o = cand_entry;
  assign d_regs_o  = cand_pkt.regs;

  // ---------------------------------------------------------------------------
  // ALTERNATE FILL
  // ---------------------------------------------------------------------------
  logic        fill_head_ok;
  logic        fill_own;
  logic        fill_tag;
  logic  [1:0] fill_release;
  logic  [2:1] flight_alt;  // AD and AC1 own a buffer
  logic  [2:1] flight_tag;
  logic        cand_jump;  // a kind that D can redirect for
  side_t       d_side;

  assign fill_head_ok = !cand_entry && !idle_q && !redirect_q.valid && win_match;
  assign cand_jump = cand_pkt.flow.kind inside {FlowB, FlowBcc, FlowCall, FlowRet};

  for (genvar stage = 1; stage <= 2; stage++) begin : gen_flight_alt
    assign flight_alt[stage] = pkt_i[stage].valid && side_i[stage].alt;
    assign flight_tag[stage] = side_i[stage].alt_tag;
  end

  hii_pfu_alt u_alt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .window_i    (window_i),
      .head_ok_i   (fill_head_ok),
      .user_i      (spec.st1[St1Um]),
      .alt_idle_i  (alt_free_i),
      .alt_busy_i  (alt_busy),
      .alt_left_i  (alt_left_i),
      .alt_older_i (alt_older_i),
      .itcm_ext_i  (itcm_ext_i),
      .cand_valid_i(cand_valid),
      .cand_alt_i  (cand_side.alt && !cand_entry),
      .cand_jump_i (cand_jump),
      .flight_alt_i(flight_alt),
      .flight_tag_i(flight_tag),
      .dispatch_i  (dispatch),
      .alt_fill_o  (alt_fill_o),
      .alt_tag_o   (alt_tag),
      .own_o       (fill_own),
      .own_tag_o   (fill_tag),
      .block_o     (d_alt_block_o),
      .release_o   (fill_release),
      .bcc_next_o  (bcc_next)
  );

  always_comb begin
    d_side = cand_side;
    d_side.par_reg = d_par_reg;
    if (fill_own) begin
      d_side.alt_tag = fill_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // D: DISPATCH
  // ---------------------------------------------------------------------------
  // A take at a waiting packet flushes D too, which a bubble may have left free to dispatch
  assign dispatch = cand_valid && !hold_i[StD] && !w_restart && !r_mispredict && !preempt &&
      !wait_take;
  assign d_dispatch_o = dispatch;
  assign d_pkt_o = d_pkt;
  assign d_side_o = d_side;
  assign consume_o = dispatch && !cand_entry && !repeat_again ? dec_pkt_i.len : 4'd0;
  assign user_o = spec.st1[St1Um];

  // ---------------------------------------------------------------------------
  // NEXT STATE
  // ---------------------------------------------------------------------------
  // A restore takes only the D-state fields the kept packets wrote, because
  // their snapshots can predate an older packet's W write of the others.
  // A mispredict keeps X and a packet that W holds, which commits later.
  flow_state_t r_kept_changed;

  assign r_kept_changed = r_side_o.changed | (pkt_i[StX].valid ? side_i[StX].changed : '0) |
      (w_pkt.valid && hold_i[StW] ? w_side.changed : '0);

  function automatic flow_state_t merge(input flow_state_t base, input flow_state_t snapshot,
                                        input flow_state_t changed);
    return merge_fields(base, snapshot, flow_parity_any(changed));
  endfunction

  always_comb begin
    spec_d = spec;
    npc_d = npc_q;
    npc_known_d = npc_known_q;
    npc_loop_d = npc_loop_q;
    redirect_d = '0;
    loop_load_d = 1'b0;
    idle_d = idle_q;
    entry_d = entry_q;

    // W commit: the committed copy follows the packet, and both copies take
    // the X results and window writes
    if (w_commit) begin
      spec_d = apply_writes(spec, w_ext_i);
      if (w_pkt.flow.kind == FlowRet) begin
        spec_d.reta = com_d.reta;
        spec_d.cfct = com_d.cfct;
      end
      if (w_pkt.flow.kind == FlowIdle) begin
        idle_d = 1'b1;
      end
    end else if (dbg_write_i) begin
      spec_d = apply_writes(spec, w_ext_i);
    end
    // An interrupt taken before idle commits ends the sleep too, even if its
    // line has dropped since.
    if (irq_wake_i || preempt || entry_q.valid) begin
      idle_d = 1'b0;
    end

    if (!started_q) begin
      // first fetch from the boot address
      if (fetch_en_i) begin
        npc_d = boot_addr_i;
        npc_known_d = 1'b1;
        redirect_d.valid = 1'b1;
        redirect_d.kind = RedirFlush;
        redirect_d.target = boot_addr_i;
        redirect_d.user = 1'b0;
      end
    end else if (w_restart || wait_take) begin
      // restore from the committed copy and restart D
      spec_d = com_d;
      npc_d = w_restart ? w_redirect.target : wait_pc_i;
      npc_known_d = 1'b1;
      npc_loop_d = 1'b0;
      redirect_d = w_redirect;
      loop_load_d = 1'b1;
      entry_d = w_restart ? w_entry : wait_entry;
    end else if (r_mispredict) begin
      // keep everything up to the branch: D state from the branch packet
      spec_d = merge(com_d, r_side_o.state, r_kept_changed);
      npc_d = r_target;
      npc_known_d = 1'b1;
      npc_loop_d = 1'b0;
      redirect_d.valid = 1'b1;
      redirect_d.kind = RedirMispred;
      redirect_d.target = r_target;
      redirect_d.user = r_pkt.user;
      redirect_d.use_alt = r_side.alt;
      redirect_d.alt_tag = r_side.alt_tag;
      loop_load_d = 1'b1;
      // an interrupt waiting for injection is offered again after the branch
      entry_d = '0;
    end else if (preempt) begin
      spec_d = merge(com_d, keep_state, keep_changed_held);
      npc_d = take_pc;
      npc_known_d = 1'b1;
      npc_loop_d = ac1_flush || pkt_i[StAd].valid ? 1'b0 : npc_loop_q;
      entry_d = irq_entry(irq_offer_i, take_pc);
    end else begin
      if (dispatch) begin
        spec_d = cand_side.state;
        if (w_commit) begin
          spec_d = apply_writes(cand_side.state, w_ext_i);
        end
        // The packet in D was built on reta and cfct from before a ret that
        // commits now, so the ret's reload wins where the packet left them.
        if (w_commit && w_pkt.flow.kind == FlowRet) begin
          spec_d.reta = (spec_d.reta & cand_side.changed.reta) |
              (com_d.reta & ~cand_side.changed.reta);
          spec_d.cfct = (spec_d.cfct & cand_side.changed.cfct) |
              (com_d.cfct & ~cand_side.changed.cfct);
        end
        npc_d = cand_side.next_pc;
        npc_known_d = 1'b1;
        npc_loop_d = d_npc_loop;
        loop_load_d = d_loop_load;
        if (cand_entry) begin
          entry_d = '0;
        end
      end
      if (d_redirect.valid && (dispatch || !cand_valid)) begin
        redirect_d  = d_redirect;
        loop_load_d = 1'b1;
        if (cand_valid && cand_redirect.kind inside {RedirLoop, RedirPredict} && loop_back_i) begin
          redirect_d.valid = 1'b0;
        end
      end
      // A debug write reloads the loop registers of fetch, and a mode change refetches
      if (dbg_write_i) begin
        loop_load_d = 1'b1;
        if (npc_known_q && w_st1_write) begin
          redirect_d.valid = 1'b1;
          redirect_d.kind = RedirFlush;
          redirect_d.target = npc_q;
          redirect_d.user = spec_d.st1[St1Um];
          npc_loop_d = 1'b0;
        end
      end
    end

    // parity follows every update, and a restore takes the committed bits
    if (w_restart || wait_take) begin
      spec_par_d = com_par_d;
    end else if (r_mispredict || preempt) begin
      spec_par_d = next_parity(com_par_d, com_d, spec_d, '0);
    end else begin
      spec_par_d = next_parity(
        spec_par,
        spec,
        spec_d,
        (w_commit || dbg_write_i ? ext_fields : '0) |
                               (dispatch && cand_entry && cand_req.kind == EntryFallback ?
                                FallbackFields : '0)
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_q[0] <= ResetState;
      com_q[0] <= ResetState;
      spec_par_q[0] <= flow_parity(ResetState);
      com_par_q[0] <= flow_parity(ResetState);
      vbr_q[0] <= '0;
      vbr_par_q[0] <= 1'b0;
      npc_q <= '0;
      npc_known_q <= 1'b0;
      npc_loop_q <= 1'b0;
      redirect_q <= '0;
      btb_update_q <= '0;
      loop_load_q <= 1'b0;
      idle_q <= 1'b0;
      entry_q <= '0;
      irq_level_q <= '0;
      started_q <= 1'b0;
    end else begin
      started_q <= started_q || fetch_en_i;
      spec_q[0] <= spec_d;
      com_q[0] <= com_d;
      spec_par_q[0] <= spec_par_d;
      com_par_q[0] <= com_par_d;
      vbr_q[0] <= vbr_d;
      vbr_par_q[0] <= vbr_par_d;
      npc_q <= npc_d;
      npc_known_q <= npc_known_d;
      npc_loop_q <= npc_loop_d;
      redirect_q <= redirect_d;
      btb_update_q <= btb_update_d;
      loop_load_q <= loop_load_d;
      idle_q <= idle_d;
      entry_q <= entry_d;
      if (dispatch && cand_entry && cand_req.kind == EntryIrq && !cand_req.nmi) begin
        irq_level_q <= cand_req.level;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign redirect_o = redirect_q;

  // Release a buffer when its branch resolves as predicted or is flushed. A
  // mispredict that takes its buffer frees it inside fetch.
  always_comb begin
    alt_release_o = fill_release;
    if (r_pkt.valid && !hold_i[StR] && r_side.alt && !w_restart && !r_mispredict) begin
      alt_release_o[r_side.alt_tag] = 1'b1;
    end
    for (int unsigned stage = 1; stage <= 32'(StR); stage++) begin
      if (pkt_i[stage].valid && side_i[stage].alt) begin
        if (w_restart || wait_take || (r_mispredict && stage < 32'(StR)) ||
          (preempt && (stage == 32'(StAd) || stage == 32'(StAc1) && ac1_flush))) begin
          alt_release_o[side_i[stage].alt_tag] = 1'b1;
        end
      end
    end
  end
  assign btb_update_o = btb_update_q;
  assign loop_load_o = loop_load_q;
  assign com_state_o = com;
  assign com_par_bad_o = com_bad;
  assign vbr_o = vbr;
  assign vbr_par_bad_o = vbr_bad;
  assign preempt_o = preempt;
  assign idle_o = idle_q && pipe_empty && !entry_q.valid && !redirect_q.valid;

  for (genvar level = 0; level < 2; level++) begin : gen_loop
    assign loop_o[level].active = spec.level[level].active;
    assign loop_o[level].start  = spec.level[level].rsa;
    assign loop_o[level].last   = spec.level[level].rea;
    assign loop_o[level].count  = spec.level[level].brc;
  end

  // ---------------------------------------------------------------------------
  // UNUSED
  // ---------------------------------------------------------------------------
  logic unused_hold;

  assign unused_hold = ^{hold_i[StX], hold_i[StAc2], hold_i[StAc1], hold_i[StAd]};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  int unsigned nmi_entries;

  always_comb begin
    nmi_entries = 0;
    for (int unsigned stage = 1; stage < NumStages; stage++) begin
      if (pkt_i[stage].valid && side_i[stage].entry == EntryIrq && side_i[stage].nmi) begin
        nmi_entries++;
      end
    end
  end

  `HII_ASSERT(DispatchNeedsCandidate_A, !dispatch || cand_valid, clk_i, rst_ni)
  `HII_ASSERT(NoDispatchOnRedirect_A, !(dispatch && !cand_entry && redirect_q.valid), clk_i, rst_ni)
  `HII_ASSERT(ConsumeFits_A, consume_o <= 4'(MaxPacketBytes) || cand_pkt.fault != FaultNone, clk_i,
              rst_ni)
  `HII_ASSERT(OneRestart_A, !(w_restart && r_mispredict), clk_i, rst_ni)
  `HII_ASSERT(PreemptAlone_A, !(preempt && dispatch), clk_i, rst_ni)
  `HII_ASSERT(WaitTakeAlone_A, wait_take |-> !dispatch && !w_restart && !r_mispredict, clk_i,
              rst_ni)
  `HII_ASSERT(EntryWaitsAlone_A, entry_q.valid |-> !pkt_i[StAd].valid, clk_i, rst_ni)
  `HII_ASSERT(OneNmiInFlight_A, nmi_entries <= 1, clk_i, rst_ni)
  `HII_ASSERT(
      NmiAboveLines_A,
      !(dispatch && cand_entry && cand_req.kind == EntryIrq && !cand_req.nmi && nmi_in_flight),
      clk_i, rst_ni)
  `HII_ASSERT_KNOWN(RedirectKnown_A, redirect_q.valid, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(DispatchKnown_A, dispatch, clk_i, rst_ni)

endmodule
