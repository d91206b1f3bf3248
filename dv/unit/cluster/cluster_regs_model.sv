// Cycle model of the cluster registers as the interface rules give them.
package cluster_regs_model_pkg;

  import hii_pkg::*;

  localparam int unsigned Sems = 8;
  localparam int unsigned Entries = 14;  // checked addresses 0x8332 to 0x833F
  localparam int OffCoreId = 'h0;
  localparam int OffBell = 'h2;
  localparam int OffSem = 'h8;

  class cluster_regs_model #(
      int unsigned CORES = 2
  );

    // STORED STATE
    bit owned[Sems];
    bit owner[Sems];
    bit sem_par[Sems];
    bit bell[CORES];
    bit bell_par[CORES];
    bit pending[CORES][Sems];  // taken by a read whose packet has not committed

    // parity check of every entry, by address from 0x8332
    bit check_bad[Entries];
    bit check_reported[Entries];
    err_event_t event_out;

    // state after the coming edge
    bit n_owned[Sems];
    bit n_owner[Sems];
    bit n_sem_par[Sems];
    bit n_bell[CORES];
    bit n_bell_par[CORES];
    bit n_pending[CORES][Sems];
    bit n_check_bad[Entries];
    bit n_check_reported[Entries];
    err_event_t n_event_out;

    // what the last evaluated cycle did, for the bench's counts
    bit took[CORES][Sems];
    bit released_by_cancel[CORES][Sems];

    function new();
      reset();
    endfunction

    function void reset();
      foreach (owned[sem]) begin
        owned[sem] = 0;
        owner[sem] = 0;
        sem_par[sem] = 0;
      end
      foreach (bell[core]) begin
        bell[core] = 0;
        bell_par[core] = 0;
      end
      foreach (pending[core, sem]) pending[core][sem] = 0;
      foreach (check_bad[entry]) begin
        check_bad[entry] = 0;
        check_reported[entry] = 0;
      end
      event_out = '0;
    endfunction

    function bit sem_parity_bad(int sem);
      return owned[sem] ^ owner[sem] ^ sem_par[sem];
    endfunction

    function bit bell_parity_bad(int core);
      return bell[core] ^ bell_par[core];
    endfunction

    function bit doorbell(int core);
      return bell[core] && !bell_parity_bad(core);
    endfunction

    // Register offsets that a request reaches, and the data of each
    function automatic int reg_count(mmr_req_t req);
      return !req.valid ? 0 : req.pair ? 2 : 1;
    endfunction

    function automatic int reg_offset(mmr_req_t req, int half);
      return int'(req.addr[3:0]) + half;
    endfunction

    function automatic word_t reg_wdata(mmr_req_t req, int half);
      return half == 1 ? req.wdata_hi : req.wdata;
    endfunction

    // A read without side effect, as the slave and debug see the registers
    function word_t bus_value(int core, int offset);
      word_t value;
      value = '0;
      if (offset == OffCoreId) begin
        value = word_t'(core);
      end else if (offset == OffBell || offset == OffBell + 1) begin
        if (offset - OffBell < CORES) value[0] = bell[offset-OffBell];
      end else if (offset >= OffSem) begin
        value[0] = owned[offset-OffSem];
        value[1] = owner[offset-OffSem];
      end
      return value;
    endfunction

    // One cycle: the expected responses from the state as it stands and the requests of the
    // cycle, and the state after the edge, which clock() makes current
    function void evaluate(input mmr_req_t core_req[CORES], input mmr_req_t bus_req[CORES],
                           input bit commit[CORES], input bit cancel[CORES],
                           output mmr_rsp_t core_rsp[CORES], output mmr_rsp_t bus_rsp[CORES]);
      bit busy[Sems];
      bit stored[Entries];
      bit freed[Sems];
      n_owned = owned;
      n_owner = owner;
      n_sem_par = sem_par;
      n_bell = bell;
      n_bell_par = bell_par;
      foreach (stored[entry]) stored[entry] = 0;
      foreach (freed[sem]) freed[sem] = 0;
      foreach (took[core, sem]) begin
        took[core][sem] = 0;
        released_by_cancel[core][sem] = 0;
      end

      // reads: core 0 takes first, and a bad entry is never taken
      foreach (busy[sem]) busy[sem] = owned[sem];
      for (int core = 0; core < CORES; core++) begin
        core_rsp[core] = '0;
        bus_rsp[core]  = '0;
        for (int half = 0; half < reg_count(core_req[core]); half++) begin
          int offset;
          word_t value;
          offset = reg_offset(core_req[core], half);
          value  = '0;
          if (core_req[core].write) continue;
          if (offset >= OffSem) begin
            int sem;
            sem = offset - OffSem;
            if (!busy[sem] && !sem_parity_bad(sem)) begin
              busy[sem] = 1;
              took[core][sem] = 1;
              value[0] = 1;
              n_owned[sem] = 1;
              n_owner[sem] = core == 1;
              n_sem_par[sem] = n_owned[sem] ^ n_owner[sem];
              stored[sem+OffSem-OffBell] = 1;
            end
          end else begin
            value = bus_value(core, offset);
          end
          if (half == 0) core_rsp[core].rdata = value;
          else core_rsp[core].rdata_hi = value;
        end
        for (int half = 0; half < reg_count(bus_req[core]); half++) begin
          word_t value;
          if (bus_req[core].write) continue;
          value = bus_value(core, reg_offset(bus_req[core], half));
          if (half == 0) bus_rsp[core].rdata = value;
          else bus_rsp[core].rdata_hi = value;
        end
      end

      // the packet of an earlier take is flushed: its entries are free again
      for (int core = 0; core < CORES; core++) begin
        if (!cancel[core]) continue;
        for (int sem = 0; sem < Sems; sem++) begin
          if (pending[core][sem]) begin
            n_owned[sem] = 0;
            n_owner[sem] = 0;
            n_sem_par[sem] = 0;
            stored[sem+OffSem-OffBell] = 1;
            released_by_cancel[core][sem] = 1;
          end
        end
      end

      // writes in the order core 0, core 1, then the slave and debug of each
      for (int port = 0; port < 2 * CORES; port++) begin
        mmr_req_t req;
        int core;
        bit from_bus;
        from_bus = port >= CORES;
        core = port % CORES;
        req = from_bus ? bus_req[core] : core_req[core];
        if (!req.write) continue;
        for (int half = 0; half < reg_count(req); half++) begin
          int offset;
          word_t data;
          offset = reg_offset(req, half);
          data   = reg_wdata(req, half);
          if (offset == OffBell || offset == OffBell + 1) begin
            if (offset - OffBell < CORES) begin
              n_bell[offset-OffBell] = data[0];
              n_bell_par[offset-OffBell] = data[0];
              stored[offset-OffBell] = 1;
            end
          end else if (offset >= OffSem) begin
            int sem;
            sem = offset - OffSem;
            if (from_bus || sem_parity_bad(sem) || !n_owned[sem] ||
                n_owner[sem] == (core == 1)) begin
              n_owned[sem] = 0;
              n_owner[sem] = 0;
              n_sem_par[sem] = 0;
              stored[offset-OffBell] = 1;
              freed[sem] = 1;
            end
          end
        end
      end

      // pending takes
      for (int core = 0; core < CORES; core++) begin
        for (int sem = 0; sem < Sems; sem++) begin
          n_pending[core][sem] = (pending[core][sem] && !commit[core] && !cancel[core] ||
                                  took[core][sem]) && !freed[sem];
        end
      end

      // parity checks: flag loaded from the stored bits, cleared by a store of the entry,
      // one event a cycle for the lowest address waiting
      n_event_out = '0;
      for (int entry = 0; entry < Entries; entry++) begin
        bit error_now;
        error_now = 0;
        if (entry < CORES) error_now = bell_parity_bad(entry);
        else if (entry >= OffSem - OffBell) error_now = sem_parity_bad(entry - (OffSem - OffBell));
        n_check_bad[entry] = error_now && !stored[entry];
        n_check_reported[entry] = n_check_bad[entry] && check_reported[entry];
        if (check_bad[entry] && !check_reported[entry] && !n_event_out.valid) begin
          n_event_out.valid = 1;
          n_event_out.array = ArrCluster;
          n_event_out.kind = ErrParity;
          n_event_out.addr = 24'(MmrDoorbell) + 24'(entry);
          n_check_reported[entry] = n_check_bad[entry];
        end
      end
    endfunction

    function void clock();
      owned = n_owned;
      owner = n_owner;
      sem_par = n_sem_par;
      bell = n_bell;
      bell_par = n_bell_par;
      pending = n_pending;
      check_bad = n_check_bad;
      check_reported = n_check_reported;
      event_out = n_event_out;
    endfunction

  endclass

endpackage
