// Cluster registers shared by the cores: core number, doorbells and hardware semaphores.
`include "hii_assert.svh"

module hii_cluster_regs
  import hii_pkg::*;
#(
    parameter int unsigned CORES = 2
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // each core's own accesses, with side effects
    input  mmr_req_t   [CORES-1:0] core_mmr_req_i,  // decoded for 0x8330..0x833F
    output mmr_rsp_t   [CORES-1:0] core_mmr_rsp_o,
    input  logic       [CORES-1:0] core_commit_i,   // the packet of the core's last read commits
    input  logic       [CORES-1:0] core_cancel_i,   // that packet is flushed or faults
    // slave and debug accesses through each core's register bus
    input  mmr_req_t   [CORES-1:0] bus_mmr_req_i,   // decoded for 0x8330..0x833F
    output mmr_rsp_t   [CORES-1:0] bus_mmr_rsp_o,
    output logic       [CORES-1:0] doorbell_o,
    output err_event_t             cfg_event_o      // SEM and DBELL parity
);

  localparam int unsigned OffsetWidth = 4;
  localparam int unsigned Ports = 2 * CORES;  // the core ports, then the bus ports
  localparam int unsigned SemWidth = $clog2(Semaphores);

  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [Semaphores-1:0] sems_t;

  // register offsets in the block
  localparam offset_t OffCoreId = offset_t'(MmrCoreId - MmrClusterBase);
  localparam offset_t OffDoorbell = offset_t'(MmrDoorbell - MmrClusterBase);
  localparam offset_t OffSemaphore = offset_t'(MmrSemaphore - MmrClusterBase);

  // Checked entries from DBELL[0] on, one per address, so that the lowest address is reported
  // first. The four unused addresses between the doorbells and the semaphores never fail.
  localparam int unsigned CheckEntries = (1 << OffsetWidth) - 32'(OffDoorbell);
  localparam int unsigned CheckSem = 32'(OffSemaphore - OffDoorbell);

  // ---------------------------------------------------------------------------
  // REGISTER ACCESS
  // ---------------------------------------------------------------------------
  // A pair reaches the even register from wdata and the odd one from wdata_hi
  mmr_req_t [Ports-1:0] req;

  assign req = {bus_mmr_req_i, core_mmr_req_i};

  // Only valid, pair, addr and the data of the named half take part
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic reg_hit(input mmr_req_t request, input offset_t reg_offset);
    offset_t at;
    at = request.addr[OffsetWidth-1:0];
    return request.valid && at[OffsetWidth-1:1] == reg_offset[OffsetWidth-1:1] &&
        (at[0] == reg_offset[0] || request.pair);
  endfunction

  function automatic word_t reg_wdata(input mmr_req_t request, input offset_t reg_offset);
    return request.pair && reg_offset[0] ? request.wdata_hi : request.wdata;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic  [Ports-1:0][Semaphores-1:0] sem_read;
  logic  [Ports-1:0][Semaphores-1:0] sem_write;
  logic  [Ports-1:0][   CORES-1:0] bell_write;
  word_t [Ports-1:0][   CORES-1:0] bell_wdata;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned sem = 0; sem < Semaphores; sem++) begin
        sem_read[port][sem] = !req[port].write && reg_hit(req[port], OffSemaphore + offset_t'(sem));
        sem_write[port][sem] = req[port].write && reg_hit(req[port], OffSemaphore + offset_t'(sem));
      end
      for (int unsigned core = 0; core < CORES; core++) begin
        bell_write[port][core] = req[port].write &&
            reg_hit(req[port], OffDoorbell + offset_t'(core));
        bell_wdata[port][core] = reg_wdata(req[port], OffDoorbell + offset_t'(core));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SEMAPHORES
  // ---------------------------------------------------------------------------
  // Each entry stores owned, owner and parity. A free entry stores owner 0. A core read of a
  // free entry takes it at once, as pending until the reading packet commits. Reads see the
  // entries as they stand plus the takes of lower-numbered cores in the same cycle, and the
  // releases and writes of a cycle go after its reads.
  // Takes and writes look at the stored parity of the cycle itself rather than at the check
  // flag, because a take rewrites the entry with fresh parity and would otherwise hand out an
  // entry upset in that cycle without a report.
  sems_t             owned_q;
  sems_t             owner_q;  // core 1 when set
  sems_t             sem_par_q;
  sems_t             owned_d;
  sems_t             owner_d;
  sems_t             sem_store;  // entry rewritten with fresh parity
  sems_t             sem_error;
  sems_t [CORES-1:0] pending_q;  // taken by the core's packet in flight
  sems_t [CORES-1:0] pending_d;
  sems_t [CORES-1:0] take;
  sems_t             freed;  // released by a write

  always_comb begin
    sems_t taken;
    taken = owned_q;
    take  = '0;
    for (int unsigned core = 0; core < CORES; core++) begin
      take[core] = sem_read[core] & ~taken & ~sem_error;
      taken |= take[core];
    end
  end

  // A core write frees an entry that the core owns, that is free or that has bad parity, and
  // leaves an entry that the other core owns. A slave or debug write frees any entry.
  always_comb begin
    owned_d   = owned_q;
    owner_d   = owner_q;
    sem_store = '0;
    freed     = '0;
    for (int unsigned core = 0; core < CORES; core++) begin
      owned_d |= take[core];
      owner_d = (owner_d & ~take[core]) | (core[0] ? take[core] : '0);
      sem_store |= take[core];
    end
    for (int unsigned core = 0; core < CORES; core++) begin
      if (core_cancel_i[core]) begin
        owned_d &= ~pending_q[core];
        owner_d &= ~pending_q[core];
        sem_store |= pending_q[core];
      end
    end
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned sem = 0; sem < Semaphores; sem++) begin
        if (sem_write[port][sem] && (port >= CORES || !owned_d[sem] || sem_error[sem] ||
                                     owner_d[sem] == ((port % CORES) == 1))) begin
          owned_d[sem] = 1'b0;
          owner_d[sem] = 1'b0;
          sem_store[sem] = 1'b1;
          freed[sem] = 1'b1;
        end
      end
    end
    for (int unsigned core = 0; core < CORES; core++) begin
      pending_d[core] = core_commit_i[core] || core_cancel_i[core] ? '0 : pending_q[core];
      pending_d[core] = (pending_d[core] | take[core]) & ~freed;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q   <= '0;
      owner_q   <= '0;
      sem_par_q <= '0;
      pending_q <= '0;
    end else begin
      for (int unsigned sem = 0; sem < Semaphores; sem++) begin
        if (sem_store[sem]) begin
          owned_q[sem]   <= owned_d[sem];
          owner_q[sem]   <= owner_d[sem];
          sem_par_q[sem] <= owned_d[sem] ^ owner_d[sem];
        end
      end
      pending_q <= pending_d;
    end
  end

  assign sem_error = owned_q ^ owner_q ^ sem_par_q;

  // ---------------------------------------------------------------------------
  // DOORBELLS
  // ---------------------------------------------------------------------------
  // Writes of one cycle to one doorbell go in port order, so the last of them stands
  logic [CORES-1:0] bell_q;
  logic [CORES-1:0] bell_par_q;
  logic [CORES-1:0] bell_d;
  logic [CORES-1:0] bell_store;

  always_comb begin
    bell_d = bell_q;
    bell_store = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned core = 0; core < CORES; core++) begin
        if (bell_write[port][core]) begin
          bell_d[core] = bell_wdata[port][core][0];
          bell_store[core] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bell_q     <= '0;
      bell_par_q <= '0;
    end else begin
      for (int unsigned core = 0; core < CORES; core++) begin
        if (bell_store[core]) begin
          bell_q[core]     <= bell_d[core];
          bell_par_q[core] <= bell_d[core];
        end
      end
    end
  end

  // A doorbell with bad parity keeps its line low, from the cycle of the upset
  assign doorbell_o = bell_q & bell_par_q;

  // ---------------------------------------------------------------------------
  // CONFIGURATION PARITY
  // ---------------------------------------------------------------------------
  logic [CheckEntries-1:0] check_error;
  logic [CheckEntries-1:0] check_write;
  logic [CheckEntries-1:0] check_bad;

  always_comb begin
    check_error = '0;
    check_write = '0;
    for (int unsigned core = 0; core < CORES; core++) begin
      check_error[core] = bell_q[core] ^ bell_par_q[core];
      check_write[core] = bell_store[core];
    end
    check_error[CheckSem+:Semaphores] = sem_error;
    check_write[CheckSem+:Semaphores] = sem_store;
  end

  hii_cfg_check #(
      .ENTRIES(CheckEntries),
      .ARRAY  (ArrCluster),
      .BASE   (MmrDoorbell)
  ) u_cfg_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .parity_error_i(check_error),
      .write_i       (check_write),
      .bad_o         (check_bad),
      .event_o       (cfg_event_o)
  );


  // ---------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------
  // A core read of a semaphore returns its take. A slave or debug read returns the stored
  // entry, bit 0 owned and bit 1 owner, and CORE_ID returns the core of the register bus.
  word_t [Ports-1:0][1:0] rdata;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned half = 0; half < 2; half++) begin
        offset_t at;
        logic [SemWidth-1:0] sem;
        at = req[port].addr[OffsetWidth-1:0] | offset_t'(half);
        sem = at[SemWidth-1:0];
        rdata[port][half] = '0;
        if (at == OffCoreId) begin
          rdata[port][half] = word_t'(port % CORES);
        end else if (at[OffsetWidth-1:1] == OffDoorbell[OffsetWidth-1:1]) begin
          if (32'(at[0]) < CORES) begin
            rdata[port][half][0] = bell_q[at[0]];
          end
        end else if (at[OffsetWidth-1:SemWidth] == OffSemaphore[OffsetWidth-1:SemWidth]) begin
          if (port < CORES) begin
            rdata[port][half][0] = take[port%CORES][sem];
          end else begin
            rdata[port][half][1:0] = {owner_q[sem], owned_q[sem]};
          end
        end
      end
    end
  end

  mmr_rsp_t [Ports-1:0] rsp;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      rsp[port] = '0;
      if (req[port].valid && !req[port].write) begin
        rsp[port].rdata = rdata[port][0];
        if (req[port].pair) begin
          rsp[port].rdata_hi = rdata[port][1];
        end
      end
    end
  end

  assign core_mmr_rsp_o = rsp[CORES-1:0];
  assign bus_mmr_rsp_o  = rsp[Ports-1:CORES];

  // ---------------------------------------------------------------------------
  // UNUSED
  // ---------------------------------------------------------------------------
  logic unused_req;

  // The stored parity decides every use, so the check flags only report
  always_comb begin
    unused_req = ^check_bad;
    for (int unsigned port = 0; port < Ports; port++) begin
      unused_req ^= ^{req[port].addr[DataAddrWidth-1:OffsetWidth], req[port].user};
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HII_ASSERT_INIT(CoresRange_A, CORES >= 1 && CORES <= MaxCores)

  for (genvar sem = 0; sem < Semaphores; sem++) begin : gen_sem_check
    logic [CORES-1:0] takers;
    logic [CORES-1:0] holders;

    for (genvar core = 0; core < CORES; core++) begin : gen_core
      assign takers[core]  = take[core][sem];
      assign holders[core] = pending_q[core][sem];
    end

    `HII_ASSERT(OneTaker_A, $onehot0(takers), clk_i, rst_ni)
    `HII_ASSERT(OnePending_A, $onehot0(holders), clk_i, rst_ni)
    `HII_ASSERT(PendingIsOwned_A, |holders && !sem_error[sem] |-> owned_q[sem], clk_i, rst_ni)
    `HII_ASSERT(FreeHasNoOwner_A, !owned_q[sem] && !sem_error[sem] |-> !owner_q[sem], clk_i, rst_ni)
  end

  for (genvar core = 0; core < CORES; core++) begin : gen_core_check
    `HII_ASSERT(CommitOrCancel_A, !(core_commit_i[core] && core_cancel_i[core]), clk_i, rst_ni)
    `HII_ASSERT(PendingOwnedByCore_A,
                (pending_q[core] & ~sem_error & (core[0] ? ~owner_q : owner_q)) == '0, clk_i,
                rst_ni)
    `HII_ASSERT_KNOWN(CoreValidKnown_A, core_mmr_req_i[core].valid, clk_i, rst_ni)
    `HII_ASSERT_KNOWN(BusValidKnown_A, bus_mmr_req_i[core].valid, clk_i, rst_ni)
    `HII_ASSERT(BusNotPair_A, bus_mmr_req_i[core].valid |-> !bus_mmr_req_i[core].pair, clk_i,
                rst_ni)
  end

  sems_t cancel_free;  // entries of a flushed take

  always_comb begin
    cancel_free = '0;
    for (int unsigned core = 0; core < CORES; core++) begin
      cancel_free |= core_cancel_i[core] ? pending_q[core] : '0;
    end
  end

  `HII_ASSERT(CancelFrees_A, (owned_q & $past(cancel_free)) == '0, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(DoorbellKnown_A, doorbell_o, clk_i, rst_ni)
  `HII_COVER(SameCycleTake_C, CORES > 1 && |(sem_read[0] & sem_read[CORES-1] & ~owned_q), clk_i,
             rst_ni)
  `HII_COVER(CancelRelease_C, |(pending_q[0] &{Semaphores{core_cancel_i[0]}}), clk_i, rst_ni)
  `HII_COVER(BadSemRead_C, |(sem_read[0] & sem_error), clk_i, rst_ni)

endmodule
