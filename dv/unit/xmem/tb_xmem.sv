// External data unit test: core-like R and W drivers against the AXI master and memory model.
module tb_xmem;

  import hii_pkg::*;
  import hii_axi_pkg::*;

  // ---------------------------------------------------------------------------
  // DUT, MASTER AND MEMORY
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  localparam int unsigned LevelWidth = $clog2(KeptLevels);
  localparam int unsigned FreeWidth = $clog2(WriteBufferEntries + 1);

  mmr_req_t mmr_req = '0;
  mmr_rsp_t mmr_rsp;
  xst_req_t [1:0] st_req = '0;
  logic [FreeWidth-1:0] st_free;
  logic idle;
  xld_req_t ld_req = '0;
  xld_rsp_t ld_rsp;
  logic ld_keep = 1'b0;
  logic [LevelWidth-1:0] ld_keep_level = '0;
  xld_commit_t ld_commit = '0;
  axi_load_req_t load_req;
  logic load_ready;
  axi_load_rsp_t load_rsp;
  axi_store_req_t store_req;
  logic store_ready;
  axi_store_rsp_t store_rsp;
  err_event_t store_err;
  err_event_t err_event;
  logic page_bad;
  err_event_t cfg_event;
  axi_refill_req_t refill_req;
  logic refill_ready;
  axi_refill_rsp_t refill_rsp;

  axi_id_t awid, bid, arid, rid;
  axi_addr_t awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  logic awvalid, awready, wlast, wvalid, wready, bvalid, bready;
  logic arvalid, arready, rlast, rvalid, rready;
  axi_data_t wdata, rdata;
  axi_strb_t wstrb;

  hii_xmem u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .mmr_req_i      (mmr_req),
      .mmr_rsp_o      (mmr_rsp),
      .st_req_i       (st_req),
      .st_free_o      (st_free),
      .idle_o         (idle),
      .ld_req_i       (ld_req),
      .ld_rsp_o       (ld_rsp),
      .ld_keep_i      (ld_keep),
      .ld_keep_level_i(ld_keep_level),
      .ld_commit_i    (ld_commit),
      .load_req_o     (load_req),
      .load_ready_i   (load_ready),
      .load_rsp_i     (load_rsp),
      .store_req_o    (store_req),
      .store_ready_i  (store_ready),
      .store_rsp_i    (store_rsp),
      .store_err_i    (store_err),
      .err_event_o    (err_event),
      .page_bad_o     (page_bad),
      .cfg_event_o    (cfg_event)
  );

  // XPAGE with bad parity: a load that would go to the bus is refused
  bit page_ref_bad = 1'b0;
  bit lp_refused = 1'b0;
  int unsigned refused_loads = 0;

  // XPAGE parity events
  int unsigned cfg_events = 0;
  logic [23:0] cfg_event_addr;

  always @(posedge clk) begin
    if (rst_n && cfg_event.valid) begin
      cfg_events <= cfg_events + 1;
      cfg_event_addr <= cfg_event.addr;
      if (cfg_event.array != ArrXpage || cfg_event.kind != ErrParity) begin
        check(1'b0, "XPAGE event source or kind");
      end
    end
  end

  hii_axi_master u_master (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .refill_req_i   (refill_req),
      .refill_ready_o (refill_ready),
      .refill_rsp_o   (refill_rsp),
      .load_req_i     (load_req),
      .load_ready_o   (load_ready),
      .load_rsp_o     (load_rsp),
      .store_req_i    (store_req),
      .store_ready_o  (store_ready),
      .store_rsp_o    (store_rsp),
      .err_event_o    (store_err),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready)
  );

  // Refills take the read channel from loads, as cache misses do
  refill_source_model u_refill (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .refill_req_o  (refill_req),
      .refill_ready_i(refill_ready),
      .refill_rsp_i  (refill_rsp)
  );

  axi_mem_model #(
      .DATA_WIDTH(64)
  ) u_mem (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axi_awid_i   (awid),
      .s_axi_awaddr_i (awaddr),
      .s_axi_awlen_i  (awlen),
      .s_axi_awsize_i (awsize),
      .s_axi_awburst_i(awburst),
      .s_axi_awcache_i(awcache),
      .s_axi_awprot_i (awprot),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_wdata_i  (wdata),
      .s_axi_wstrb_i  (wstrb),
      .s_axi_wlast_i  (wlast),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wready_o (wready),
      .s_axi_bid_o    (bid),
      .s_axi_bresp_o  (bresp),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (bready),
      .s_axi_arid_i   (arid),
      .s_axi_araddr_i (araddr),
      .s_axi_arlen_i  (arlen),
      .s_axi_arsize_i (arsize),
      .s_axi_arburst_i(arburst),
      .s_axi_arcache_i(arcache),
      .s_axi_arprot_i (arprot),
      .s_axi_arvalid_i(arvalid),
      .s_axi_arready_o(arready),
      .s_axi_rid_o    (rid),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp),
      .s_axi_rlast_o  (rlast),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (rready)
  );

  // ---------------------------------------------------------------------------
  // RESULTS
  // ---------------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned case_errors = 0;
  string test_name = "";
  longint cycle = 0;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      case_errors++;
      if (failed <= 40) $display("FAIL [%s] cycle %0d: %s", test_name, cycle, message);
    end
  endfunction

  // Own generator, reseeded for every case of the seed list
  longint unsigned rng_state = 64'h1234_5678_9ABC_DEF1;

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    if (high <= low) return low;
    return low + 32'(rng_state % (64'(high - low) + 64'd1));
  endfunction

  function automatic bit chance(int unsigned pct);
    return rand_range(0, 99) < pct;
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE FROM THE SPECIFICATION
  // ---------------------------------------------------------------------------
  // AXI byte address 0x4000_0000 + 2 x (XPAGE x 0x4000 + offset), a pair on its even word
  function automatic axi_addr_t window_byte(word_t page, daddr_t addr, logic wide);
    logic [13:0] offset;
    offset = addr[13:0];
    if (wide) offset[0] = 1'b0;
    return 32'h4000_0000 + 2 * (32'(page) * 32'h4000 + 32'(offset));
  endfunction

  // Error ranges of the memory, mirrored here
  typedef struct {
    axi_addr_t  first;
    axi_addr_t  last;
    logic [1:0] resp;
  } range_t;

  range_t error_ranges[$];

  function automatic void add_error(axi_addr_t first, axi_addr_t last, logic [1:0] resp);
    error_ranges.push_back('{first: first, last: last, resp: resp});
    u_mem.add_error_range(first, last, resp);
  endfunction

  function automatic bit bus_error(axi_addr_t addr, int unsigned bytes);
    foreach (error_ranges[index]) begin
      if (addr <= error_ranges[index].last && addr + bytes - 1 >= error_ranges[index].first) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Memory contents as the stores leave them
  logic [7:0] shadow[axi_addr_t];

  function automatic logic [7:0] mem_byte(axi_addr_t addr);
    if (shadow.exists(addr)) return shadow[addr];
    return u_mem.initial_byte(addr);
  endfunction

  function automatic logic [31:0] mem_read(axi_addr_t addr, logic wide);
    if (wide) return {mem_byte(addr + 3), mem_byte(addr + 2), mem_byte(addr + 1), mem_byte(addr)};
    return {16'h0000, mem_byte(addr + 1), mem_byte(addr)};
  endfunction

  typedef struct {
    axi_addr_t   addr;
    logic        wide;
    logic [31:0] data;
    logic        user;
  } store_t;

  store_t posted[$];  // posted, not yet on AW
  store_t on_bus;
  bit on_bus_active = 1'b0;
  bit on_bus_aw = 1'b0;
  bit on_bus_w = 1'b0;
  bit on_bus_applied = 1'b0;
  int unsigned posted_total = 0;
  int unsigned answered_total = 0;  // write responses
  word_t page_ref = '0;

  typedef struct {
    bit          valid;
    logic [3:0]  depth;
    pc_t         pc;
    word_t       page;
    daddr_t      addr;
    logic        wide;
    logic [31:0] data;
    logic        err;
    logic [23:0] event_addr;
  } kept_t;

  kept_t kept_ref[KeptLevels];

  // Entry depth as the core would count it: an entry commits after each keep, and a reti
  // returns to the depth of the newest flushed packet, whose replay may or may not follow
  logic [3:0] depth_ref = '0;
  bit arm_ref = 1'b0;
  logic [3:0] arm_depth_ref = '0;

  typedef struct {
    longint      due;
    logic [23:0] addr;
  } event_t;

  event_t load_events[$];
  event_t store_events[$];

  // ---------------------------------------------------------------------------
  // CORE-LIKE DRIVER
  // ---------------------------------------------------------------------------
  // A load packet holds up to two external reads. It waits until the unit is idle and no
  // store is being posted, then holds each request until its answer, as R does.
  bit drive = 1'b0;
  int unsigned p_load = 20;
  int unsigned p_store = 30;
  int unsigned p_keep = 3;
  int unsigned p_replay = 50;
  int unsigned p_mmr = 3;
  bit handler_region = 1'b0;  // a flushed load may still read the bus

  localparam daddr_t HandlerBase = 16'hFF00;

  typedef struct {
    pc_t    pc;
    int     count;
    daddr_t addr[2];
    logic   wide[2];
    logic   user;
  } load_packet_t;

  load_packet_t replay[$];  // flushed packets, the newest last
  int unsigned replay_level[$];  // their entries' levels, each above the one before
  bit entry_due = 1'b0;  // the entry of the last keep has yet to commit
  bit replay_due = 1'b0;  // a reti returned to the newest flushed packet
  load_packet_t returned;
  int unsigned p_return = 20;
  int unsigned p_commit = 10;
  int unsigned dropped = 0;
  bit lp_active = 1'b0;
  bit lp_requesting = 1'b0;  // the driven request belongs to the active packet
  load_packet_t lp;
  int lp_index = 0;
  bit lp_accepted = 1'b0;
  bit lp_expect_hit = 1'b0;
  logic [31:0] lp_data;
  logic lp_err;
  logic [23:0] lp_event_addr;
  int unsigned lp_posted_before = 0;
  int unsigned ar_count = 0;
  int unsigned ar_at_accept = 0;
  bit ar_expected = 1'b0;
  int unsigned load_reads_open = 0;
  bit load_waiting = 1'b0;  // the master left the load request of the last cycle waiting
  axi_load_req_t load_waited;
  int unsigned hold_length = 0;
  int unsigned refills_ahead = 0;
  axi_addr_t ar_addr;
  logic ar_wide;
  logic ar_user;

  // statistics
  int unsigned loads_done = 0;
  int unsigned kept_hits = 0;
  int unsigned keeps = 0;
  int unsigned load_errors = 0;
  int unsigned store_errors = 0;
  int unsigned stores_done = 0;
  int unsigned dual_posts = 0;
  int unsigned full_cycles = 0;
  int unsigned held_loads = 0;  // load requests the master did not take at once
  int unsigned held_cycles = 0;
  int unsigned longest_hold = 0;
  int unsigned refill_reads = 0;

  daddr_t addr_pool[$];

  function automatic daddr_t pick_addr();
    return addr_pool[rand_range(0, addr_pool.size()-1)];
  endfunction

  function automatic load_packet_t new_packet();
    load_packet_t packet;
    packet.pc = pc_t'(rand_range(0, 7) * 4);
    packet.count = chance(25) ? 2 : 1;
    packet.user = 1'(rand_range(0, 1));
    for (int index = 0; index < 2; index++) begin
      packet.addr[index] = pick_addr();
      packet.wide[index] = 1'(rand_range(0, 1));
    end
    return packet;
  endfunction

  function automatic xld_req_t load_of(load_packet_t packet, int index);
    xld_req_t req;
    req.valid = 1'b1;
    req.pc = packet.pc;
    req.addr = packet.addr[index];
    req.wide = packet.wide[index];
    req.user = packet.user;
    return req;
  endfunction

  function automatic xst_req_t random_store();
    xst_req_t req;
    req.valid = 1'b1;
    req.addr  = handler_region ? HandlerBase + daddr_t'(rand_range(0, 15)) : pick_addr();
    req.wide  = 1'(rand_range(0, 1));
    req.data  = rand_range(0, 32'hFFFF_FFFF);
    req.user  = 1'(rand_range(0, 1));
    return req;
  endfunction

  // Only the armed entry of the present depth can match
  function automatic int kept_match(xld_req_t req);
    int level;
    level = -1;
    if (!arm_ref || arm_depth_ref != depth_ref || page_ref_bad) return level;
    for (int index = 0; index < KeptLevels; index++) begin
      if (kept_ref[index].valid && kept_ref[index].depth == depth_ref &&
          kept_ref[index].pc == req.pc && kept_ref[index].page == page_ref &&
          kept_ref[index].addr[13:0] == req.addr[13:0] && kept_ref[index].wide == req.wide) begin
        level = index;
      end
    end
    return level;
  endfunction

  // The first packet of the armed depth to commit ends every entry of that depth
  function automatic void replay_end();
    if (!arm_ref || arm_depth_ref != depth_ref) return;
    foreach (kept_ref[index]) begin
      if (kept_ref[index].valid && kept_ref[index].depth == depth_ref) begin
        kept_ref[index].valid = 1'b0;
        dropped++;
      end
    end
    arm_ref = 1'b0;
  endfunction

  function automatic void clear_reference();
    posted.delete();
    on_bus_active = 1'b0;
    on_bus_aw = 1'b0;
    on_bus_w = 1'b0;
    on_bus_applied = 1'b0;
    page_ref = '0;
    foreach (kept_ref[index]) kept_ref[index].valid = 1'b0;
    depth_ref = '0;
    arm_ref = 1'b0;
    entry_due = 1'b0;
    replay_due = 1'b0;
    load_events.delete();
    store_events.delete();
    replay.delete();
    replay_level.delete();
    lp_active = 1'b0;
    lp_requesting = 1'b0;
    lp_accepted = 1'b0;
    ar_expected = 1'b0;
    load_reads_open = 0;
    load_waiting = 1'b0;
    handler_region = 1'b0;
    posted_total = 0;
    answered_total = 0;
  endfunction

  always @(negedge rst_n) clear_reference();

  // inputs of the first cycle after a reset
  xst_req_t [1:0] first_stores = '0;
  xld_req_t first_load = '0;

  // ---------------------------------------------------------------------------
  // OBSERVE AND DRIVE
  // ---------------------------------------------------------------------------
  // Every check reads the values of the cycle that ends at this edge; the drive
  // sets the next cycle's inputs.
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      observe_bus();
      observe_unit();
      drive_next();
    end else begin
      st_req <= first_stores;
      ld_req <= first_load;
      ld_keep <= 1'b0;
      ld_commit <= '0;
      mmr_req <= '0;
    end
  end

  function automatic void observe_bus();
    // stores: one on the bus at a time, each after the previous one's response
    if (awvalid || wvalid) begin
      check(!(on_bus_aw && on_bus_w), "store issued before the previous write response");
    end
    // AW and W of one store handshake in either order
    if ((awvalid && awready || wvalid && wready) && !on_bus_active) begin
      check(posted.size() != 0, "store on the bus that was never posted");
      if (posted.size() != 0) begin
        on_bus = posted.pop_front();
        on_bus_active = 1'b1;
        on_bus_applied = 1'b0;
      end
    end
    if (awvalid && awready) begin
      check(!on_bus_aw, "second address of one store");
      on_bus_aw = 1'b1;
      check(awaddr == on_bus.addr, $sformatf("store address %h, expected %h", awaddr, on_bus.addr));
      check(
          awsize == (on_bus.wide ? 3'd2 : 3'd1) && awlen == 0 && awburst == 2'b01 &&
                awcache == 4'b0000 && awid == IdStore && awprot == {2'b00, !on_bus.user},
          "store attributes");
    end
    if (wvalid && wready) begin
      axi_strb_t strb;
      logic [63:0] lanes;
      check(!on_bus_w, "second data beat of one store");
      on_bus_w = 1'b1;
      if (on_bus.wide) begin
        strb  = on_bus.addr[2] ? 8'hF0 : 8'h0F;
        lanes = {2{on_bus.data}};
      end else begin
        strb  = 8'h03 << (2 * on_bus.addr[2:1]);
        lanes = {4{on_bus.data[15:0]}};
      end
      check(wstrb == strb, $sformatf("store strobes %h, expected %h", wstrb, strb));
      for (int lane = 0; lane < 8; lane++) begin
        if (strb[lane]) begin
          check(wdata[8*lane+:8] == lanes[8*lane+:8], "store data");
        end
      end
    end
    if (on_bus_aw && on_bus_w && !on_bus_applied) begin
      on_bus_applied = 1'b1;
      if (!bus_error(on_bus.addr, on_bus.wide ? 4 : 2)) begin
        for (int index = 0; index < (on_bus.wide ? 4 : 2); index++) begin
          shadow[on_bus.addr+index] = on_bus.data[8*index+:8];
        end
      end
    end
    if (bvalid && bready) begin
      bit error;
      check(bid == IdStore && on_bus_aw && on_bus_w, "write response without a store");
      error = bus_error(on_bus.addr, on_bus.wide ? 4 : 2);
      check(bresp[1] == error, "store response code");
      if (bresp[1]) begin
        store_events.push_back('{due: cycle + 3, addr: on_bus.addr[24:1]});
        store_errors++;
      end
      on_bus_aw = 1'b0;
      on_bus_w = 1'b0;
      on_bus_active = 1'b0;
      answered_total++;
      stores_done++;
    end

    // loads: only the expected one, after every older store's response
    if (arvalid && arready && arid == IdRefill) begin
      refill_reads++;
    end else if (arvalid && arready) begin
      check(arid == IdLoad, "read with another ID");
      check(ar_expected, "load on the bus that the driver did not expect there");
      check(araddr == ar_addr, $sformatf("load address %h, expected %h", araddr, ar_addr));
      check(
          arsize == (ar_wide ? 3'd2 : 3'd1) && arlen == 0 && arburst == 2'b01 &&
                arcache == 4'b0000 && arprot == {2'b00, !ar_user},
          "load attributes");
      check(answered_total >= lp_posted_before, "load overtook a buffered store");
      ar_expected = 1'b0;
      ar_count++;
      load_reads_open++;
      check(load_reads_open == 1, "second load on the bus");
    end
    if (rvalid && rready && rid == IdLoad) begin
      handler_region = 1'b0;
      if (rlast && load_reads_open != 0) load_reads_open--;
    end

    if (awvalid || wvalid || arvalid) begin
      check(!$isunknown({awaddr, araddr}), "unknown address with valid");
    end
  endfunction

  function automatic void observe_unit();
    xld_req_t req;
    // register block
    if (mmr_req.valid && !mmr_req.write) begin
      check(mmr_rsp.rdata == (mmr_req.addr == MmrXmemBase ? page_ref : '0) && !mmr_rsp.error,
            $sformatf("read of %h gave %h", mmr_req.addr, mmr_rsp.rdata));
    end

    // stores posted in this cycle take the page before a write of this cycle
    for (int port = 0; port < 2; port++) begin
      if (st_req[port].valid) begin
        posted.push_back('{addr: window_byte(page_ref, st_req[port].addr, st_req[port].wide),
                         wide: st_req[port].wide, data: st_req[port].data,
                         user: st_req[port].user});
        posted_total++;
      end
    end
    if (st_req[0].valid && st_req[1].valid) dual_posts++;
    if (mmr_req.valid && mmr_req.write && mmr_req.addr == MmrXmemBase) begin
      page_ref = mmr_req.wdata & 16'h7FFF;  // bit 15 is not kept
      page_ref_bad = 1'b0;
    end
    // a write response reaches the count up to two cycles after its handshake
    begin
      int unsigned occupied;
      int unsigned counted;
      occupied = posted_total - 32'(st_req[0].valid) - 32'(st_req[1].valid) - answered_total;
      counted  = WriteBufferEntries - 32'(st_free);
      check(counted == occupied || counted == occupied + 1 && answered_total != 0, $sformatf(
            "free count %0d with %0d stores unanswered", st_free, occupied));
      check(idle == (st_free == FreeWidth'(WriteBufferEntries)), "idle and free count disagree");
    end
    if (st_free == 0) full_cycles++;

    // A load that the master does not take stays on its port unchanged, and waits behind at
    // most one refill, because refill and load addresses alternate when both wait
    if (load_waiting) begin
      check(load_req == load_waited, $sformatf(
            "load request %p dropped or changed while the master was not ready, now %p",
            load_waited,
            load_req
            ));
    end
    if (load_req.valid && !load_ready) begin
      if (!load_waiting) begin
        held_loads++;
        refills_ahead = 0;
        hold_length   = 0;
      end
      hold_length++;
      held_cycles++;
      if (hold_length > longest_hold) longest_hold = hold_length;
      if (refill_req.valid && refill_ready) refills_ahead++;
      check(refills_ahead <= 1, "a waiting load let a second refill go first");
    end
    load_waiting = load_req.valid && !load_ready;
    load_waited = load_req;

    // load acceptance: a matching kept entry answers, anything else reads the bus
    req = ld_req;
    if (req.valid && u_dut.ld_accept) begin
      int level;
      check(!lp_accepted, "second acceptance of one load");
      lp_accepted = 1'b1;
      ar_at_accept = ar_count;
      level = kept_match(req);
      lp_expect_hit = level >= 0;
      if (lp_expect_hit) begin
        lp_data = kept_ref[level].data;
        lp_err = kept_ref[level].err;
        lp_event_addr = kept_ref[level].event_addr;
        kept_ref[level].valid = 1'b0;
        lp_refused = 1'b0;
      end else if (page_ref_bad) begin
        lp_data = '0;
        lp_err = 1'b1;
        lp_refused = 1'b1;
      end else begin
        axi_addr_t addr;
        lp_refused = 1'b0;
        addr = window_byte(page_ref, req.addr, req.wide);
        lp_data = mem_read(addr, req.wide);
        lp_err = bus_error(addr, req.wide ? 4 : 2);
        lp_event_addr = addr[24:1];
        ar_expected = 1'b1;
        ar_addr = addr;
        ar_wide = req.wide;
        ar_user = req.user;
      end
    end

    if (ld_keep) begin
      // flushed: an accepted load is kept at the flushing level
      check(!ld_rsp.valid, "answer given to a flushed packet");
      if (lp_active && lp_accepted) begin
        kept_t entry;
        entry.valid = 1'b1;
        entry.depth = depth_ref;
        entry.pc = lp.pc;
        entry.page = page_ref;
        entry.addr = lp.addr[lp_index];
        entry.wide = lp.wide[lp_index];
        entry.data = lp_data;
        entry.err = lp_err;
        entry.event_addr = lp_event_addr;
        kept_ref[ld_keep_level] = entry;
        keeps++;
        if (!lp_expect_hit) handler_region = 1'b1;
      end
      replay.push_back(lp);
      replay_level.push_back(32'(ld_keep_level));
      entry_due = 1'b1;
      lp_active = 1'b0;
      lp_requesting = 1'b0;
      lp_accepted = 1'b0;
    end else if (ld_rsp.valid) begin
      check(lp_active && lp_accepted && ld_req.valid, "answer without a request");
      if (lp_active && lp_accepted) begin
        check(ld_rsp.err == lp_err, $sformatf("load error %0d, expected %0d", ld_rsp.err, lp_err));
        if (!lp_err) begin
          check(ld_rsp.data == lp_data, $sformatf(
                "load data %h, expected %h (pc %h addr %h wide %0d kept %0d)",
                ld_rsp.data,
                lp_data,
                lp.pc,
                lp.addr[lp_index],
                lp.wide[lp_index],
                lp_expect_hit
                ));
        end
        check(ar_count - ar_at_accept == (lp_expect_hit || lp_refused ? 0 : 1), $sformatf(
              "%0d bus reads for a load (kept %0d, refused %0d)",
              ar_count - ar_at_accept,
              lp_expect_hit,
              lp_refused
              ));
        check(ld_rsp.parity == lp_refused, $sformatf(
              "answer parity %0d, refused %0d", ld_rsp.parity, lp_refused));
        if (lp_refused) refused_loads++;
        if (lp_err && !lp_refused) begin
          load_events.push_back('{due: cycle + 3, addr: lp_event_addr});
          load_errors++;
        end
        if (lp_expect_hit) kept_hits++;
        loads_done++;
        lp_accepted = 1'b0;
        lp_index++;
        if (lp_err || lp_index == lp.count) begin
          lp_active = 1'b0;
          lp_requesting = 1'b0;
        end
      end
    end

    // commits, entries and retis
    if (ld_commit.packet) replay_end();
    if (ld_commit.entry) depth_ref++;
    if (ld_commit.reti) begin
      depth_ref--;
      arm_ref = 1'b1;
      arm_depth_ref = depth_ref;
    end

    // error events, each kind in order and within its bound
    if (err_event.valid) begin
      check(err_event.array == ArrAxi, "event source");
      if (err_event.kind == ErrStoreBus) begin
        check(store_events.size() != 0, "unexpected store bus event");
        if (store_events.size() != 0) begin
          event_t expected = store_events.pop_front();
          check(err_event.addr == expected.addr, "store event address");
        end
      end else begin
        check(err_event.kind == ErrLoadBus, "event kind");
        check(load_events.size() != 0, "unexpected load bus event");
        if (load_events.size() != 0) begin
          event_t expected = load_events.pop_front();
          check(err_event.addr == expected.addr, $sformatf(
                "load event address %h, expected %h", err_event.addr, expected.addr));
        end
      end
    end
    if (load_events.size() != 0) check(load_events[0].due >= cycle, "load event missing");
    if (store_events.size() != 0) check(store_events[0].due >= cycle, "store event missing");
  endfunction

  function automatic void drive_next();
    int unsigned room;
    xst_req_t [1:0] stores;
    mmr_req_t mmr;
    logic keep;
    xld_commit_t commit;
    int unsigned lowest;

    stores = '0;
    mmr = '0;
    keep = 1'b0;
    commit = '0;

    // flush of the waiting packet by an entry, which nests only above the running level
    lowest = replay_level.size() != 0 ? replay_level[$] + 1 : 0;
    if (drive && lp_active && ld_req.valid && !ld_rsp.valid && !ld_keep && lowest < KeptLevels &&
        chance(
            p_keep
        )) begin
      keep = 1'b1;
      ld_keep_level <= LevelWidth'(rand_range(lowest, KeptLevels - 1));
    end

    // the entry commits, or a reti returns to the newest flushed packet, or a packet without
    // external loads commits, each while no load packet runs
    if (drive && !lp_active && !keep && entry_due) begin
      commit.entry = 1'b1;
      entry_due = 1'b0;
    end else if (drive && !lp_active && !keep && replay.size() != 0 && chance(p_return)) begin
      commit.packet = 1'b1;
      commit.reti = 1'b1;
      returned = replay.pop_back();
      void'(replay_level.pop_back());
      replay_due = 1'b1;
    end else if (drive && !lp_active && !keep && chance(p_commit)) begin
      commit.packet = 1'b1;
      replay_due = 1'b0;
    end else if (drive && !lp_active && chance(p_load)) begin
      if (replay_due && chance(p_replay)) begin
        lp = returned;
      end else begin
        lp = new_packet();
      end
      replay_due = 1'b0;
      lp_active = 1'b1;
      lp_index = 0;
      lp_accepted = 1'b0;
    end
    ld_commit <= commit;

    // R issues only when the buffer is idle and nothing is posted in this cycle
    if (keep) begin
      ld_req <= ld_req;
    end else if (lp_requesting && !ld_rsp.valid) begin
      ld_req <= ld_req;
    end else if (lp_active && idle && !st_req[0].valid && !st_req[1].valid) begin
      if (!lp_requesting) lp_posted_before = posted_total;
      lp_requesting = 1'b1;
      ld_req <= load_of(lp, lp_index);
    end else begin
      lp_requesting = 1'b0;
      ld_req <= '0;
    end
    ld_keep <= keep;

    // W posts when no load packet waits, within the free count less this cycle's posts
    room = 32'(st_free) - 32'(st_req[0].valid) - 32'(st_req[1].valid);
    if (drive && !lp_active && chance(p_store)) begin
      int unsigned count;
      count = rand_range(1, 2);
      if (count > room) count = room;
      if (count == 2) begin
        stores[0] = random_store();
        stores[1] = random_store();
      end else if (count == 1) begin
        stores[rand_range(0, 1)] = random_store();
      end
    end
    st_req <= stores;

    // XPAGE, never while a load waits in R
    if (drive && !lp_active && chance(p_mmr)) begin
      mmr.valid = 1'b1;
      mmr.write = 1'(rand_range(0, 1));
      mmr.addr  = chance(80) ? MmrXmemBase : MmrXmemBase + daddr_t'(rand_range(1, 15));
      mmr.wdata = chance(20) ? word_t'(rand_range(0, 32'hFFFF)) : word_t'(rand_range(0, 2));
    end
    mmr_req <= mmr;
  endfunction

  // ---------------------------------------------------------------------------
  // CASES
  // ---------------------------------------------------------------------------
  int unsigned cases_passed = 0;
  int unsigned cases_failed = 0;

  task automatic begin_case(string name, longint unsigned seed);
    test_name   = $sformatf("%s seed %0d", name, seed);
    case_errors = 0;
    rng_state   = seed * 64'h9E37_79B9_7F4A_7C15 + 1;
    u_mem.set_seed(seed);
    u_refill.set_seed(seed);
    $display("cycle %0d: %s", cycle, test_name);
  endtask

  task automatic end_case();
    if (case_errors == 0) cases_passed++;
    else cases_failed++;
  endtask

  task automatic set_bus(int unsigned ready, int unsigned valid, int unsigned low,
                         int unsigned high);
    u_mem.ar_ready_pct = ready;
    u_mem.aw_ready_pct = ready;
    u_mem.w_ready_pct  = ready;
    u_mem.r_valid_pct  = valid;
    u_mem.b_valid_pct  = valid;
    u_mem.latency_min  = low;
    u_mem.latency_max  = high;
  endtask

  // Stop new traffic and let the unit drain: every store answered, no load left
  task automatic drain();
    drive = 1'b0;
    for (int wait_cycles = 0; wait_cycles < 4000; wait_cycles++) begin
      @(posedge clk);
      if (!lp_active && idle && posted.size() == 0 && !on_bus_active && !ld_req.valid &&
          !handler_region && load_events.size() == 0 && store_events.size() == 0) begin
        break;
      end
    end
    repeat (4) @(posedge clk);
    check(!lp_active && idle && posted.size() == 0 && !on_bus_active, "drained");
    check(load_events.size() == 0 && store_events.size() == 0, "every error event seen");
    check(32'(st_free) == WriteBufferEntries, "every entry free after the drain");
  endtask

  task automatic reset_unit(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Reset while stores drain: nothing leaves during reset and the buffer is dropped
  task automatic reset_mid_drain(longint unsigned seed, bit load_first);
    begin_case(
        load_first ? "reset mid-drain, load in the first cycle" :
                   "reset mid-drain, stores in the first cycle",
        seed);
    set_bus(30, 40, 8, 30);
    p_load  = 0;
    p_store = 90;
    p_mmr   = 10;
    drive   = 1'b1;
    repeat (rand_range(30, 120)) @(posedge clk);
    check(posted.size() != 0 || on_bus_active, "stores buffered before the reset");
    #2;
    rst_n = 1'b0;
    drive = 1'b0;
    repeat (3) begin
      @(posedge clk);
      check(!awvalid && !wvalid && !arvalid, "valid on the bus during reset");
    end
    // the first cycle after the release carries a load or two stores
    if (load_first) begin
      lp = new_packet();
      lp.count = 1;
      lp_active = 1'b1;
      lp_index = 0;
      lp_accepted = 1'b0;
      lp_posted_before = 0;
      lp_requesting = 1'b1;
      first_load = load_of(lp, 0);
    end else begin
      first_stores[0] = random_store();
      first_stores[1] = random_store();
    end
    @(posedge clk);
    @(negedge clk);
    check(idle && 32'(st_free) == WriteBufferEntries, "unit idle in the first cycle");
    rst_n = 1'b1;
    @(posedge clk);
    first_load   = '0;
    first_stores = '0;
    set_bus(70, 80, 1, 12);
    p_load = 20;
    p_store = 30;
    p_mmr = 3;
    u_refill.request_pct = 20;
    drive = 1'b1;
    repeat (400) @(posedge clk);
    drain();
    check(u_mem.valid_in_reset == 0, "the memory saw valid during reset");
    end_case();
  endtask

  longint unsigned seeds[] = '{1, 7, 42, 1234, 99991};

  initial begin
    for (int page = 0; page < 3; page++) begin
      for (int index = 0; index < 6; index++) begin
        addr_pool.push_back(ExtDataBase + daddr_t'(index));
      end
    end
    addr_pool.push_back(16'hC010);
    addr_pool.push_back(16'hC011);
    addr_pool.push_back(16'hC013);
    addr_pool.push_back(16'hDFFE);
    addr_pool.push_back(16'hFEFF);

    // SLVERR on words 0x10 to 0x11 of page 1, DECERR on word 0x13 of every page up to 2
    add_error(window_byte(1, 16'hC010, 1'b0), window_byte(1, 16'hC011, 1'b0) + 1, 2'b10);
    for (int page = 0; page < 3; page++) begin
      add_error(window_byte(word_t'(page), 16'hC013, 1'b0), window_byte(
                word_t'(page), 16'hC013, 1'b0) + 1, 2'b11);
    end

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    foreach (seeds[index]) begin
      begin_case("random traffic", seeds[index]);
      set_bus(70, 80, 1, 12);
      p_load = 20;
      p_store = 30;
      p_keep = 3;
      u_refill.request_pct = 10;
      drive = 1'b1;
      repeat (4000) @(posedge clk);
      drain();
      end_case();

      begin_case("backpressure, long latency, many flushes", seeds[index]);
      set_bus(25, 30, 4, 40);
      p_keep = 10;
      p_store = 60;
      u_refill.request_pct = 30;
      drive = 1'b1;
      repeat (4000) @(posedge clk);
      drain();
      p_keep = 3;
      end_case();

      // The address channel is slow, so a load often waits several cycles behind a refill
      begin_case("refills ahead of loads", seeds[index]);
      set_bus(30, 60, 1, 10);
      p_load = 40;
      p_store = 20;
      p_keep = 3;
      u_refill.request_pct = 60;
      drive = 1'b1;
      repeat (3000) @(posedge clk);
      drain();
      end_case();

      begin_case("no backpressure", seeds[index]);
      set_bus(100, 100, 0, 1);
      p_load = 30;
      p_store = 80;
      u_refill.request_pct = 0;
      drive = 1'b1;
      repeat (3000) @(posedge clk);
      drain();
      end_case();

      reset_mid_drain(seeds[index], 1'b0);
      reset_mid_drain(seeds[index], 1'b1);
    end

    test_page_parity();
    begin_test_totals();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_xmem failed");
    $finish;
  end

  // XPAGE flipped by hierarchy, as an upset would: reported once, cleared by a write
  task automatic test_page_parity();
    int unsigned count_before;
    test_name = "XPAGE parity";
    check(cfg_events == 0 && !page_bad, "no XPAGE event in the traffic cases");
    // no refill on the read channel, so that any read there would be a load
    u_refill.request_pct = 0;
    for (int wait_cycles = 0; wait_cycles < 200; wait_cycles++) begin
      if (!refill_req.valid && !u_refill.in_flight) break;
      @(negedge clk);
    end
    @(negedge clk);
    count_before = cfg_events;
    u_dut.page_q[3] = ~u_dut.page_q[3];
    @(negedge clk);
    check(page_bad, "bad XPAGE seen in the cycle after the upset");
    page_ref_bad = 1'b1;
    repeat (10) @(negedge clk);
    check(cfg_events == count_before + 1 && cfg_event_addr == 24'h008300, $sformatf(
          "%0d events at %06x after one upset", cfg_events - count_before, cfg_event_addr));

    // loads while XPAGE is bad are answered as refused without a bus read
    for (int packet = 0; packet < 4; packet++) begin
      lp = new_packet();
      lp_active = 1'b1;
      lp_index = 0;
      lp_accepted = 1'b0;
      for (int wait_cycles = 0; wait_cycles < 50 && lp_active; wait_cycles++) @(negedge clk);
      check(!lp_active, "a load packet while XPAGE is bad did not end");
    end
    check(refused_loads >= 4 && !arvalid, $sformatf(
          "%0d loads refused while XPAGE is bad, arvalid %0b", refused_loads, arvalid));
    mmr_req = '0;
    mmr_req.valid = 1'b1;
    mmr_req.write = 1'b1;
    mmr_req.addr = MmrXmemBase;
    mmr_req.wdata = 16'h0002;
    @(negedge clk);
    mmr_req = '0;
    check(!page_bad, "a write of XPAGE clears the check in its cycle");
    repeat (4) @(negedge clk);
    check(cfg_events == count_before + 1, "no event after the rewrite");
  endtask

  task automatic begin_test_totals();
    test_name = "totals";
    $display("cases %0d passed, %0d failed", cases_passed, cases_failed);
    $display("loads %0d (kept answers %0d, keeps %0d, dropped %0d, errors %0d), %s", loads_done,
             kept_hits, keeps, dropped, load_errors, $sformatf("stores %0d (errors %0d)",
                                                               stores_done, store_errors));
    $display("cycles with two posts %0d, with a full buffer %0d", dual_posts, full_cycles);
    $display("refills %0d, loads the master held %0d for %0d cycles (longest %0d)",
             u_refill.refills_done, held_loads, held_cycles, longest_hold);
    check(loads_done > 1000 && stores_done > 2000, "traffic volume");
    check(kept_hits > 20 && keeps > 40, "kept responses exercised");
    check(load_errors > 10 && store_errors > 10, "error responses exercised");
    check(dual_posts > 100 && full_cycles > 100, "two posts per cycle and a full buffer");
    check(u_mem.protocol_errors == 0, $sformatf("%0d protocol errors", u_mem.protocol_errors));
    check(u_mem.max_writes_in_flight <= 1, "one store on the bus at a time");
    check(u_mem.max_reads_in_flight <= 2, "one refill and one load on the bus at a time");
    check(u_refill.protocol_errors == 0, $sformatf(
          "%0d refill port errors", u_refill.protocol_errors));
    check(u_refill.refills_done > 1000 && refill_reads >= u_refill.refills_done,
          "refills share the read channel");
    check(held_loads > 100 && longest_hold >= 4, "loads held by the master for several cycles");
  endtask

endmodule
