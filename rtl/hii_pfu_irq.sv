// Interrupt take of the program flow unit: the flush at AD and AC1 and the take at a waiting packet.
`include "hii_assert.svh"

module hii_pfu_irq
  import hii_pkg::*;
  import hii_core_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input  packet_t     [NumStages-1:1] pkt_i,
    input  side_t       [NumStages-1:1] side_i,
    input  logic                        hold_w_i,         // W keeps its packet
    input  flow_state_t                 r_state_i,        // D state after the packet in R
    input  flow_state_t                 r_changed_i,
    input  flow_state_t                 com_i,            // committed copies
    // verilator lint_on UNUSEDSIGNAL
    input  logic                        ac1_keep_i,       // the take keeps the AC1 packet
    input  pc_t                         npc_i,            // address D dispatches next
    input  logic                        npc_known_i,
    input  logic                        busy_i,           // an entry or redirect is pending
    input  logic                        restart_i,        // W or R restarts the pipeline
    input  irq_offer_t                  irq_offer_i,
    input  logic                        irq_in_flight_i,
    input  logic                        nmi_in_flight_i,
    input  logic        [          2:0] irq_level_i,      // level of the entry in flight
    input  logic                        wait_ready_i,     // oldest packet waits on the bus
    input  pc_t                         wait_pc_i,
    output logic                        preempt_o,        // the entry flushes D, AD and AC1
    output logic                        ac1_flush_o,
    output pc_t                         take_pc_o,        // return address of the entry
    output flow_state_t                 keep_state_o,     // D state after the kept packets
    output flow_state_t                 keep_changed_o,   // without a W packet that leaves
    output logic                        wait_take_o,      // an entry flushes that packet
    output entry_req_t                  wait_entry_o,
    output kept_level_t                 wait_level_o      // level that keeps its load answer
);

  // ---------------------------------------------------------------------------
  // TAKE AT AD AND AC1
  // ---------------------------------------------------------------------------
  // An offered interrupt is taken in two steps. In the first cycle the
  // packets in D, AD and AC1 are flushed, their pointer and repeat-state
  // changes undone as a mispredict at AC2 does, and the entry is stored with
  // the oldest flushed packet as its return address. The second injects it at
  // D like an exception entry, and it moves on through the bubbles while older
  // packets wait in AC2 to W. A packet in AC1 whose DTCM read has started is
  // kept while AC2 or R also reads, because the data memory drops an AC1 read
  // only together with theirs.
  logic        [NumStages-1:1] keep;  // packets the entry leaves in place
  flow_state_t                 keep_state;  // D state after the youngest of them
  flow_state_t                 keep_changed;
  flow_state_t                 keep_changed_held;  // without a W packet that leaves now
  logic                        keep_intm;  // st1.INTM once the flush is done
  logic                        entry_near;  // an entry sits in AD or AC1
  logic                        ac1_flush;
  pc_t                         take_pc;
  logic                        irq_take;

  assign ac1_flush = pkt_i[StAc1].valid && !ac1_keep_i;

  always_comb begin
    keep = '0;
    for (int unsigned stage = 32'(StAc2); stage < NumStages; stage++) begin
      keep[stage] = pkt_i[stage].valid;
    end
    keep[StAc1] = pkt_i[StAc1].valid && ac1_keep_i;
    keep_state = com_i;
    keep_changed = '0;
    keep_changed_held = '0;
    for (int stage = NumStages - 1; stage >= 32'(StAc1); stage--) begin
      flow_state_t state;
      flow_state_t changed;
      // R passes on the packet as resolved
      state   = stage == 32'(StR) ? r_state_i : side_i[stage].state;
      changed = stage == 32'(StR) ? r_changed_i : side_i[stage].changed;
      if (keep[stage]) begin
        keep_state = state;
        keep_changed |= changed;
        if (stage != 32'(StW) || hold_w_i) begin
          keep_changed_held |= changed;
        end
      end
    end
    keep_intm = keep_changed.st1[St1Intm] ? keep_state.st1[St1Intm] : com_i.st1[St1Intm];
    entry_near = pkt_i[StAd].valid && side_i[StAd].entry != EntryNone ||
        pkt_i[StAc1].valid && side_i[StAc1].entry != EntryNone;
    if (ac1_flush) begin
      take_pc = pkt_i[StAc1].pc;
    end else if (pkt_i[StAd].valid) begin
      take_pc = pkt_i[StAd].pc;
    end else begin
      take_pc = npc_i;
    end
  end

  // The error NMI ignores INTM and ranks above every line's level
  assign irq_take = irq_offer_i.valid && (irq_offer_i.nmi || !keep_intm) && npc_known_i &&
                    !busy_i && !nmi_in_flight_i && !entry_near &&
                    (irq_offer_i.nmi || !irq_in_flight_i || irq_offer_i.level > irq_level_i);

  assign preempt_o = irq_take && !restart_i;
  assign ac1_flush_o = ac1_flush;
  assign take_pc_o = take_pc;
  assign keep_state_o = keep_state;
  assign keep_changed_o = keep_changed_held;

  // ---------------------------------------------------------------------------
  // TAKE AT A WAITING PACKET
  // ---------------------------------------------------------------------------
  // It flushes every packet in flight and stops the dispatch of its cycle, and an entry
  // among them or waiting for injection is offered again, so only the committed INTM counts.
  entry_req_t wait_entry;

  assign wait_take_o = irq_offer_i.valid && (irq_offer_i.nmi || !com_i.st1[St1Intm]) &&
                       wait_ready_i;

  assign wait_entry = irq_entry(irq_offer_i, wait_pc_i);

  assign wait_entry_o = wait_entry;
  assign wait_level_o = irq_offer_i.nmi ? kept_level_t'(NmiLevel) : kept_level_t'(wait_entry.level);

endmodule
