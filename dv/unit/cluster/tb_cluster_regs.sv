// Cluster register test: directed cases, then random traffic of both cores, slave and debug.
module tb_cluster_regs #(
    parameter int unsigned CORES = 2
);

  import hii_pkg::*;
  import cluster_regs_model_pkg::*;

  localparam int unsigned Cycles = 30000;
  localparam int unsigned Last = CORES - 1;  // core 1 in the cluster build

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  mmr_req_t   [CORES-1:0] core_req = '0;
  mmr_rsp_t   [CORES-1:0] core_rsp;
  logic       [CORES-1:0] commit = '0;
  logic       [CORES-1:0] cancel = '0;
  mmr_req_t   [CORES-1:0] bus_req = '0;
  mmr_rsp_t   [CORES-1:0] bus_rsp;
  logic       [CORES-1:0] doorbell;
  err_event_t             cfg_event;

  always #5 clk = ~clk;

  hii_cluster_regs #(
      .CORES(CORES)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .core_mmr_req_i(core_req),
      .core_mmr_rsp_o(core_rsp),
      .core_commit_i (commit),
      .core_cancel_i (cancel),
      .bus_mmr_req_i (bus_req),
      .bus_mmr_rsp_o (bus_rsp),
      .doorbell_o    (doorbell),
      .cfg_event_o   (cfg_event)
  );

  // ---------------------------------------------------------------------------
  // CYCLE ENGINE
  // ---------------------------------------------------------------------------
  // Tests fill the inputs of the next cycle and call tick(), which drives them after a
  // falling edge, checks every output against the model and steps the model at the edge.
  cluster_regs_model #(CORES) model;

  mmr_req_t core_next[CORES];
  mmr_req_t bus_next[CORES];
  bit commit_next[CORES];
  bit cancel_next[CORES];
  mmr_rsp_t core_got[CORES];  // responses of the last tick
  mmr_rsp_t bus_got[CORES];

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycle = 0;
  int unsigned events_seen = 0;
  bit cancelled = 0;  // a flush in the last cycle
  daddr_t last_event_addr;
  string test_name = "reset";

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL %s, cycle %0d: %s", test_name, cycle, what);
    end
  endtask

  task automatic clear_next();
    for (int core = 0; core < CORES; core++) begin
      core_next[core] = '0;
      bus_next[core] = '0;
      commit_next[core] = 0;
      cancel_next[core] = 0;
    end
  endtask

  function automatic string show(mmr_req_t req);
    return $sformatf("%s %04h%s", req.write ? "write" : "read", req.addr, req.pair ? " pair" : "");
  endfunction

  task automatic tick();
    mmr_rsp_t core_expected[CORES];
    mmr_rsp_t bus_expected[CORES];
    @(negedge clk);
    for (int core = 0; core < CORES; core++) begin
      core_req[core] = core_next[core];
      bus_req[core]  = bus_next[core];
      commit[core]   = commit_next[core];
      cancel[core]   = cancel_next[core];
    end
    #1;
    model.evaluate(core_next, bus_next, commit_next, cancel_next, core_expected, bus_expected);
    for (int core = 0; core < CORES; core++) begin
      core_got[core] = core_rsp[core];
      bus_got[core]  = bus_rsp[core];
      check(core_rsp[core] === core_expected[core], $sformatf(
            "core %0d %s: %04h %04h, expected %04h %04h", core, show(core_next[core]),
            core_rsp[core].rdata, core_rsp[core].rdata_hi, core_expected[core].rdata,
            core_expected[core].rdata_hi));
      check(bus_rsp[core] === bus_expected[core], $sformatf(
            "bus %0d %s: %04h, expected %04h", core, show(bus_next[core]), bus_rsp[core].rdata,
            bus_expected[core].rdata));
      check(doorbell[core] === model.doorbell(core), $sformatf(
            "doorbell_o[%0d] %b, expected %b", core, doorbell[core], model.doorbell(core)));
    end
    check(cfg_event.valid === model.event_out.valid &&
              (!cfg_event.valid || cfg_event == model.event_out), $sformatf(
          "parity event %0d at %06h, expected %0d at %06h", cfg_event.valid, cfg_event.addr,
          model.event_out.valid, model.event_out.addr));
    if (cfg_event.valid) begin
      events_seen++;
      last_event_addr = daddr_t'(cfg_event.addr);
    end
    @(posedge clk);
    #1;
    model.clock();
    cycle++;
    cancelled = 0;
    for (int core = 0; core < CORES; core++) cancelled |= cancel_next[core];
    clear_next();
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    core_req = '0;
    bus_req = '0;
    commit = '0;
    cancel = '0;
    model.reset();
    clear_next();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // REQUESTS
  // ---------------------------------------------------------------------------
  function automatic mmr_req_t read_req(input daddr_t addr, input bit pair = 0);
    mmr_req_t req;
    req = '0;
    req.valid = 1'b1;
    req.addr = addr;
    req.pair = pair;
    return req;
  endfunction

  function automatic mmr_req_t write_req(input daddr_t addr, input word_t data,
                                         input word_t data_hi = '0, input bit pair = 0);
    mmr_req_t req;
    req = read_req(addr, pair);
    req.write = 1'b1;
    req.wdata = data;
    req.wdata_hi = data_hi;
    return req;
  endfunction

  function automatic daddr_t sem_addr(input int sem);
    return MmrSemaphore + daddr_t'(sem);
  endfunction

  // one core read on its own, answered in its cycle
  task automatic core_read(input int core, input daddr_t addr, output word_t value);
    core_next[core] = read_req(addr);
    tick();
    value = core_got[core].rdata;
  endtask

  task automatic bus_read(input int core, input daddr_t addr, output word_t value);
    bus_next[core] = read_req(addr);
    tick();
    value = bus_got[core].rdata;
  endtask

  task automatic finish_packet(input int core, input bit flushed);
    if (flushed) cancel_next[core] = 1;
    else commit_next[core] = 1;
    tick();
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED CASES
  // ---------------------------------------------------------------------------
  // After reset every register reads zero except CORE_ID, through every port
  task automatic test_reset_values();
    word_t value;
    test_name = "reset values";
    $display("%0t: %s", $time, test_name);
    for (int offset = 0; offset < 16; offset++) begin
      for (int core = 0; core < CORES; core++) begin
        bus_read(core, MmrClusterBase + daddr_t'(offset), value);
        check(value == (offset == 0 ? word_t'(core) : '0), $sformatf(
              "bus %0d offset %0d reads %04h", core, offset, value));
      end
    end
    for (int core = 0; core < CORES; core++) begin
      for (int offset = 0; offset < 8; offset++) begin
        core_read(core, MmrClusterBase + daddr_t'(offset), value);
        check(value == (offset == 0 ? word_t'(core) : '0), $sformatf(
              "core %0d offset %0d reads %04h", core, offset, value));
        finish_packet(core, 0);
      end
    end
  endtask

  // CORE_ID ignores writes and reads the number of the register bus, also as a pair
  task automatic test_core_id();
    test_name = "CORE_ID";
    $display("%0t: %s", $time, test_name);
    for (int core = 0; core < CORES; core++) begin
      core_next[core] = write_req(MmrCoreId, 16'hFFFF);
      bus_next[core]  = write_req(MmrCoreId, 16'h5555);
      tick();
      core_next[core] = read_req(MmrCoreId, 1);
      bus_next[core]  = read_req(MmrCoreId);
      tick();
      check(core_got[core].rdata == word_t'(core) && core_got[core].rdata_hi == '0,
            $sformatf("core %0d pair read of CORE_ID", core));
      check(bus_got[core].rdata == word_t'(core), $sformatf("bus %0d read of CORE_ID", core));
      finish_packet(core, 0);
    end
  endtask

  // Each doorbell set and cleared by each core, its slave and debug, and as a pair
  task automatic test_doorbells();
    test_name = "doorbells";
    $display("%0t: %s", $time, test_name);
    for (int target = 0; target < CORES; target++) begin
      for (int port = 0; port < 2 * CORES; port++) begin
        int core;
        core = port % CORES;
        if (port < CORES) core_next[core] = write_req(MmrDoorbell + daddr_t'(target), 16'hFFFF);
        else bus_next[core] = write_req(MmrDoorbell + daddr_t'(target), 16'h0001);
        tick();
        check(doorbell[target], $sformatf("port %0d did not ring core %0d", port, target));
        if (port < CORES) core_next[core] = write_req(MmrDoorbell + daddr_t'(target), 16'hFFFE);
        else bus_next[core] = write_req(MmrDoorbell + daddr_t'(target), 16'h0000);
        tick();
        check(!doorbell[target], $sformatf("port %0d did not clear core %0d", port, target));
      end
    end
    if (CORES == 2) begin
      core_next[Last] = write_req(MmrDoorbell, 16'h0001, 16'h0001, 1);
      tick();
      check(doorbell == '1, "pair write of both doorbells");
      core_next[0] = read_req(MmrDoorbell, 1);
      tick();
      check(core_got[0].rdata == 16'h0001 && core_got[0].rdata_hi == 16'h0001,
            "pair read of both doorbells");
      finish_packet(0, 0);
      // one cycle, three writers: the last in port order stands
      core_next[0] = write_req(MmrDoorbell + 1, 16'h0000);
      core_next[Last] = write_req(MmrDoorbell + 1, 16'h0001);
      bus_next[0]  = write_req(MmrDoorbell + 1, 16'h0000);
      tick();
      check(!doorbell[Last], "bus write after the core writes in one cycle");
      bus_next[Last] = write_req(MmrDoorbell, 16'h0000);
      tick();
    end
  endtask

  // A take, its commit and the owner's release; the other core neither takes nor frees it
  task automatic test_take_commit();
    word_t value;
    int other;
    test_name = "take and commit";
    $display("%0t: %s", $time, test_name);
    for (int core = 0; core < CORES; core++) begin
      other = (core + 1) % CORES;
      core_read(core, sem_addr(3), value);
      check(value == 16'h0001, "free semaphore not taken");
      bus_read(core, sem_addr(3), value);
      check(value == {14'h0, core == 1, 1'b1}, $sformatf("pending take reads %04h", value));
      finish_packet(core, 0);
      core_read(core, sem_addr(3), value);
      check(value == 16'h0000, "owner's second read took it again");
      finish_packet(core, 0);
      if (CORES > 1) begin
        core_read(other, sem_addr(3), value);
        check(value == 16'h0000, "other core took an owned semaphore");
        finish_packet(other, 0);
        core_next[other] = write_req(sem_addr(3), 16'h0000);
        tick();
        bus_read(other, sem_addr(3), value);
        check(value == {14'h0, core == 1, 1'b1}, "other core's write freed the semaphore");
      end
      core_next[core] = write_req(sem_addr(3), 16'h1234);
      tick();
      bus_read(core, sem_addr(3), value);
      check(value == 16'h0000, "owner's write did not free it");
    end
  endtask

  // A take whose packet is flushed leaves the entry free from the next cycle; a read by the
  // other core in the cycle of the flush still finds it owned
  task automatic test_take_flush();
    word_t value;
    test_name = "take and flush";
    $display("%0t: %s", $time, test_name);
    for (int core = 0; core < CORES; core++) begin
      int other;
      other = (core + 1) % CORES;
      core_read(core, sem_addr(5), value);
      check(value == 16'h0001, "free semaphore not taken");
      repeat (3) tick();
      cancel_next[core] = 1;
      if (CORES > 1) core_next[other] = read_req(sem_addr(5));
      tick();
      if (CORES > 1) begin
        check(core_got[other].rdata == 16'h0000, "read in the flush cycle took the entry");
        finish_packet(other, 0);
      end
      bus_read(core, sem_addr(5), value);
      check(value == 16'h0000, "flushed take left the semaphore owned");
      if (CORES > 1) begin
        core_read(other, sem_addr(5), value);
        check(value == 16'h0001, "other core could not take it after the flush");
        finish_packet(other, 0);
        core_next[other] = write_req(sem_addr(5), 16'h0000);
        tick();
      end
    end

    // a pair read takes two entries, and its flush frees both
    test_name = "pair take and flush";
    $display("%0t: %s", $time, test_name);
    core_next[CORES-1] = read_req(sem_addr(6), 1);
    tick();
    check(core_got[CORES-1].rdata == 16'h0001 && core_got[CORES-1].rdata_hi == 16'h0001,
          "pair read did not take both");
    finish_packet(CORES - 1, 1);
    bus_next[0] = read_req(sem_addr(6));
    bus_next[CORES-1] = read_req(sem_addr(7));
    tick();
    check(bus_got[0].rdata == '0 && bus_got[CORES-1].rdata == '0, "pair flush left an entry");

    // a read-modify-write commits and releases in one cycle
    test_name = "read-modify-write";
    $display("%0t: %s", $time, test_name);
    core_read(0, sem_addr(1), value);
    commit_next[0] = 1;
    core_next[0] = write_req(sem_addr(1), 16'h0003);
    tick();
    bus_read(0, sem_addr(1), value);
    check(value == 16'h0000, "release in the commit cycle");
  endtask

  // Both cores read one free entry in one cycle: core 0 takes it
  task automatic test_contention();
    test_name = "contention";
    $display("%0t: %s", $time, test_name);
    if (CORES < 2) return;
    for (int sem = 0; sem < Semaphores; sem++) begin
      core_next[0] = read_req(sem_addr(sem));
      core_next[Last] = read_req(sem_addr(sem));
      tick();
      check(core_got[0].rdata == 16'h0001 && core_got[Last].rdata == 16'h0000, $sformatf(
            "SEM[%0d] in one cycle: core 0 %04h, core 1 %04h", sem, core_got[0].rdata,
            core_got[Last].rdata));
      commit_next[0] = 1;
      commit_next[Last] = 1;
      tick();
      // the owner's release meets the other core's read: the read finds it owned
      core_next[0] = write_req(sem_addr(sem), 16'h0000);
      core_next[Last] = read_req(sem_addr(sem));
      tick();
      check(core_got[Last].rdata == 16'h0000, "read in the release cycle took the entry");
      commit_next[Last] = 1;
      tick();
    end
    // a pair on SEM[0..1] against a single read of SEM[Last]: each gets one
    core_next[0] = read_req(sem_addr(1));
    core_next[Last] = read_req(sem_addr(0), 1);
    tick();
    check(core_got[0].rdata == 16'h0001 && core_got[Last].rdata == 16'h0001 &&
              core_got[Last].rdata_hi == 16'h0000, "pair against a single read");
    cancel_next[0] = 1;
    cancel_next[Last] = 1;
    tick();
  endtask

  // Slave and debug reads have no side effect; their write frees any entry, also a pending one
  task automatic test_bus_access();
    word_t value;
    test_name = "slave and debug";
    $display("%0t: %s", $time, test_name);
    for (int core = 0; core < CORES; core++) begin
      repeat (3) begin
        bus_read(core, sem_addr(4), value);
        check(value == 16'h0000, "bus read changed a free entry");
      end
      core_read(core, sem_addr(4), value);
      check(value == 16'h0001, "entry not free after bus reads");
      bus_next[(core+1)%CORES] = write_req(sem_addr(4), 16'h0000);
      tick();
      commit_next[core] = 1;
      tick();
      bus_read(core, sem_addr(4), value);
      check(value == 16'h0000, "commit after a bus write made the entry owned again");
      core_read(core, sem_addr(4), value);
      check(value == 16'h0001, "entry freed by the bus could not be taken");
      finish_packet(core, 1);
    end
  endtask

  // Every entry upset in each stored bit: one event each, a bad entry is not taken and
  // reads as stored, and a write makes it good again
  task automatic flip(input int entry, input int which);
    // entry: doorbells first, then the semaphores; which: data bit, owner bit, parity bit.
    // The flip lands just after an edge, where tick() has left the bench.
    if (entry < CORES) begin
      if (which == 2) begin
        u_dut.bell_par_q[entry] = ~u_dut.bell_par_q[entry];
        model.bell_par[entry] = ~model.bell_par[entry];
      end else begin
        u_dut.bell_q[entry] = ~u_dut.bell_q[entry];
        model.bell[entry] = ~model.bell[entry];
      end
    end else begin
      int sem;
      sem = entry - CORES;
      unique case (which)
        0: begin
          u_dut.owned_q[sem] = ~u_dut.owned_q[sem];
          model.owned[sem]   = ~model.owned[sem];
        end
        1: begin
          u_dut.owner_q[sem] = ~u_dut.owner_q[sem];
          model.owner[sem]   = ~model.owner[sem];
        end
        default: begin
          u_dut.sem_par_q[sem] = ~u_dut.sem_par_q[sem];
          model.sem_par[sem]   = ~model.sem_par[sem];
        end
      endcase
    end
  endtask

  task automatic test_parity();
    word_t value;
    int unsigned events_before;
    test_name = "parity";
    $display("%0t: %s", $time, test_name);
    for (int sem = 0; sem < Semaphores; sem++) begin
      for (int which = 0; which < 3; which++) begin
        events_before = events_seen;
        flip(CORES + sem, which);
        // the entry is not handed out, in the cycle of the upset too
        core_read(0, sem_addr(sem), value);
        check(value == 16'h0000, $sformatf("SEM[%0d] taken with bad parity", sem));
        finish_packet(0, 0);
        repeat (4) tick();
        check(events_seen == events_before + 1 && last_event_addr == sem_addr(sem), $sformatf(
              "SEM[%0d] bit %0d: %0d events, last at %04h", sem, which, events_seen - events_before,
              last_event_addr));
        // a write by either core makes it good and free
        core_next[CORES-1] = write_req(sem_addr(sem), 16'h0000);
        tick();
        core_read(0, sem_addr(sem), value);
        check(value == 16'h0001, $sformatf("SEM[%0d] not taken after its rewrite", sem));
        finish_packet(0, 1);
      end
    end
    // an upset of an owned entry while its take is pending, then the flush
    core_read(CORES - 1, sem_addr(2), value);
    flip(CORES + 2, 0);
    if (CORES > 1) begin
      core_next[0] = read_req(sem_addr(2));
      tick();
      check(core_got[0].rdata == 16'h0000, "entry with an upset owned bit taken by core 0");
      commit_next[0] = 1;
    end
    cancel_next[CORES-1] = 1;
    tick();
    repeat (3) tick();

    // doorbells: the line drops with the upset and comes back with a write
    for (int core = 0; core < CORES; core++) begin
      for (int which = 0; which < 3; which += 2) begin
        events_before = events_seen;
        bus_next[core] = write_req(MmrDoorbell + daddr_t'(core), 16'h0001);
        tick();
        flip(core, which);
        tick();
        check(!doorbell[core], $sformatf("doorbell %0d line high with bad parity", core));
        repeat (3) tick();
        check(events_seen == events_before + 1 && last_event_addr == MmrDoorbell + daddr_t'(core),
              $sformatf("DBELL[%0d] upset: %0d events", core, events_seen - events_before));
        core_next[0] = write_req(MmrDoorbell + daddr_t'(core), 16'h0000);
        tick();
      end
    end

    // three entries bad at once are reported lowest address first, one a cycle
    events_before = events_seen;
    flip(CORES + 7, 2);
    flip(CORES + 0, 2);
    flip(0, 2);
    repeat (6) tick();
    check(events_seen == events_before + 3, "three upsets not reported three times");
    for (int sem = 0; sem < Semaphores; sem += 7) begin
      bus_next[0] = write_req(sem_addr(sem), 16'h0000);
      tick();
    end
    bus_next[0] = write_req(MmrDoorbell, 16'h0000);
    tick();
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM TRAFFIC
  // ---------------------------------------------------------------------------
  // Each core runs one register packet at a time: a read opens it and a commit or flush ends
  // it a few cycles later, a read-modify-write writing in its commit cycle. Stores commit
  // in their own cycle. The cores mostly fight over a few semaphores and release what they
  // own; the slave and debug read, and now and then free an entry or ring a doorbell.
  bit open[CORES];
  int left[CORES];
  daddr_t open_addr[CORES];
  bit held[CORES][Semaphores];  // taken and committed, as software sees it
  bit tentative[CORES][Semaphores];
  int unsigned takes = 0;
  int unsigned contests = 0;
  int unsigned flushed_takes = 0;
  int unsigned releases = 0;
  int unsigned bus_frees = 0;
  int unsigned random_upsets = 0;

  function automatic daddr_t random_addr();
    int pick;
    pick = $urandom_range(99);
    if (pick < 70) return sem_addr($urandom_range(2));  // the contested ones
    if (pick < 85) return sem_addr($urandom_range(Semaphores - 1));
    return MmrClusterBase + daddr_t'($urandom_range(15));
  endfunction

  task automatic random_cycle();
    for (int core = 0; core < CORES; core++) begin
      if (open[core]) begin
        if (left[core] > 0) begin
          left[core]--;
        end else begin
          bit flushed;
          flushed = $urandom_range(99) < 30;
          if (flushed) cancel_next[core] = 1;
          else commit_next[core] = 1;
          if (!flushed && open_addr[core] >= MmrSemaphore && $urandom_range(99) < 20) begin
            core_next[core] = write_req(open_addr[core], 16'($urandom));
          end
          open[core] = 0;
        end
      end else if ($urandom_range(99) < 45) begin
        int pick;
        pick = $urandom_range(99);
        if (core > 0 && core_next[0].valid && !core_next[0].write && $urandom_range(99) < 60) begin
          // meet core 0's read on the same address
          core_next[core] = core_next[0];
          open[core] = 1;
          left[core] = $urandom_range(5);
          open_addr[core] = core_next[core].addr;
        end else if (pick < 60) begin
          core_next[core] = read_req(random_addr());
          if ($urandom_range(99) < 10) begin
            core_next[core].pair = 1;
            core_next[core].addr[0] = 1'b0;
          end
          open[core] = 1;
          left[core] = $urandom_range(5);
          open_addr[core] = core_next[core].addr;
        end else if (pick < 85) begin
          int sem;
          sem = $urandom_range(Semaphores - 1);
          for (int index = 0; index < Semaphores; index++) begin
            if (held[core][index]) sem = index;
          end
          core_next[core] = write_req(sem_addr(sem), 16'($urandom));
        end else if (pick < 95) begin
          core_next[core] = write_req(MmrDoorbell + daddr_t'($urandom_range(1)), 16'($urandom));
        end else begin
          core_next[core] = write_req(random_addr(), 16'($urandom), 16'($urandom),
                                      1'($urandom_range(1)));
          if (core_next[core].pair) core_next[core].addr[0] = 1'b0;
        end
      end
      if ($urandom_range(99) < 20) begin
        bus_next[core] = read_req(MmrClusterBase + daddr_t'($urandom_range(15)));
      end else if ($urandom_range(999) < 15) begin
        bus_next[core] = write_req(random_addr(), 16'($urandom));
      end
    end
    if (CORES > 1 && core_next[0].valid && core_next[Last].valid && !core_next[0].write &&
        !core_next[Last].write && core_next[0].addr[15:1] == core_next[Last].addr[15:1]) begin
      contests++;
    end
    // no upset just after a flush, whose release the design's own assertion checks then
    // single upsets only: an entry whose parity is already bad is left alone
    if (!cancelled && $urandom_range(999) < 2) begin
      int entry;
      entry = $urandom_range(CORES + Semaphores - 1);
      if (entry < CORES ? !model.bell_parity_bad(entry) : !model.sem_parity_bad(entry - CORES))
      begin
        random_upsets++;
        flip(entry, $urandom_range(2));
      end
    end
  endtask

  // Software's view: what each core believes it holds, never one entry in two cores
  task automatic follow_ownership();
    for (int core = 0; core < CORES; core++) begin
      for (int sem = 0; sem < Semaphores; sem++) begin
        if (model.took[core][sem]) begin
          tentative[core][sem] = 1;
          takes++;
        end
        if (model.released_by_cancel[core][sem]) flushed_takes++;
      end
    end
    for (int core = 0; core < CORES; core++) begin
      for (int sem = 0; sem < Semaphores; sem++) begin
        if (!model.n_owned[sem] || model.n_owner[sem] != (core == 1)) begin
          if (held[core][sem]) releases++;
          held[core][sem] = 0;
          tentative[core][sem] = 0;
        end else if (tentative[core][sem] && model.n_pending[core][sem] == 0) begin
          held[core][sem] = 1;
          tentative[core][sem] = 0;
        end
      end
    end
    for (int sem = 0; sem < Semaphores; sem++) begin
      int holders;
      holders = 0;
      for (int core = 0; core < CORES; core++) holders += held[core][sem] || tentative[core][sem];
      check(holders <= 1, $sformatf("SEM[%0d] held by %0d cores", sem, holders));
    end
  endtask

  task automatic test_random();
    test_name = "random";
    $display("%0t: %s", $time, test_name);
    foreach (open[core]) open[core] = 0;
    foreach (held[core, sem]) begin
      held[core][sem] = 0;
      tentative[core][sem] = 0;
    end
    for (int index = 0; index < Cycles; index++) begin
      random_cycle();
      tick();
      follow_ownership();
    end
    $display("takes %0d, contests %0d, flushed takes %0d, releases %0d, upsets %0d", takes,
             contests, flushed_takes, releases, random_upsets);
    check(takes > 1000 && flushed_takes > 100 && releases > 100, "too few takes or releases");
    check(CORES < 2 || contests > 500, "too few same-cycle contests");
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  initial begin
    model = new();
    clear_next();
    apply_reset();
    test_reset_values();
    test_core_id();
    test_doorbells();
    test_take_commit();
    test_take_flush();
    test_contention();
    test_bus_access();
    test_parity();
    apply_reset();
    test_random();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_cluster_regs failed");
    $finish;
  end

endmodule
