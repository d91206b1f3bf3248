// D-stage checks of the program flow unit: queue refetch, state parity and stale BTB marks.
module hii_pfu_check
  import hii_pkg::*;
  import hii_core_pkg::*;
(
    input  iq_window_t        window_i,
    input  logic              dec_btb_taken_i,
    input  logic              dec_btb_wrong_i,
    input  fault_e            dec_fault_i,       // decode fault of the queued packet
    input  logic              open_i,            // not idle and no redirect pending
    input  logic              win_match_i,       // queue head at the expected address
    input  pc_t               npc_i,
    input  logic              npc_known_i,
    input  logic              npc_loop_i,
    // verilator lint_off UNUSEDSIGNAL
    input  flow_state_t       spec_i,
    // verilator lint_on UNUSEDSIGNAL
    input  flow_par_t         spec_par_i,
    input  logic              com_st1_bad_i,     // committed st1 fails parity
    input  logic              vbr_bad_i,
    input  logic              cand_valid_i,
    input  logic              cand_entry_i,
    input  logic              cand_fallback_i,   // the entry goes to slot 14
    input  packet_t           cand_pkt_i,
    input  pc_t               cand_next_pc_i,
    input  redirect_t         cand_redirect_i,
    input  logic              dispatch_i,
    output redirect_t         redirect_o,
    output packet_t           pkt_o,
    output reg_idx_e          par_reg_o,
    output logic              btb_mark_wrong_o,
    output logic        [2:0] btb_mark_len_o
);

  // ---------------------------------------------------------------------------
  // REFETCH
  // ---------------------------------------------------------------------------
  // Queued bytes that are not from the expected address are refetched. A BTB
  // mark inside a packet refetches it on the sequential path.
  always_comb begin
    redirect_o = cand_redirect_i;
    if (!cand_valid_i && open_i && window_i.bytes[0].valid && npc_known_i &&
        window_i.pc != npc_i) begin
      redirect_o.valid  = 1'b1;
      redirect_o.kind   = npc_loop_i ? RedirLoop : RedirDecode;
      redirect_o.target = npc_i;
      redirect_o.user   = spec_i.st1[St1Um];
    end else if (!cand_valid_i && open_i && win_match_i && dec_btb_wrong_i) begin
      redirect_o.valid  = 1'b1;
      redirect_o.kind   = RedirDecode;
      redirect_o.target = window_i.pc;
      redirect_o.user   = spec_i.st1[St1Um];
    end
  end

  // ---------------------------------------------------------------------------
  // STATE PARITY
  // ---------------------------------------------------------------------------
  // Parity of the speculative state the packet reads in D: the modes and the
  // rpt state always, each level's flag and end, its count and start while it
  // is active, and reta and cfct for calls, returns and entries. The
  // committed st1 is checked too, because the interrupt take reads its INTM.
  // An entry saves only the flags and reads vbr.
  flow_par_t spec_par_bad;
  flow_par_t spec_par_read;
  logic      com_st1_fail;
  logic      vbr_fail;

  always_comb begin
    spec_par_bad = flow_parity(spec_i) ^ spec_par_i;
    spec_par_read = '0;
    spec_par_read[0] = 1'b1;
    spec_par_read[3] = 1'b1;
    for (int unsigned level = 0; level < 2; level++) begin
      spec_par_read[6+3*level] = 1'b1;
      spec_par_read[4+3*level] = spec_i.level[level].active && !cand_entry_i;
      spec_par_read[5+3*level] = spec_i.level[level].active && !cand_entry_i;
    end
    if (cand_entry_i || cand_pkt_i.flow.kind inside {FlowCall, FlowCcall, FlowRet, FlowReti}) begin
      spec_par_read[1] = 1'b1;
      spec_par_read[2] = 1'b1;
    end
    com_st1_fail = com_st1_bad_i;
    vbr_fail = cand_entry_i && vbr_bad_i;
    // The slot 14 entry reads none of them and must never fault, or a bad
    // register would send it back to itself.
    if (cand_entry_i && cand_fallback_i) begin
      spec_par_read = '0;
      com_st1_fail = 1'b0;
      vbr_fail = 1'b0;
    end
    pkt_o = cand_pkt_i;
    if (|(spec_par_bad & spec_par_read)) begin
      par_reg_o = flow_field_reg(spec_par_bad & spec_par_read);
    end else if (com_st1_fail) begin
      par_reg_o = RegSt1;
    end else begin
      par_reg_o = RegVbr;
    end
    // The repeat-state faults of dispatch come from the state checked here,
    // so parity outranks them. Decode faults keep their rank.
    if ((cand_entry_i || dec_fault_i == FaultNone) &&
        (|(spec_par_bad & spec_par_read) || com_st1_fail || vbr_fail)) begin
      pkt_o.fault = FaultParity;
    end
  end

  // ---------------------------------------------------------------------------
  // STALE BTB MARKS
  // ---------------------------------------------------------------------------
  // BTB mark on a packet that does not leave the sequential path, or inside one.
  // A b, bcc, call or ccall dispatched as taken to the next packet keeps its mark.
  logic cand_fixed_taken;

  assign cand_fixed_taken = cand_pkt_i.flow.pred_taken &&
      cand_pkt_i.flow.kind inside {FlowB, FlowBcc, FlowCall, FlowCcall};

  always_comb begin
    btb_mark_len_o = '0;
    for (int index = WindowBytes - 1; index >= 0; index--) begin
      if (window_i.bytes[index].valid && window_i.bytes[index].btb_taken) begin
        btb_mark_len_o = 3'(index + 1);
      end
    end
    btb_mark_wrong_o = win_match_i && open_i &&
                       (dec_btb_wrong_i || dispatch_i && !cand_entry_i && dec_btb_taken_i &&
                        !cand_fixed_taken &&
                        cand_next_pc_i == window_i.pc + pc_t'(cand_pkt_i.len)) &&
                       btb_mark_len_o != '0;
  end

endmodule
