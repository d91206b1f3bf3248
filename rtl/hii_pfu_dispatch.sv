// D-stage packet of the program flow unit: repeats, prediction, loop-back and entries.
`include "hii_assert.svh"

module hii_pfu_dispatch
  import hii_pkg::*;
  import hii_core_pkg::*;
(
    input  pc_t         pc_i,             // address of the queue head
    input  packet_t     dec_pkt_i,
    input  logic        dec_btb_taken_i,
    input  flow_state_t spec_i,           // speculative D state
    input  pc_t         vbr_i,            // vector base, 0 while vbr fails parity
    input  logic        entry_i,          // inject an entry instead of the decoded packet
    // verilator lint_off UNUSEDSIGNAL
    input  entry_req_t  entry_req_i,      // valid is entry_i
    // verilator lint_on UNUSEDSIGNAL
    input  logic        window_ready_i,   // the window holds the expected packet
    input  logic        alt_tag_i,        // free alternate buffer
    input  logic        bcc_next_i,       // the head is a bcc to the next packet
    output logic        valid_o,
    output packet_t     pkt_o,
    output side_t       side_o,
    output logic        repeat_o,         // rpt runs the packet again, the queue keeps it
    output redirect_t   redirect_o,
    output logic        loop_load_o,
    output logic        npc_loop_o        // the next packet comes from a loop-back
);

  logic      valid;
  packet_t   pkt;
  side_t     side;
  logic      repeat_again;
  redirect_t redirect;
  logic      loop_load;
  logic      npc_loop;

  always_comb begin
    flow_state_t state;
    pc_t         next_pc;
    pc_t         seq_pc;
    logic        loop_check;
    logic        cond;
    logic        predicted;
    logic        fixed_taken;  // predicted taken to the decoded target
    pc_t         vector;
    pkt = '0;
    side = '0;
    valid = 1'b0;
    repeat_again = 1'b0;
    cond = 1'b0;
    redirect = '0;
    loop_load = 1'b0;
    npc_loop = 1'b0;
    state = spec_i;
    seq_pc = pc_i + pc_t'(dec_pkt_i.len);
    next_pc = seq_pc;
    loop_check = 1'b0;
    predicted = 1'b0;
    fixed_taken = 1'b0;
    vector = vector_of(vbr_i, entry_req_i.slot);

    side.frame = {spec_i.st1, spec_i.cfct, 8'h00, spec_i.reta};

    if (entry_i) begin
      // ENTRY PSEUDO-PACKET
      valid = 1'b1;
      pkt.valid = 1'b1;
      pkt.pc = vector;
      pkt.len = '0;
      pkt.user = 1'b0;
      pkt.flow.kind = FlowEntry;
      pkt.flow.slot = entry_req_i.slot[3:0];
      pkt.flow.target = vector;
      side.entry = entry_req_i.kind;
      side.nmi = entry_req_i.nmi;
      side.slot = entry_req_i.slot;
      side.level = entry_req_i.level;
      if (entry_req_i.kind == EntryFallback) begin
        pkt.regs.wr_w[RegSsp] = 1'b1;
        pkt.regs.wr_w[RegReta] = 1'b1;
        pkt.regs.wr_w[RegCfct] = 1'b1;
        pkt.regs.wr_w[RegSt1] = 1'b1;
        state = '0;
        state.st1 = St1ResetValue;
      end else begin
        pkt.wr_e = '{
            valid: 1'b1,
            wide: 1'b1,
            ptr: PtrSsp,
            mode: AmFrame,
            circ: 1'b0,
            step: 1'b1,
            k: 16'hFFFC,
            addr: '0
        };
        pkt.wr_f = '{
            valid: 1'b1,
            wide: 1'b1,
            ptr: PtrSsp,
            mode: AmFrame,
            circ: 1'b0,
            step: 1'b0,
            k: 16'hFFFE,
            addr: '0
        };
        pkt.st_e.sel = StFrame;
        pkt.st_e.frame_hi = 1'b0;
        pkt.st_f.sel = StFrame;
        pkt.st_f.frame_hi = 1'b1;
        pkt.regs.rd_ad[RegSsp] = 1'b1;
        pkt.regs.wr_ad[RegSsp] = 1'b1;
        pkt.regs.rd_d[RegReta] = 1'b1;
        pkt.regs.rd_d[RegCfct] = 1'b1;
        state = clear_levels(spec_i);
        state.reta = entry_req_i.ret_pc;
        state.cfct = flags_of(spec_i);
        state.cfct[CfctNmiEntry] = entry_req_i.kind == EntryIrq && entry_req_i.nmi;
        state.cfct[CfctLineEntry] = entry_req_i.kind == EntryIrq && !entry_req_i.nmi;
        state.st1[St1Intm] = 1'b1;
        state.st1[St1Um] = 1'b0;
      end
      next_pc = vector;
      if (entry_req_i.kind == EntryIrq) begin
        redirect.valid  = 1'b1;
        redirect.kind   = RedirFlush;
        redirect.target = vector;
        redirect.user   = 1'b0;
      end
    end else if (window_ready_i) begin
      // DECODED PACKET
      valid = 1'b1;
      pkt = dec_pkt_i;
      next_pc = seq_pc;
      loop_check = 1'b1;
      // no flow instruction under rpt or on the last packet of a body
      if (!(dec_pkt_i.flow.kind inside {FlowNone, FlowEi, FlowDi}) &&
          pkt.fault == FaultNone &&
          (spec_i.rpt_active ||
           spec_i.level[0].active && pc_i == spec_i.level[0].rea ||
           spec_i.level[1].active && pc_i == spec_i.level[1].rea)) begin
        pkt.fault = FaultIllegal;
      end
      if (spec_i.rpt_active) begin
        if (spec_i.rptc != '0) begin
          repeat_again = 1'b1;
          state.rptc = spec_i.rptc - 8'd1;
          next_pc = pc_i;
          loop_check = 1'b0;
        end else begin
          state.rpt_active = 1'b0;
        end
      end
      if (!repeat_again) begin
        unique case (dec_pkt_i.flow.kind)
          FlowRpt: begin
            state.rpt_active = 1'b1;
            state.rptc = dec_pkt_i.flow.count[7:0];
          end
          FlowRptb: begin
            if (spec_i.level[0].active && spec_i.level[1].active) begin
              if (pkt.fault == FaultNone) begin
                pkt.fault = FaultIllegal;
              end
            end else begin
              state.level[spec_i.level[0].active] = '{
                  active: 1'b1,
                  brc: dec_pkt_i.flow.count,
                  rsa: seq_pc,
                  rea: dec_pkt_i.flow.target
              };
              loop_load = 1'b1;
            end
          end
          FlowB: begin
            predicted = 1'b1;
            next_pc   = dec_pkt_i.flow.target;
          end
          // A bcc to the next packet goes on there either way. It takes the
          // never-true condition, so it cannot mispredict, and the BTB learns it
          // as not taken, so fetch spends no request on following it.
          FlowBcc: begin
            cond = !bcc_next_i;
            predicted = dec_pkt_i.flow.pred_taken;
            if (bcc_next_i) begin
              pkt.flow.cond = {CondFlags, 3'd7};
              pkt.flow.pred_taken = 1'b0;
            end
            if (predicted) begin
              next_pc = dec_pkt_i.flow.target;
            end
          end
          FlowCall, FlowCcall: begin
            pkt.regs.rd_d[RegReta] = 1'b1;
            pkt.regs.rd_d[RegCfct] = 1'b1;
            cond = dec_pkt_i.flow.kind == FlowCcall;
            predicted = dec_pkt_i.flow.kind == FlowCall;
            pkt.flow.pred_taken = predicted;
            if (predicted) begin
              next_pc = dec_pkt_i.flow.target;
              state = clear_levels(spec_i);
              state.reta = seq_pc;
              state.cfct = flags_of(spec_i);
            end
          end
          FlowRet: begin
            pkt.regs.rd_d[RegReta] = 1'b1;
            pkt.regs.rd_d[RegCfct] = 1'b1;
            pkt.regs.wr_w[RegReta] = 1'b1;
            pkt.regs.wr_w[RegCfct] = 1'b1;
            predicted = 1'b1;
            next_pc = spec_i.reta;
            state = restore_flags(spec_i, spec_i.cfct);
          end
          FlowReti: begin
            pkt.regs.wr_w[RegReta] = 1'b1;
            pkt.regs.wr_w[RegCfct] = 1'b1;
            pkt.regs.wr_w[RegSt1] = 1'b1;
            pkt.regs.serialize = 1'b1;
          end
          FlowEi: state.st1[St1Intm] = 1'b0;
          FlowDi: state.st1[St1Intm] = 1'b1;
          FlowIdle, FlowIsync: pkt.regs.serialize = 1'b1;
          default: ;
        endcase

        // Loop-back on the last packet of a body, level 1 first
        if (loop_check && !predicted) begin
          if (spec_i.level[1].active && pc_i == spec_i.level[1].rea) begin
            if (spec_i.level[1].brc != '0) begin
              state.level[1].brc = spec_i.level[1].brc - 16'd1;
              next_pc = spec_i.level[1].rsa;
              npc_loop = 1'b1;
            end else begin
              state.level[1].active = 1'b0;
            end
          end
          if (!npc_loop && spec_i.level[0].active && pc_i == spec_i.level[0].rea) begin
            if (spec_i.level[0].brc != '0) begin
              state.level[0].brc = spec_i.level[0].brc - 16'd1;
              next_pc = spec_i.level[0].rsa;
              npc_loop = 1'b1;
            end else begin
              state.level[0].active = 1'b0;
            end
          end
        end

        // Fetch follows a taken path only when the BTB marked this packet. A
        // mark on a branch taken to the next packet is right.
        fixed_taken = predicted && dec_pkt_i.flow.kind inside {FlowB, FlowBcc, FlowCall, FlowCcall};
        if (next_pc != seq_pc && !dec_btb_taken_i) begin
          redirect.valid  = 1'b1;
          redirect.kind   = npc_loop ? RedirLoop : fixed_taken ? RedirPredict : RedirDecode;
          redirect.target = next_pc;
          redirect.user   = state.st1[St1Um];
        end else if (next_pc == seq_pc && dec_btb_taken_i && !fixed_taken) begin
          redirect.valid  = 1'b1;
          redirect.kind   = RedirDecode;
          redirect.target = seq_pc;
          redirect.user   = state.st1[St1Um];
        end
      end
      side.alt = cond;
      side.alt_tag = alt_tag_i;
      if (pkt.fault != FaultNone) begin
        redirect = '0;
        side.alt = 1'b0;
      end
    end

    side.state   = state;
    side.changed = state ^ spec_i;
    side.next_pc = next_pc;
  end


  assign valid_o = valid;
  assign pkt_o = pkt;
  assign side_o = side;
  assign repeat_o = repeat_again;
  assign redirect_o = redirect;
  assign loop_load_o = loop_load;
  assign npc_loop_o = npc_loop;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HII_ASSERT_COMB(EntryAlone_A, !(entry_i && repeat_again))
  `HII_ASSERT_COMB(RedirectOnlyWithPacket_A, !redirect.valid || valid)

endmodule
