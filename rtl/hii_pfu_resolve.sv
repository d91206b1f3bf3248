// R stage of the program flow unit: branch resolution and the ccall outcome.
module hii_pfu_resolve
  import hii_pkg::*;
  import hii_core_pkg::*;
(
    input  packet_t           r_pkt_i,
    input  side_t             r_side_i,
    input  logic              hold_r_i,
    input  logic              restart_i,     // W restarts the pipeline
    input  acc_t        [3:0] acc_r_i,
    input  word_t       [3:0] t_r_i,
    input  word_t             st0_r_i,
    input  reg_mask_t         r_par_bad_i,   // those values failing parity
    output packet_t           r_pkt_o,       // packet leaving R, as it goes on
    output side_t             r_side_o,
    output logic              mispredict_o,
    output pc_t               target_o,
    input  logic              mark_wrong_i,  // a BTB mark where no taken branch ends
    input  pc_t               mark_pc_i,
    input  logic        [2:0] mark_len_i,
    output btb_update_t       btb_update_o
);

  // ---------------------------------------------------------------------------
  // RESOLUTION
  // ---------------------------------------------------------------------------
  logic r_cond;
  logic r_par_fault;
  logic r_resolve;
  logic r_taken;
  logic r_jump;

  assign r_cond = r_pkt_i.flow.kind == FlowBcc || r_pkt_i.flow.kind == FlowCcall;
  assign r_par_fault = r_pkt_i.valid && r_pkt_i.fault == FaultNone &&
                       |(r_pkt_i.regs.rd_r & r_par_bad_i);
  assign r_resolve = r_pkt_i.valid && r_pkt_i.fault == FaultNone && !r_par_fault && r_cond &&
                     !hold_r_i;
  assign r_jump = r_pkt_i.valid && r_pkt_i.fault == FaultNone && !hold_r_i &&
                  (r_pkt_i.flow.kind == FlowB || r_pkt_i.flow.kind == FlowCall);
  assign r_taken = cond_true(r_pkt_i.flow.cond, acc_r_i, t_r_i, st0_r_i, r_pkt_i.ptr_rd);
  assign mispredict_o = r_resolve && r_taken != r_pkt_i.flow.pred_taken && !restart_i;
  assign target_o = r_taken ? r_pkt_i.flow.target : r_pkt_i.pc + pc_t'(r_pkt_i.len);

  // ---------------------------------------------------------------------------
  // CCALL
  // ---------------------------------------------------------------------------
  // ccall is dispatched as not taken, and AD leaves its sp step out of the
  // speculative pointer file. Taken, it makes the call's D-state changes here
  // and its mispredict replays the sp step. Not taken, its frame stores are
  // dropped in place. The sp step leaves R only with a taken ccall, so that an
  // interrupt take never replays the step of a ccall still unresolved.
  always_comb begin
    r_pkt_o  = r_pkt_i;
    r_side_o = r_side_i;
    if (r_par_fault) begin
      r_pkt_o.fault = FaultParity;
      r_side_o.par_reg = first_reg(r_pkt_i.regs.rd_r & r_par_bad_i);
    end
    if (r_pkt_i.flow.kind == FlowCcall && !(r_resolve && r_taken)) begin
      r_pkt_o.ad_wr = '0;
    end
    if (r_resolve && r_pkt_i.flow.kind == FlowCcall) begin
      if (r_taken) begin
        r_side_o.state = clear_levels(r_side_i.state);
        r_side_o.state.reta = r_pkt_i.pc + pc_t'(r_pkt_i.len);
        r_side_o.state.cfct = flags_of(r_side_i.state);
        r_side_o.next_pc = r_pkt_i.flow.target;
        r_side_o.changed = r_side_i.changed | (r_side_o.state ^ r_side_i.state);
      end else begin
        r_pkt_o.wr_e.valid = 1'b0;
        r_pkt_o.wr_f.valid = 1'b0;
        r_pkt_o.st_e.sel   = StNone;
        r_pkt_o.st_f.sel   = StNone;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BTB UPDATE
  // ---------------------------------------------------------------------------
  // BTB learns every resolved conditional branch
  always_comb begin
    btb_update_o = '0;
    if ((r_resolve || r_jump) && !restart_i) begin
      btb_update_o.valid = 1'b1;
      btb_update_o.pc = r_pkt_i.pc;
      btb_update_o.target = r_pkt_i.flow.target;
      btb_update_o.taken = r_taken || r_jump;
      btb_update_o.len = r_pkt_i.len[2:0];
    end else if (mark_wrong_i && !restart_i && !mispredict_o) begin
      // weaken a BTB mark where no taken branch ends
      btb_update_o.valid = 1'b1;
      btb_update_o.pc = mark_pc_i;
      btb_update_o.target = mark_pc_i;
      btb_update_o.taken = 1'b0;
      btb_update_o.len = mark_len_i;
    end
  end

endmodule
