// Proof harness of the cluster semaphores with free core, slave and debug requests.
module formal_cluster
  import hii_pkg::*;
#(
    parameter int unsigned CORES = 2
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic     [CORES-1:0] core_valid_i,
    input logic     [CORES-1:0] core_write_i,
    input logic     [CORES-1:0] core_pair_i,
    input logic     [CORES-1:0][3:0] core_offset_i,
    input word_t    [CORES-1:0] core_wdata_i,
    input logic     [CORES-1:0] commit_i,
    input logic     [CORES-1:0] cancel_i,
    input logic     [CORES-1:0] bus_valid_i,
    input logic     [CORES-1:0] bus_write_i,
    input logic     [CORES-1:0][3:0] bus_offset_i,
    input word_t    [CORES-1:0] bus_wdata_i
);

  localparam int unsigned Sems = Semaphores;
  localparam int unsigned SemOffset = 32'(MmrSemaphore - MmrClusterBase);

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  mmr_req_t   [CORES-1:0] core_req;
  mmr_rsp_t   [CORES-1:0] core_rsp;
  mmr_req_t   [CORES-1:0] bus_req;
  mmr_rsp_t   [CORES-1:0] bus_rsp;
  logic       [CORES-1:0] doorbell;
  err_event_t             cfg_event;

  always_comb begin
    for (int unsigned core = 0; core < CORES; core++) begin
      core_req[core] = '0;
      core_req[core].valid = core_valid_i[core];
      core_req[core].write = core_write_i[core];
      core_req[core].pair = core_pair_i[core];
      core_req[core].addr = MmrClusterBase | daddr_t'(core_offset_i[core]);
      core_req[core].wdata = core_wdata_i[core];
      core_req[core].wdata_hi = ~core_wdata_i[core];
      bus_req[core] = '0;
      bus_req[core].valid = bus_valid_i[core];
      bus_req[core].write = bus_write_i[core];
      bus_req[core].addr = MmrClusterBase | daddr_t'(bus_offset_i[core]);
      bus_req[core].wdata = bus_wdata_i[core];
    end
  end

  hii_cluster_regs #(
      .CORES(CORES)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .core_mmr_req_i(core_req),
      .core_mmr_rsp_o(core_rsp),
      .core_commit_i (commit_i),
      .core_cancel_i (cancel_i),
      .bus_mmr_req_i (bus_req),
      .bus_mmr_rsp_o (bus_rsp),
      .doorbell_o    (doorbell),
      .cfg_event_o   (cfg_event)
  );

  // ---------------------------------------------------------------------------
  // SOFTWARE'S VIEW
  // ---------------------------------------------------------------------------
  // A core holds a semaphore from the read that returned 1 until its own write, the flush of
  // that read's packet, or a slave or debug write. Until the reading packet commits or is
  // flushed the take is tentative.
  function automatic logic hits(input logic valid, input logic pair, input logic [3:0] offset,
                                input int unsigned sem);
    logic [3:0] at;
    at = 4'(SemOffset + sem);
    return valid && offset[3:1] == at[3:1] && (offset[0] == at[0] || pair);
  endfunction

  logic [CORES-1:0][Sems-1:0] got;  // the core's read returned 1
  logic [CORES-1:0][Sems-1:0] read;
  logic [CORES-1:0][Sems-1:0] own_write;
  logic [Sems-1:0] bus_free;
  logic [CORES-1:0][Sems-1:0] holds_q;
  logic [CORES-1:0][Sems-1:0] tentative_q;
  logic [CORES-1:0][Sems-1:0] holds_d;
  logic [CORES-1:0][Sems-1:0] tentative_d;

  always_comb begin
    bus_free = '0;
    for (int unsigned core = 0; core < CORES; core++) begin
      for (int unsigned sem = 0; sem < Sems; sem++) begin
        logic upper;
        upper = core_pair_i[core] && 4'(SemOffset + sem) != core_offset_i[core];
        read[core][sem] = !core_write_i[core] &&
            hits(core_valid_i[core], core_pair_i[core], core_offset_i[core], sem);
        got[core][sem] = read[core][sem] &&
            (upper ? core_rsp[core].rdata_hi[0] : core_rsp[core].rdata[0]);
        own_write[core][sem] = core_write_i[core] &&
            hits(core_valid_i[core], core_pair_i[core], core_offset_i[core], sem);
        if (bus_write_i[core] && hits(bus_valid_i[core], 1'b0, bus_offset_i[core], sem)) begin
          bus_free[sem] = 1'b1;
        end
      end
    end
    for (int unsigned core = 0; core < CORES; core++) begin
      for (int unsigned sem = 0; sem < Sems; sem++) begin
        logic released;
        released = own_write[core][sem] || bus_free[sem] ||
            cancel_i[core] && tentative_q[core][sem];
        holds_d[core][sem] = (holds_q[core][sem] && !released) || got[core][sem];
        tentative_d[core][sem] = (tentative_q[core][sem] && !commit_i[core] && !cancel_i[core] &&
                                  !released) || got[core][sem];
        if (got[core][sem] && (own_write[core][sem] || bus_free[sem])) begin
          // a write in the cycle of the take goes after it
          holds_d[core][sem] = 1'b0;
          tentative_d[core][sem] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holds_q <= '0;
      tentative_q <= '0;
    end else begin
      holds_q <= holds_d;
      tentative_q <= tentative_d;
    end
  end

  // Entries released by a flush, and the state a cycle with only slave and debug reads leaves
  logic [Sems-1:0] flushed;
  logic            bus_reads_only;
  logic [Sems-1:0] flushed_q;
  logic            bus_reads_only_q;
  logic [Sems-1:0] owned_before_q;
  logic [Sems-1:0] owner_before_q;

  always_comb begin
    flushed = '0;
    for (int unsigned core = 0; core < CORES; core++) begin
      if (cancel_i[core]) flushed |= tentative_q[core];
    end
    bus_reads_only = !(|core_valid_i) && !(|commit_i) && !(|cancel_i) &&
        !(|(bus_valid_i & bus_write_i));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushed_q <= '0;
      bus_reads_only_q <= 1'b0;
      owned_before_q <= '0;
      owner_before_q <= '0;
    end else begin
      flushed_q <= flushed;
      bus_reads_only_q <= bus_reads_only;
      owned_before_q <= u_regs.owned_q;
      owner_before_q <= u_regs.owner_q;
    end
  end

  // Properties, one bit per semaphore
  logic [Sems-1:0] one_holder;  // never held by two cores
  logic [Sems-1:0] state_agrees;  // the entry names its holder
  logic [Sems-1:0] flush_frees;  // a flushed take leaves the entry free
  logic [Sems-1:0] core0_first;  // core 0 wins a free entry read by both in one cycle
  logic [Sems-1:0] reads_quiet;  // slave and debug reads change nothing

  always_comb begin
    for (int unsigned sem = 0; sem < Sems; sem++) begin
      int unsigned holders;
      holders = 0;
      state_agrees[sem] = 1'b1;
      for (int unsigned core = 0; core < CORES; core++) begin
        holders += 32'(holds_q[core][sem]);
        if (holds_q[core][sem]) begin
          state_agrees[sem] &= u_regs.owned_q[sem] && u_regs.owner_q[sem] == (core == 1);
        end
      end
      one_holder[sem] = holders <= 1;
      flush_frees[sem] = !flushed_q[sem] || !u_regs.owned_q[sem];
      core0_first[sem] = CORES < 2 || !(read[0][sem] && read[CORES-1][sem] &&
                                        !u_regs.owned_q[sem]) ||
          got[0][sem] && !got[CORES-1][sem];
      reads_quiet[sem] = !bus_reads_only_q ||
          u_regs.owned_q[sem] == owned_before_q[sem] && u_regs.owner_q[sem] == owner_before_q[sem];
    end
  end

`ifdef FORMAL
  logic started_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // The proof leaves the cores free beyond two rules of their register bus: a pair sits on
  // an even address, and a packet never commits and is flushed in one cycle. Takes, commits,
  // flushes and stores may otherwise come in any order and cycle.
  always @(posedge clk_i) begin
    assume (rst_ni == started_q);
    for (int unsigned core = 0; core < CORES; core++) begin
      assume (!core_pair_i[core] || !core_offset_i[core][0]);
      assume (!(commit_i[core] && cancel_i[core]));
    end
    if (started_q && rst_ni) begin
      assert (&one_holder);
      assert (&state_agrees);
      assert (&flush_frees);
      assert (&core0_first);
      assert (&reads_quiet);
    end
  end

`ifdef COVER
  always @(posedge clk_i) begin
    if (started_q && rst_ni) begin
      cover (CORES > 1 && |(read[0] & read[CORES-1] & got[0]));
      cover (|flushed_q);
      cover (|holds_q[0] && |holds_q[CORES-1] && |tentative_q[CORES-1]);
      cover (|(bus_free & holds_q[CORES-1]));
      cover (|(own_write[0] & holds_q[CORES-1]));
    end
  end
`endif
`endif

endmodule
