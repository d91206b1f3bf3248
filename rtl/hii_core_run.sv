// Debug run control of the core with breakpoints, watchpoints, register access and sleep.
`include "hii_assert.svh"

module hii_core_run
  import hii_pkg::*;
  import hii_core_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // debug requests
    input  run_req_t                   run_req_i,
    output run_rsp_t                   run_rsp_o,
    input  reg_req_t                   reg_req_i,
    output reg_rsp_t                   reg_rsp_o,
    input  bp_set_t                    bp_i,
    input  wp_set_t                    wp_i,
    input  logic                       halt_on_reset_i,
    output logic                       halted_o,
    // interrupt offer, passed on while the core runs freely
    input  irq_offer_t                 irq_offer_i,
    output irq_offer_t                 irq_offer_o,
    // D and the stage registers
    input  pc_t                        window_pc_i,
    input  logic                       d_valid_i,
    input  logic                       d_entry_i,
    input  logic                       d_dispatch_i,
    // verilator lint_off UNUSEDSIGNAL
    input  packet_t    [NumStages-1:1] pkt_i,
    input  side_t      [NumStages-1:1] side_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       preempt_i,
    input  logic                       w_flush_i,
    input  logic                       r_mispredict_i,
    input  logic                       w_leave_i,
    input  fault_e                     w_fault_i,
    output logic                       stop_o,              // D keeps its program packet
    output logic                       skip_o,              // next packet passes its breakpoint
    output logic                       ac1_watch_o,
    output logic                       w_watch_o,           // W restarts at a watched packet
    // register access
    output logic                       reg_access_o,
    output reg_idx_e                   reg_index_o,
    output reg_write_t                 dbg_write_o,
    input  acc_t                       dbg_value_i,
    input  logic                       dbg_exists_i,
    // sleep
    input  logic                       itcm_req_valid_i,
    input  logic                       itcm_gnt_i,
    input  logic                       itcm_rsp_valid_i,
    input  logic                       icache_req_valid_i,
    input  logic                       icache_gnt_i,
    input  logic                       icache_rsp_valid_i,
    input  logic                       icache_cancel_i,
    input  logic                       icache_inval_i,
    input  logic                       trace_valid_i,
    input  logic                       mmr_valid_i,
    input  logic                       pfu_idle_i,
    output logic                       idle_o               // asleep with nothing outstanding
);

  // ---------------------------------------------------------------------------
  // RUN CONTROL
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    RunFree,
    RunHalting,
    RunHalted,
    RunStep,
    RunStepDrain
  } run_state_e;

  run_state_e run_state_d, run_state_q;
  logic run_boot_q;  // first cycle after reset
  logic run_skip_d;
  logic run_skip_q;
  logic run_bp_q;  // the halt comes from a breakpoint alone
  logic run_bp_d;
  logic run_drained;
  logic run_bp_hit;
  logic run_program;  // D holds a program packet, not an entry
  logic run_halt_req;
  logic [hii_dbg_pkg::Breakpoints-1:0] bp_match;

  assign run_program  = d_valid_i && !d_entry_i;
  assign run_halt_req = run_req_i.valid && run_req_i.op == hii_dbg_pkg::RunHalt;

  always_comb begin
    for (int unsigned bp = 0; bp < hii_dbg_pkg::Breakpoints; bp++) begin
      bp_match[bp] = bp_i[bp].enable && bp_i[bp].addr == window_pc_i;
    end
  end

  assign run_bp_hit = run_program && !run_skip_q && |bp_match;
  assign run_drained = !(|{pkt_i[StW].valid, pkt_i[StX].valid, pkt_i[StR].valid,
                           pkt_i[StAc2].valid, pkt_i[StAc1].valid, pkt_i[StAd].valid}) &&
      !(d_valid_i && d_entry_i);

  // Entries still dispatch while D is stopped, so that a halt never lands inside one
  assign stop_o = run_program && (run_state_q inside {RunHalting, RunHalted, RunStepDrain} ||
                                  run_bp_hit || run_boot_q && halt_on_reset_i);

  // No interrupt is taken from the halt request until the core runs freely again
  always_comb begin
    irq_offer_o = irq_offer_i;
    irq_offer_o.valid = irq_offer_i.valid && run_state_q == RunFree && !run_bp_hit &&
        !(run_boot_q && halt_on_reset_i) && !run_halt_req;
  end

  always_comb begin
    run_state_d = run_state_q;
    run_skip_d = run_skip_q;
    run_bp_d = run_bp_q;
    run_rsp_o = '0;
    if (d_dispatch_i && !d_entry_i || preempt_i) begin
      run_skip_d = 1'b0;
    end

    unique case (run_state_q)
      RunFree: begin
        if (run_req_i.valid) begin
          unique case (run_req_i.op)
            hii_dbg_pkg::RunHalt: begin
              run_state_d = RunHalting;
              run_bp_d = 1'b0;
            end
            hii_dbg_pkg::RunResume: run_rsp_o.valid = 1'b1;
            default: run_rsp_o = '{valid: 1'b1, error: 1'b1};
          endcase
        end else if (w_watch_o || run_boot_q && halt_on_reset_i) begin
          run_state_d = RunHalting;
          run_bp_d = 1'b0;
        end else if (run_bp_hit && !w_flush_i && !r_mispredict_i) begin
          run_state_d = RunHalting;
          run_bp_d = 1'b1;
        end
      end
      RunHalting: begin
        if (run_drained) begin
          run_state_d = RunHalted;
          run_rsp_o.valid = run_halt_req;
        end else if (w_watch_o) begin
          run_bp_d = 1'b0;
        end else if (run_bp_q && (w_flush_i || r_mispredict_i) && !run_halt_req) begin
          // the breakpoint packet was on a path that an older packet left
          run_state_d = RunFree;
        end
      end
      RunHalted: begin
        if (run_req_i.valid) begin
          unique case (run_req_i.op)
            hii_dbg_pkg::RunHalt: run_rsp_o.valid = 1'b1;
            hii_dbg_pkg::RunResume: begin
              run_rsp_o.valid = 1'b1;
              run_state_d = RunFree;
              run_skip_d = 1'b1;
            end
            default: begin
              // a step has no packet to run while the core sleeps in idle
              if (pfu_idle_i) begin
                run_rsp_o = '{valid: 1'b1, error: 1'b1};
              end else begin
                run_state_d = RunStep;
                run_skip_d  = 1'b1;
              end
            end
          endcase
        end
      end
      RunStep: begin
        if (d_dispatch_i && !d_entry_i) begin
          run_state_d = RunStepDrain;
        end
      end
      RunStepDrain: begin
        if (run_drained) begin
          run_state_d = RunHalted;
          run_rsp_o.valid = 1'b1;
        end
      end
      default: run_state_d = RunHalting;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_state_q <= RunFree;
      run_boot_q  <= 1'b1;
      run_skip_q  <= 1'b0;
      run_bp_q    <= 1'b0;
    end else begin
      run_state_q <= run_state_d;
      run_boot_q  <= 1'b0;
      run_skip_q  <= run_skip_d;
      run_bp_q    <= run_bp_d;
    end
  end

  assign halted_o = run_state_q == RunHalted;
  assign skip_o   = run_skip_q;

  // ---------------------------------------------------------------------------
  // WATCHPOINTS
  // ---------------------------------------------------------------------------
  // AC1 compares the registered addresses of every operand and store, as the MPU does. An
  // entry's frame push is not watched.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic watch_hit(input memop_t op, input hii_dbg_pkg::dbg_wp_t wp);
    daddr_t care;
    care = ~wp.mask & (op.wide ? 16'hFFFE : 16'hFFFF);
    return wp.enable && op.valid && ((op.addr ^ wp.addr) & care) == '0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    ac1_watch_o = 1'b0;
    for (int unsigned wp = 0; wp < hii_dbg_pkg::Watchpoints; wp++) begin
      ac1_watch_o |= watch_hit(pkt_i[StAc1].rd_b, wp_i[wp]) ||
          watch_hit(pkt_i[StAc1].rd_c, wp_i[wp]) || watch_hit(pkt_i[StAc1].rd_d, wp_i[wp]) ||
          watch_hit(pkt_i[StAc1].wr_e, wp_i[wp]) || watch_hit(pkt_i[StAc1].wr_f, wp_i[wp]);
    end
    ac1_watch_o &= pkt_i[StAc1].valid && !side_i[StAc1].nowatch && side_i[StAc1].entry == EntryNone;
  end

  // A fault or trap of the watched packet is taken as usual
  assign w_watch_o = w_leave_i && side_i[StW].watch && w_fault_i == FaultNone &&
      pkt_i[StW].flow.kind != FlowTrap;

  // ---------------------------------------------------------------------------
  // REGISTER ACCESS
  // ---------------------------------------------------------------------------
  // A write replaces one part of the committed value and goes out on the W bus, which no
  // packet uses while the core is halted.
  // The request is taken from a flop of the core, which keeps the read-modify-write of a whole
  // register off the port. The debug unit holds it until the answer, so an answer is given once.
  reg_req_t reg_req_q;
  logic reg_refused;
  acc_t reg_merged;
  logic [hii_dbg_pkg::CmdDataWidth-1:0] reg_part_value;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_req_q <= '0;
    end else begin
      reg_req_q       <= reg_req_i;
      reg_req_q.valid <= reg_req_i.valid && !reg_rsp_o.valid;
    end
  end

  assign reg_access_o = reg_req_q.valid && run_state_q == RunHalted;
  assign reg_index_o  = reg_idx_e'(reg_req_q.index);
  assign reg_refused  = !dbg_exists_i || reg_req_q.write && reg_req_q.index == RegRptc;

  always_comb begin
    reg_merged = dbg_value_i;
    unique case (reg_req_q.part)
      hii_dbg_pkg::PartLow: begin
        reg_part_value   = dbg_value_i[15:0];
        reg_merged[15:0] = reg_req_q.wdata;
      end
      hii_dbg_pkg::PartHigh: begin
        reg_part_value = dbg_value_i[31:16];
        reg_merged[31:16] = reg_req_q.wdata;
      end
      default: begin
        reg_part_value = 16'(dbg_value_i[AccWidth-1:32]);
        reg_merged[AccWidth-1:32] = reg_req_q.wdata[AccWidth-33:0];
      end
    endcase
    dbg_write_o.valid = reg_access_o && reg_req_q.write && !reg_refused;
    dbg_write_o.idx   = reg_idx_e'(reg_req_q.index);
    dbg_write_o.value = reg_merged;
    reg_rsp_o.valid   = reg_access_o;
    reg_rsp_o.error   = reg_refused;
    reg_rsp_o.rdata   = reg_req_q.write || reg_refused ? '0 : reg_part_value;
  end

  // ---------------------------------------------------------------------------
  // SLEEP
  // ---------------------------------------------------------------------------
  // Every granted fetch word is answered unless a cache cancel drops it, so
  // counting grants against answers tells when no fetch response is due. The core
  // reports sleep only when no request of it is open, so a stopped clock loses no
  // answer.
  localparam int unsigned FetchWaitWidth = 3;

  logic [FetchWaitWidth-1:0] itcm_wait_q;
  logic [FetchWaitWidth-1:0] icache_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itcm_wait_q   <= '0;
      icache_wait_q <= '0;
    end else begin
      itcm_wait_q <= itcm_wait_q + FetchWaitWidth'(itcm_req_valid_i && itcm_gnt_i) -
          FetchWaitWidth'(itcm_rsp_valid_i);
      if (icache_cancel_i) begin
        icache_wait_q <= FetchWaitWidth'(icache_req_valid_i && icache_gnt_i);
      end else begin
        icache_wait_q <= icache_wait_q + FetchWaitWidth'(icache_req_valid_i && icache_gnt_i) -
            FetchWaitWidth'(icache_rsp_valid_i);
      end
    end
  end

  assign idle_o = pfu_idle_i && !itcm_req_valid_i && !icache_req_valid_i && itcm_wait_q == '0 &&
      icache_wait_q == '0 && !icache_inval_i && !trace_valid_i && !mmr_valid_i;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HII_ASSERT(FetchAnswerExpected_A, !itcm_rsp_valid_i || itcm_wait_q != '0, clk_i, rst_ni)
  `HII_ASSERT(CacheAnswerExpected_A, !icache_rsp_valid_i || icache_wait_q != '0, clk_i, rst_ni)
  `HII_ASSERT(FetchWaitBound_A, !(&itcm_wait_q) && !(&icache_wait_q), clk_i, rst_ni)

endmodule
