// W stage of the program flow unit: commit, exceptions, restarts and the committed copies.
`include "hii_assert.svh"

module hii_pfu_commit
  import hii_pkg::*;
  import hii_core_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    // W looks at the flow fields of its packet only
    // verilator lint_off UNUSEDSIGNAL
    input  packet_t           w_pkt_i,
    input  side_t             w_side_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic              hold_w_i,
    input  fault_e            w_fault_i,     // packet fault or register parity
    input  logic              w_watch_i,     // a debug watchpoint stops the packet
    input  logic              dbg_write_i,   // w_ext_i holds a debug register write
    input  ext_writes_t       w_ext_i,       // normalized DU and window writes
    input  flow_state_t       com_i,         // committed copies
    input  flow_par_t         com_par_i,
    input  pc_t               vbr_i,
    input  logic              vbr_par_i,
    output logic              commit_o,
    output logic              restart_o,     // D and fetch restart from W
    output redirect_t         redirect_o,
    output entry_req_t        entry_o,
    output logic              st1_write_o,   // an X result or window write names st1
    output flow_par_t         ext_fields_o,  // flow fields named by w_ext_i
    output flow_state_t       com_d_o,
    output flow_par_t         com_par_d_o,
    output pc_t               vbr_d_o,
    output logic              vbr_par_d_o,
    output flow_par_t         com_bad_o,     // committed fields failing parity
    output logic              vbr_bad_o,
    output pc_t               entry_base_o,  // vector base of entries
    output reg_write_t  [9:0] w_pfu_o,       // flow registers the packet changed
    output irq_answer_t       irq_answer_o
);

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic logic written(input ext_writes_t writes, input reg_idx_e idx);
    logic hit;
    hit = 1'b0;
    for (int unsigned index = 0; index < ExtWrites; index++) begin
      hit |= writes[index].valid && writes[index].idx == idx;
    end
    return hit;
  endfunction

  function automatic reg_write_t change(input reg_idx_e idx, input acc_t after,
                                        input acc_t previous, input logic skip);
    reg_write_t write;
    write.valid = after != previous && !skip;
    write.idx   = idx;
    write.value = after;
    return write;
  endfunction

  // ---------------------------------------------------------------------------
  // CHECKS OF THE COMMITTED COPIES
  // ---------------------------------------------------------------------------
  // An entry that finds vbr failing parity uses base 0, and the slot 14 entry
  // that follows clears vbr.
  flow_par_t com_bad;
  logic      vbr_bad;
  pc_t       entry_base;

  always_comb begin
    com_bad = flow_parity(com_i) ^ com_par_i;
    vbr_bad = ^{vbr_par_i, vbr_i};
    entry_base = vbr_bad ? '0 : vbr_i;
  end

  assign com_bad_o = com_bad;
  assign vbr_bad_o = vbr_bad;
  assign entry_base_o = entry_base;

  // ---------------------------------------------------------------------------
  // COMMIT
  // ---------------------------------------------------------------------------
  logic        w_leave;
  logic        w_commit;
  logic        w_except;
  flow_state_t w_after;  // committed copy after the packet
  logic        w_restart;
  redirect_t   w_redirect;
  entry_req_t  w_entry;
  logic        w_st1_write;
  logic        w_trap;

  assign w_leave = w_pkt_i.valid && !hold_w_i;
  assign w_trap = w_pkt_i.flow.kind == FlowTrap &&
                  (w_fault_i == FaultNone || w_fault_i == FaultTrap);
  assign w_commit = w_leave && w_fault_i == FaultNone && w_pkt_i.flow.kind != FlowTrap &&
                    !w_watch_i;
  assign w_except = w_leave && !w_commit && !w_watch_i;
  assign w_st1_write = written(w_ext_i, RegSt1);

  // Fields the packet replaced whole, which take fresh parity
  localparam flow_par_t RetFields = flow_field(RegReta) | flow_field(RegCfct);
  localparam flow_par_t RetiFields = RetFields | flow_field(RegSt1) | flow_field(RegRptc);

  // The committed copy takes only the D-state fields the packet wrote, because
  // its snapshot can predate an older packet's W write of the others.
  flow_par_t w_fields;
  flow_par_t w_replaced;

  always_comb begin
    flow_state_t after;
    w_fields = flow_parity_any(w_side_i.changed);
    if (w_side_i.entry == EntryFallback) begin
      w_fields = FallbackFields;
    end
    after = merge_fields(com_i, w_side_i.state, w_fields);
    w_replaced = w_fields;
    unique case (w_pkt_i.flow.kind)
      FlowRet: begin
        after.reta = w_side_i.opnd_c[23:0];
        after.cfct = w_side_i.opnd_d[15:0];
        w_replaced |= RetFields;
      end
      FlowReti: begin
        after = restore_flags(after, w_side_i.state.cfct);
        after.reta = w_side_i.opnd_c[23:0];
        after.cfct = w_side_i.opnd_d[15:0];
        after.st1 = w_side_i.opnd_d[31:16] & St1WriteMask;
        w_replaced |= RetiFields;
      end
      default: ;
    endcase
    w_after = apply_writes(after, w_ext_i);
  end

  // ---------------------------------------------------------------------------
  // EXCEPTIONS AND RESTARTS
  // ---------------------------------------------------------------------------
  always_comb begin
    w_restart = 1'b0;
    w_redirect = '0;
    w_entry = '0;
    if (w_except) begin
      w_restart = 1'b1;
      w_entry.valid = 1'b1;
      if (w_side_i.entry != EntryNone) begin
        // the frame push itself failed
        w_entry.kind   = EntryFallback;
        w_entry.slot   = 8'(FaultEntry);
        w_entry.ret_pc = '0;
      end else if (w_trap) begin
        w_entry.kind   = EntryFault;
        w_entry.slot   = 8'(FaultTrap);
        w_entry.ret_pc = w_side_i.next_pc;
      end else begin
        w_entry.kind   = EntryFault;
        w_entry.slot   = 8'(w_fault_i);
        w_entry.ret_pc = w_pkt_i.pc;
      end
      w_redirect.valid  = 1'b1;
      w_redirect.kind   = RedirFlush;
      w_redirect.target = vector_of(entry_base, w_entry.slot);
      w_redirect.user   = 1'b0;
    end else if (w_watch_i) begin
      // the core halts with the watched packet next, which runs again from D
      w_restart = 1'b1;
      w_redirect.valid = 1'b1;
      w_redirect.kind = RedirFlush;
      w_redirect.target = w_pkt_i.pc;
      w_redirect.user = w_pkt_i.user;
    end else if (w_commit) begin
      if (w_pkt_i.flow.kind == FlowReti) begin
        w_restart = 1'b1;
        w_redirect.valid = 1'b1;
        w_redirect.kind = RedirFlush;
        w_redirect.target = w_side_i.state.reta;
        w_redirect.user = w_after.st1[St1Um];
      end else if (w_pkt_i.flow.kind == FlowIsync) begin
        w_restart = 1'b1;
        w_redirect.valid = 1'b1;
        w_redirect.kind = RedirSync;
        w_redirect.target = w_side_i.next_pc;
        w_redirect.user = w_after.st1[St1Um];
      end else if (w_st1_write) begin
        // a mode change refetches under the new mode
        w_restart = 1'b1;
        w_redirect.valid = 1'b1;
        w_redirect.kind = RedirFlush;
        w_redirect.target = w_side_i.next_pc;
        w_redirect.user = w_after.st1[St1Um];
      end
    end
  end

  assign commit_o = w_commit;
  assign restart_o = w_restart;
  assign redirect_o = w_redirect;
  assign entry_o = w_entry;
  assign st1_write_o = w_st1_write;

  // ---------------------------------------------------------------------------
  // CHANGED FLOW REGISTERS
  // ---------------------------------------------------------------------------
  // Flow registers changed by the packet, unless an X result already names them
  always_comb begin
    reg_idx_e idx;
    idx = RegA0;
    w_pfu_o = '0;
    if (w_commit) begin
      w_pfu_o[0] =
          change(RegReta, acc_t'(w_after.reta), acc_t'(com_i.reta), written(w_ext_i, RegReta));
      w_pfu_o[1] =
          change(RegCfct, acc_t'(w_after.cfct), acc_t'(com_i.cfct), written(w_ext_i, RegCfct));
      w_pfu_o[2] = change(RegSt1, acc_t'(w_after.st1), acc_t'(com_i.st1), w_st1_write);
      w_pfu_o[3] = change(RegRptc, acc_t'(w_after.rptc), acc_t'(com_i.rptc), 1'b0);
      w_pfu_o[4] = change(RegBrc0, acc_t'(w_after.level[0].brc), acc_t'(com_i.level[0].brc),
                          written(w_ext_i, RegBrc0));
      w_pfu_o[5] = change(RegBrc1, acc_t'(w_after.level[1].brc), acc_t'(com_i.level[1].brc),
                          written(w_ext_i, RegBrc1));
      w_pfu_o[6] = change(RegRsa0, acc_t'(w_after.level[0].rsa), acc_t'(com_i.level[0].rsa),
                          written(w_ext_i, RegRsa0));
      w_pfu_o[7] = change(RegRea0, acc_t'(w_after.level[0].rea), acc_t'(com_i.level[0].rea),
                          written(w_ext_i, RegRea0));
      w_pfu_o[8] = change(RegRsa1, acc_t'(w_after.level[1].rsa), acc_t'(com_i.level[1].rsa),
                          written(w_ext_i, RegRsa1));
      w_pfu_o[9] = change(RegRea1, acc_t'(w_after.level[1].rea), acc_t'(com_i.level[1].rea),
                          written(w_ext_i, RegRea1));
      // a field that replaces an upset copy is written, also where the values agree
      for (int unsigned index = 0; index < 10; index++) begin
        idx = w_pfu_o[index].idx;
        w_pfu_o[index].valid |= |(flow_field(idx) & com_bad & w_replaced) && !written(w_ext_i, idx);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COMMITTED COPIES
  // ---------------------------------------------------------------------------
  flow_par_t ext_fields;

  always_comb begin
    ext_fields = '0;
    for (int unsigned index = 0; index < ExtWrites; index++) begin
      if (w_ext_i[index].valid) begin
        ext_fields |= flow_field(w_ext_i[index].idx);
      end
    end
  end

  assign ext_fields_o = ext_fields;

  always_comb begin
    com_d_o = com_i;
    vbr_d_o = vbr_i;
    vbr_par_d_o = vbr_par_i;
    if (w_commit) begin
      com_d_o = w_after;
    end else if (dbg_write_i) begin
      com_d_o = apply_writes(com_i, w_ext_i);
    end
    if (w_commit || dbg_write_i) begin
      for (int unsigned index = 0; index < ExtWrites; index++) begin
        if (w_ext_i[index].valid && w_ext_i[index].idx == RegVbr) begin
          vbr_d_o = {w_ext_i[index].value[PcWidth-1:3], 3'b000};
          vbr_par_d_o = ^w_ext_i[index].value[PcWidth-1:3];
        end
      end
    end
    if (w_commit && w_side_i.entry == EntryFallback && vbr_bad) begin
      vbr_d_o = '0;
      vbr_par_d_o = 1'b0;
    end

    // The slot 14 entry gives fresh parity to every field it reloads, also
    // where the value stays the same, which ends an upset there.
    com_par_d_o = carry_parity(com_bad, com_d_o,
                               w_commit ? w_replaced | ext_fields : dbg_write_i ? ext_fields : '0);
  end

  // ---------------------------------------------------------------------------
  // ANSWER TO THE INTERRUPT CONTROLLER
  // ---------------------------------------------------------------------------
  always_comb begin
    irq_answer_o = '0;
    if (w_commit && w_side_i.entry == EntryIrq) begin
      irq_answer_o.ack   = 1'b1;
      irq_answer_o.nmi   = w_side_i.nmi;
      irq_answer_o.slot  = w_side_i.slot;
      irq_answer_o.level = w_side_i.level;
    end
    // A reti ends the entry named in the cfct it read, which is the one it restores from
    if (w_commit && w_pkt_i.flow.kind == FlowReti) begin
      irq_answer_o.end_nmi  = w_side_i.state.cfct[CfctNmiEntry];
      irq_answer_o.end_line = w_side_i.state.cfct[CfctLineEntry];
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic entry_commit;
  logic end_any;

  assign entry_commit = w_commit && w_side_i.entry != EntryNone;
  assign end_any = irq_answer_o.end_nmi || irq_answer_o.end_line;

  `HII_ASSERT(FaultCommitsNothing_A, !(w_commit && w_fault_i != FaultNone), clk_i, rst_ni)
  `HII_ASSERT(OneAnswer_A, !(irq_answer_o.ack && end_any), clk_i, rst_ni)
  `HII_ASSERT(EndOnReti_A, end_any |-> w_commit && w_pkt_i.flow.kind == FlowReti, clk_i, rst_ni)
  // The kind an entry leaves in cfct is what its reti will release, so it
  // must match the acknowledge given at the same commit.
  `HII_ASSERT(
      LineKindAcked_A,
      entry_commit |-> w_after.cfct[CfctLineEntry] == (irq_answer_o.ack && !irq_answer_o.nmi),
      clk_i, rst_ni)
  `HII_ASSERT(NmiKindAcked_A,
              entry_commit |-> w_after.cfct[CfctNmiEntry] == (irq_answer_o.ack && irq_answer_o.nmi),
              clk_i, rst_ni)

endmodule
