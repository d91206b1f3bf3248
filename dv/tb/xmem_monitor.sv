// Checks the external loads and posted stores on the AXI master port against the reference model.
module xmem_monitor
  import hii_pkg::*;
  import hii_iss_pkg::*;
  import xmem_dev_pkg::*;
  import xmem_fifo_pkg::*;
#(
    parameter int unsigned CORES = 1
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [ 3:0] awid_i,
    input logic [31:0] awaddr_i,
    input logic [ 7:0] awlen_i,
    input logic [ 2:0] awsize_i,
    input logic [ 3:0] awcache_i,
    input logic [ 2:0] awprot_i,
    input logic        awvalid_i,
    input logic        awready_i,
    input logic [63:0] wdata_i,
    input logic [ 7:0] wstrb_i,
    input logic        wlast_i,
    input logic        wvalid_i,
    input logic        wready_i,
    input logic [ 3:0] bid_i,
    input logic [ 1:0] bresp_i,
    input logic        bvalid_i,
    input logic        bready_i,
    input logic [ 3:0] arid_i,
    input logic [31:0] araddr_i,
    input logic [ 7:0] arlen_i,
    input logic [ 2:0] arsize_i,
    input logic [ 3:0] arcache_i,
    input logic [ 2:0] arprot_i,
    input logic        arvalid_i,
    input logic        arready_i,
    input logic [ 3:0] rid_i,
    input logic [ 1:0] rresp_i,
    input logic        rvalid_i,
    input logic        rready_i
);

  localparam logic [3:0] LoadId = 4'd1;
  localparam logic [3:0] StoreId = 4'd2;
  localparam logic [3:0] DataCache = 4'b0000;
  localparam longint unsigned DrainLimit = 4000;  // cycles for the write buffer to empty
  localparam int unsigned BufferStores = 4;
  localparam logic [3:0] PeerIdBit = 4'b0100;  // core 1's IDs in the cluster build

  // ---------------------------------------------------------------------------
  // RECORDS
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [31:0] addr;
    logic [2:0]  size;
    logic [2:0]  prot;
    logic [3:0]  cache;
    logic [63:0] data;
    logic [7:0]  strb;
  } bus_access_t;

  typedef struct {
    ext_access_t access;
    longint unsigned     retired;   // cycle of the trace record
    longint unsigned     response;  // cycle of the write response
  } store_t;

  xmem_bus_dev bus_dev;
  xmem_model_dev model_dev;
  xmem_load_log log;
  hii_iss model;

  longint unsigned cycle = 0;
  bus_access_t seen_aw[$];  // write addresses waiting for their data
  bus_access_t seen_w[$];  // W beats waiting for their address
  bus_access_t seen_stores[$];  // stores on the bus not yet matched to a retired store
  logic [1:0] answers[$];  // write responses not yet matched to an issued store
  longint unsigned answer_cycles[$];
  store_t stores[$];  // retired stores not yet answered, oldest first
  store_t answered_stores[$];  // the last answered stores, for the ordering check of loads
  int unsigned issued_stores = 0;  // head entries of stores whose address and data were seen
  int unsigned aw_count = 0;
  int unsigned b_count = 0;
  longint unsigned last_response = 0;
  bit ar_waiting = 0;
  bit aw_waiting = 0;
  longint unsigned ar_since = 0;
  bit load_answered = 1;
  int unsigned loads_checked = 0;
  int unsigned stores_checked = 0;
  int unsigned store_errors = 0;
  int unsigned same_cycle_issues = 0;
  int unsigned most_buffered = 0;  // retired stores without a write response, at most
  int unsigned lost_stores = 0;
  int unsigned landed_stores = 0;
  int unsigned errors = 0;
  string first_error = "";

  int unsigned kept_min = 0;

  // CLUSTER BUILD: the traffic of core 1 is set apart from core 0's
  xmem_peer_dev peer_dev;
  bit aw_peer[$];  // owner of each write address whose data has not been seen
  bus_access_t unowned_w[$];  // W beats ahead of their write address
  bit read_peer[$];  // owner of each device read address, in the device's order
  int unsigned peer_stores = 0;
  int unsigned peer_loads = 0;

  function automatic bit is_peer(logic [3:0] id);
    return CORES > 1 && (id & PeerIdBit) != 4'b0000;
  endfunction

  // rst_ni some cycles after the packet at reset_pc retires
  bit reset_armed = 0;
  logic [23:0] reset_pc;
  int unsigned reset_delay;

  // FIFO words of the program, whose reads their own device counts
  function automatic bit fifo_word(logic [31:0] addr);
    return model_dev != null && model_dev.fifo_dev != null && model_dev.fifo_dev.claims(addr);
  endfunction

  function automatic void error(string text);
    if (errors == 0) first_error = text;
    errors++;
    $display("XMEM-ERROR cycle %0d: %s", cycle, text);
  endfunction

  // ---------------------------------------------------------------------------
  // SET-UP
  // ---------------------------------------------------------------------------
  function automatic void install(hii_iss iss);
    model = iss;
    bus_dev = new();
    log = new();
    model_dev = new(log);
    model.ext = model_dev;
    tb_top.u_axi_mem.set_hook(bus_dev);
  endfunction

  // Bench options of the window, hexadecimal but for N:
  //   xmem_error=FIRST:LAST    AXI bytes that answer SLVERR, for loads and stores
  //   xmem_decerr=FIRST:LAST   AXI bytes that answer DECERR
  //   xmem_latency=MIN:MAX     response latency of the memory model in cycles
  //   xmem_reset=PC:CYCLES     rst_ni this many cycles after the packet at PC retires
  //   xmem_kept_min=N          at least N loads must be flushed by entries with their response
  //                            kept, so that a program meant to cover it fails when it does not
  //   xfifo=ADDR:READS:LOST,...  a FIFO word at AXI byte address ADDR, which the bus must read
  //                            READS times; bit i of LOST marks element i as read for nothing
  function automatic bit options();
    string value;
    logic [31:0] first;
    logic [31:0] last;
    if (tb_top.bench_option("xmem_error", value)) begin
      if ($sscanf(value, "%h:%h", first, last) != 2) return 0;
      tb_top.u_axi_mem.add_error_range(first, last, 2'b10);
      model_dev.add_error_range(first, last);
    end
    if (tb_top.bench_option("xmem_decerr", value)) begin
      if ($sscanf(value, "%h:%h", first, last) != 2) return 0;
      tb_top.u_axi_mem.add_error_range(first, last, 2'b11);
      model_dev.add_error_range(first, last);
    end
    if (tb_top.bench_option("xmem_latency", value)) begin
      if ($sscanf(value, "%h:%h", first, last) != 2) return 0;
      tb_top.u_axi_mem.latency_min = first;
      tb_top.u_axi_mem.latency_max = last;
    end
    if (tb_top.bench_option("xmem_kept_min", value)) begin
      if ($sscanf(value, "%d", kept_min) != 1) return 0;
    end
    if (tb_top.bench_option("xfifo", value)) begin
      bus_dev.dev.fifo_dev = new(0);
      model_dev.fifo_dev   = new(1);
      if (!bus_dev.dev.fifo_dev.configure(value) || !model_dev.fifo_dev.configure(value)) return 0;
    end
    if (tb_top.bench_option("xmem_reset", value)) begin
      if ($sscanf(value, "%h:%h", first, last) != 2) return 0;
      reset_pc = 24'(first);
      reset_delay = last;
      reset_armed = 1;
    end
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // BUS SAMPLING (one step after the falling edge, where handshakes are stable)
  // ---------------------------------------------------------------------------
  function automatic logic [7:0] lanes(logic [31:0] addr, bit wide);
    return wide ? 8'h0F << addr[2:0] : 8'h03 << addr[2:0];
  endfunction

  // Pairs addresses with data, the bus stores with retired ones and responses with issued ones
  function automatic void settle();
    // the memory model hands a read address to the device at the clock edge after this sample
    // in the cluster build the elements of core 1's reads go to its model
    while (CORES > 1 && read_peer.size() != 0 && bus_dev.elements.size() != 0 && read_peer[0]) begin
      int unsigned fifo;
      int unsigned element;
      void'(read_peer.pop_front());
      fifo = bus_dev.last_fifo.pop_front();
      element = bus_dev.elements.pop_front();
      if (peer_dev != null && fifo < 2) peer_dev.elements[fifo].push_back(element);
    end
    foreach (log.loads[i]) begin
      if (!log.loads[i].has_element && bus_dev.elements.size() != 0) begin
        if (CORES > 1 && read_peer.size() != 0 && read_peer[0]) break;
        if (CORES > 1 && read_peer.size() != 0) void'(read_peer.pop_front());
        log.loads[i].element = bus_dev.elements.pop_front();
        void'(bus_dev.last_fifo.pop_front());
        log.loads[i].has_element = 1;
      end
    end
    while (seen_aw.size() != 0 && seen_w.size() != 0) begin
      bus_access_t access;
      bus_access_t beat;
      access = seen_aw.pop_front();
      beat = seen_w.pop_front();
      access.data = beat.data;
      access.strb = beat.strb;
      seen_stores.push_back(access);
    end
    while (seen_stores.size() != 0 && issued_stores < stores.size()) begin
      compare_store(stores[issued_stores].access, seen_stores.pop_front());
      issued_stores++;
    end
    while (answers.size() != 0 && issued_stores != 0) begin
      store_t done;
      logic [1:0] resp;
      done = stores.pop_front();
      resp = answers.pop_front();
      done.response = answer_cycles.pop_front();
      issued_stores--;
      answered_stores.push_back(done);
      if (answered_stores.size() > 16) void'(answered_stores.pop_front());
      if (resp[1]) begin
        store_errors++;
        model.ext_store_error(done.access.addr);
      end
    end
  endfunction

  function automatic void compare_store(ext_access_t expected, bus_access_t seen);
    logic [7:0] strb;
    logic [63:0] mask;
    string where;
    stores_checked++;
    strb  = lanes(expected.addr, expected.wide);
    where = $sformatf("store to AXI %08h", expected.addr);
    if (seen.addr !== expected.addr)
      error($sformatf("%s: AWADDR %08h, the model's next posted store", where, seen.addr));
    if (seen.size !== (expected.wide ? 3'd2 : 3'd1))
      error($sformatf("%s: AWSIZE %0d", where, seen.size));
    if (seen.cache !== DataCache) error($sformatf("%s: AWCACHE %04b", where, seen.cache));
    if (seen.prot[0] !== !expected.user || seen.prot[2] !== 1'b0)
      error(
          $sformatf(
          "%s: AWPROT %03b for a %s store", where, seen.prot, expected.user ? "user" : "supervisor"
          ));
    if (seen.strb !== strb)
      error($sformatf("%s: WSTRB %08b, expected %08b", where, seen.strb, strb));
    for (int i = 0; i < 8; i++) mask[8*i+:8] = {8{strb[i]}};
    if (((seen.data ^ (64'(expected.data) << (8 * int'(expected.addr[2:0])))) & mask) != 0)
      error($sformatf("%s: WDATA %016h, expected %08h on its lanes", where, seen.data, expected.data
            ));
  endfunction

  initial begin
    forever begin
      @(negedge clk_i);
      #1;
      cycle++;
      if (!rst_ni) begin
        bus_reset();
        continue;
      end

      // WRITE RESPONSE
      if (bvalid_i && bready_i && is_peer(bid_i)) begin
        if (bid_i != (StoreId | PeerIdBit)) error($sformatf("write response with BID %0d", bid_i));
      end else if (bvalid_i && bready_i) begin
        last_response = cycle;
        b_count++;
        if (bid_i != StoreId) error($sformatf("write response with BID %0d", bid_i));
        answers.push_back(bresp_i);
        answer_cycles.push_back(cycle);
      end

      // READ ADDRESS OF A LOAD
      if (arvalid_i && arid_i == LoadId && !ar_waiting) begin
        ar_since   = cycle;
        ar_waiting = 1;
      end
      if (CORES > 1 && arvalid_i && arready_i && (arid_i & ~PeerIdBit) == LoadId &&
          xmem_dev::is_device(araddr_i))
        read_peer.push_back(is_peer(arid_i));
      if (arvalid_i && arready_i && arid_i == (LoadId | PeerIdBit) && is_peer(arid_i)) begin
        peer_loads++;
        if (fifo_word(araddr_i))
          $display("xmem FIFO %08h: read by core 1 in cycle %0d", araddr_i, cycle);
      end
      if (arvalid_i && arready_i && arid_i == LoadId) begin
        bus_load_t access;
        access.addr = araddr_i;
        access.size = arsize_i;
        access.prot = arprot_i;
        access.cache = arcache_i;
        access.valid_cycle = ar_since;
        access.element = 0;
        access.has_element = !xmem_dev::is_device(araddr_i);
        access.kept = 0;
        access.level = 0;
        ar_waiting = 0;
        if (arlen_i != 8'd0) error($sformatf("load at %08h: ARLEN %0d", araddr_i, arlen_i));
        if (!load_answered)
          error($sformatf("load at %08h issued while another load waits for data", araddr_i));
        if (fifo_word(araddr_i)) $display("xmem FIFO %08h: read in cycle %0d", araddr_i, cycle);
        log.loads.push_back(access);
        load_answered = 0;
      end
      if (rvalid_i && rready_i && rid_i == LoadId) load_answered = 1;

      // WRITE ADDRESS AND DATA OF A POSTED STORE
      if (awvalid_i && awready_i && is_peer(awid_i)) begin
        if (awid_i != (StoreId | PeerIdBit))
          error($sformatf("write at %08h with AWID %0d", awaddr_i, awid_i));
        aw_peer.push_back(1);
        peer_stores++;
      end else if (awvalid_i && is_peer(awid_i)) begin
      end else if (awvalid_i && !aw_waiting) begin
        aw_waiting = 1;
        if (aw_count > b_count)
          error($sformatf(
                "store to %08h issued before the write response of the previous store", awaddr_i));
        else if (b_count != 0 && last_response == cycle) same_cycle_issues++;
      end
      if (awvalid_i && awready_i && !is_peer(awid_i)) begin
        bus_access_t access;
        if (CORES > 1) aw_peer.push_back(0);
        access.addr  = awaddr_i;
        access.size  = awsize_i;
        access.prot  = awprot_i;
        access.cache = awcache_i;
        aw_waiting   = 0;
        aw_count++;
        if (awid_i != StoreId) error($sformatf("write at %08h with AWID %0d", awaddr_i, awid_i));
        if (awlen_i != 8'd0) error($sformatf("store at %08h: AWLEN %0d", awaddr_i, awlen_i));
        seen_aw.push_back(access);
      end
      if (wvalid_i && wready_i) begin
        bus_access_t beat;
        beat.data = wdata_i;
        beat.strb = wstrb_i;
        if (!wlast_i) error("W beat of a posted store without WLAST");
        if (CORES > 1) unowned_w.push_back(beat);
        else seen_w.push_back(beat);
      end
      // W beats follow the order of the write addresses of both cores
      while (unowned_w.size() != 0 && aw_peer.size() != 0) begin
        bus_access_t beat;
        beat = unowned_w.pop_front();
        if (!aw_peer.pop_front()) seen_w.push_back(beat);
      end
      settle();
    end
  end

  // rst_ni drops every transaction in flight. Buffered stores are lost, and a store whose
  // address and data reached the device before the reset has landed there, so the model takes
  // the device's words and FIFO state for every store and load that was cut off.
  function automatic void bus_reset();
    if (stores.size() == 0 && log.loads.size() == 0 && seen_aw.size() == 0 &&
        seen_w.size() == 0 && seen_stores.size() == 0)
      return;
    foreach (stores[i]) begin
      logic [31:0] addr;
      addr = stores[i].access.addr;
      if (i < int'(issued_stores) + seen_stores.size()) landed_stores++;
      else lost_stores++;
      model_dev.words[int'(addr>>1)] = bus_dev.dev.peek_word(addr);
      if (stores[i].access.wide) model_dev.words[int'(addr>>1)+1] = bus_dev.dev.peek_word(addr + 2);
    end
    model_dev.copy_state(bus_dev.dev);
    stores.delete();
    log.loads.delete();
    log.claimed.delete();
    log.depth = 0;
    log.armed = 0;
    log.replay_taken = 0;
    log.dropped_pops = '{0, 0};
    log.dropped_results = 0;
    bus_dev.elements.delete();
    bus_dev.last_fifo.delete();
    read_peer.delete();
    aw_peer.delete();
    unowned_w.delete();
    seen_aw.delete();
    seen_w.delete();
    seen_stores.delete();
    answers.delete();
    answer_cycles.delete();
    issued_stores = 0;
    aw_count = 0;
    b_count = 0;
    ar_waiting = 0;
    aw_waiting = 0;
    load_answered = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // RETIREMENT
  // ---------------------------------------------------------------------------
  // Called for every retired packet after the model's step; returns the differences
  function automatic string retired(hii_iss_rec rec);
    string diffs;
    diffs = "";
    foreach (model.ext_loads[n]) diffs = {diffs, check_load(model.ext_loads[n])};
    foreach (model.ext_stores[n]) begin
      store_t entry;
      entry.access  = model.ext_stores[n];
      entry.retired = cycle;
      stores.push_back(entry);
    end
    settle();
    if (stores.size() > most_buffered) most_buffered = stores.size();
    if (stores.size() > BufferStores)
      error($sformatf(
            "%0d retired stores wait for their write response, the buffer holds %0d",
            stores.size(),
            BufferStores
            ));
    if (rec.entry) log.entry();
    else log.retired(rec.fault == FaultNone);
    if (!rec.entry && rec.fault == FaultNone && model.pbyte(rec.pc) [6:0] == 7'h02) log.reti();
    if (reset_armed && !rec.entry && rec.fault == FaultNone && rec.pc == reset_pc) begin
      reset_armed = 0;
      fork
        begin
          repeat (reset_delay) @(negedge clk_i);
          $display("xmem: rst_ni with %0d posted stores unanswered", stores.size());
          tb_top.core_reset(4);
        end
      join_none
    end
    return diffs;
  endfunction

  // The read the model paired with a FIFO load, else the oldest read at the load's AXI address
  // (a kept one of the current level first) is the load's. Every store that retired before it
  // must have had its write response before the load's ARVALID.
  function automatic string check_load(ext_access_t expected);
    int index;
    bus_load_t seen;
    string where;
    index = -1;
    foreach (log.claimed[i]) begin
      if (log.claimed[i].addr == expected.addr) begin
        index = i;
        break;
      end
    end
    where = $sformatf(" load at AXI %08h", expected.addr);
    if (index >= 0) begin
      seen = log.claimed[index];
      log.claimed.delete(index);
    end else if (!log.take(expected.addr, seen)) begin
      return {where, " never reached the bus;"};
    end
    loads_checked++;
    if (seen.size !== (expected.wide ? 3'd2 : 3'd1))
      return $sformatf("%s: ARSIZE %0d;", where, seen.size);
    if (seen.cache !== DataCache) return $sformatf("%s: ARCACHE %04b;", where, seen.cache);
    if (seen.prot[0] !== !expected.user || seen.prot[2] !== 1'b0)
      return $sformatf("%s: ARPROT %03b;", where, seen.prot);
    // A store that retired within two cycles after ARVALID was still in X or W; one that
    // retired later belongs to a handler that ran while the load's packet was flushed
    foreach (stores[i])
    if (stores[i].retired <= seen.valid_cycle + 2)
      return $sformatf(
          "%s: ARVALID in cycle %0d before the write response of the older store to %08h;",
          where,
          seen.valid_cycle,
          stores[i].access.addr
      );
    foreach (answered_stores[i]) begin
      if (answered_stores[i].retired > seen.valid_cycle + 2) continue;
      if (answered_stores[i].response > seen.valid_cycle)
        return $sformatf(
            "%s: ARVALID in cycle %0d, the older store to %08h answered in cycle %0d;",
            where,
            seen.valid_cycle,
            answered_stores[i].access.addr,
            answered_stores[i].response
        );
      if (answered_stores[i].response == seen.valid_cycle) same_cycle_issues++;
    end
    return "";
  endfunction

  // ---------------------------------------------------------------------------
  // END OF RUN
  // ---------------------------------------------------------------------------
  task automatic drain();
    longint unsigned start;
    start = cycle;
    while (stores.size() != 0 && cycle - start < DrainLimit) @(negedge clk_i);
    repeat (4) @(negedge clk_i);
  endtask

  function automatic string verdict();
    if (stores.size() != 0)
      error($sformatf(
            "%0d posted stores never answered, the first to %08h",
            stores.size(),
            stores[0].access.addr
            ));
    if (log.loads.size() != 0)
      error($sformatf(
            "%0d loads reached the bus that no retired packet made, the first at %08h",
            log.loads.size(),
            log.loads[0].addr
            ));
    if (answers.size() != 0)
      error($sformatf("%0d write responses with no posted store", answers.size()));
    if (seen_stores.size() != 0)
      error($sformatf(
            "%0d stores reached the bus that no retired packet made, the first at %08h",
            seen_stores.size(),
            seen_stores[0].addr
            ));
    for (int f = 0; f < 2; f++)
    if (bus_dev.dev.pops[f] != model_dev.pops[f] + log.dropped_pops[f])
      error($sformatf(
            "FIFO %s popped %0d times, the program's loads %0d and dropped kept reads %0d",
            f != 0 ? "B" : "A",
            bus_dev.dev.pops[f],
            model_dev.pops[f],
            log.dropped_pops[f]
            ));
    if (bus_dev.dev.result_reads != model_dev.result_reads + log.dropped_results)
      error($sformatf(
            "RESULT read %0d times, the program's loads %0d and dropped kept reads %0d",
            bus_dev.dev.result_reads,
            model_dev.result_reads,
            log.dropped_results
            ));
    if (loads_checked + stores_checked != 0 || lost_stores + landed_stores != 0)
      $display(
          "xmem: %0d loads and %0d stores checked, %0d store error responses, %s",
          loads_checked,
          stores_checked,
          store_errors,
          $sformatf(
              "%0d issued in a write response cycle, %0d buffered at most, %0d kept loads (%0d %s",
              same_cycle_issues,
              most_buffered,
              log.kept_count,
              log.dropped_count,
              $sformatf(
                  "dropped), %0d stores lost at reset, %0d landed", lost_stores, landed_stores
              )
          )
      );
    if (model_dev.fifo_dev != null) begin
      string why;
      why = bus_dev.dev.fifo_dev.verdict(model_dev.fifo_dev);
      if (why != "") error(why);
    end
    if (log.kept_count < kept_min)
      error($sformatf(
            "%0d loads were flushed by an entry after their read, the program needs %0d",
            log.kept_count,
            kept_min
            ));
    if (peer_dev != null) begin
      for (int f = 0; f < 2; f++)
      if (peer_dev.elements[f].size() != 0)
        error($sformatf("core 1 read %0d elements of FIFO %s on the bus that no retired load took",
                        peer_dev.elements[f].size(), f != 0 ? "B" : "A"));
      if (peer_dev.missing != 0)
        error($sformatf("core 1 retired %0d FIFO loads that made no read on the bus",
                        peer_dev.missing));
      $display("xmem: core 1 made %0d loads and %0d stores on the bus (not compared beat by beat)",
               peer_loads, peer_stores);
    end
    if (errors != 0) return {"external window: ", first_error};
    return "";
  endfunction

endmodule
