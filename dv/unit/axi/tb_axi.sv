// AXI master unit test: three random sources against the AXI memory model.
module tb_axi;

  import hii_pkg::*;
  import hii_axi_pkg::*;

  // ---------------------------------------------------------------------------
  // DUT AND MEMORY
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  axi_refill_req_t refill_req = '0;
  logic refill_ready;
  axi_refill_rsp_t refill_rsp;
  axi_load_req_t load_req = '0;
  logic load_ready;
  axi_load_rsp_t load_rsp;
  axi_store_req_t store_req = '0;
  logic store_ready;
  axi_store_rsp_t store_rsp;
  err_event_t err_event;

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

  hii_axi_master u_dut (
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
      .err_event_o    (err_event),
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
  string test_name = "";
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL [%s] cycle %0d: %s", test_name, cycle, message);
    end
  endfunction

  task automatic begin_test(string name);
    test_name = name;
    $display("cycle %0d: %s", cycle, name);
  endtask

  // ---------------------------------------------------------------------------
  // SOURCES
  // ---------------------------------------------------------------------------
  // Refills, loads and stores use separate regions, so each beat's record in the
  // memory model belongs to one source.
  localparam axi_addr_t RefillBase = 32'h8010_0000;
  localparam axi_addr_t LoadBase = 32'h4000_0000;
  localparam axi_addr_t StoreBase = 32'h4004_0000;
  localparam int unsigned RegionBytes = 32'h4000;

  typedef struct {
    axi_addr_t   addr;
    logic        user;
    logic        wide;
    logic [31:0] data;
    int unsigned beats;
    bit          addr_seen;
    bit          data_seen;
  } txn_t;

  txn_t refill_exp[$];
  txn_t load_exp[$];
  txn_t store_exp[$];

  bit drive = 1'b0;
  int unsigned p_refill = 40;
  int unsigned p_load = 40;
  int unsigned p_store = 40;
  int unsigned refills_done = 0;
  int unsigned loads_done = 0;
  int unsigned stores_done = 0;
  int unsigned refill_errors = 0;
  int unsigned load_errors = 0;
  int unsigned store_errors = 0;
  int unsigned both_reads_cycles = 0;

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic axi_refill_req_t random_refill();
    axi_refill_req_t req;
    req.valid = 1'b1;
    req.addr  = RefillBase + ($urandom_range(RegionBytes / 8 - 1) * 8);
    req.user  = 1'($urandom_range(1));
    return req;
  endfunction

  function automatic axi_load_req_t random_load();
    axi_load_req_t req;
    req.valid = 1'b1;
    req.wide = 1'($urandom_range(1));
    req.addr = LoadBase + (req.wide ? $urandom_range(RegionBytes / 4 - 1) * 4 :
                           $urandom_range(RegionBytes / 2 - 1) * 2);
    req.user = 1'($urandom_range(1));
    return req;
  endfunction

  function automatic axi_store_req_t random_store();
    axi_store_req_t req;
    req.valid = 1'b1;
    req.wide = 1'($urandom_range(1));
    req.addr = StoreBase + (req.wide ? $urandom_range(RegionBytes / 4 - 1) * 4 :
                            $urandom_range(RegionBytes / 2 - 1) * 2);
    req.data = $urandom();
    req.user = 1'($urandom_range(1));
    return req;
  endfunction

  // A request stays valid and unchanged until the master takes it
  always @(posedge clk) begin
    if (!rst_n) begin
      refill_req <= '0;
      load_req   <= '0;
      store_req  <= '0;
      refill_exp.delete();
      load_exp.delete();
      store_exp.delete();
    end else begin
      axi_refill_req_t next_refill;
      axi_load_req_t   next_load;
      axi_store_req_t  next_store;
      next_refill = refill_req;
      next_load   = load_req;
      next_store  = store_req;

      if (refill_req.valid && refill_ready) begin
        refill_exp.push_back('{addr: refill_req.addr, user: refill_req.user, wide: 0, data: 0,
                             beats: 0, addr_seen: 0, data_seen: 0});
        next_refill.valid = 1'b0;
      end
      if (load_req.valid && load_ready) begin
        load_exp.push_back('{addr: load_req.addr, user: load_req.user, wide: load_req.wide,
                           data: 0, beats: 0, addr_seen: 0, data_seen: 0});
        next_load.valid = 1'b0;
      end
      if (store_req.valid && store_ready) begin
        store_exp.push_back('{addr: store_req.addr, user: store_req.user, wide: store_req.wide,
                            data: store_req.data, beats: 0, addr_seen: 0, data_seen: 0});
        next_store.valid = 1'b0;
      end

      if (!next_refill.valid && drive && chance(p_refill)) next_refill = random_refill();
      if (!next_load.valid && drive && chance(p_load)) next_load = random_load();
      if (!next_store.valid && drive && chance(p_store)) next_store = random_store();
      refill_req <= next_refill;
      load_req   <= next_load;
      store_req  <= next_store;
    end
  end

  // ---------------------------------------------------------------------------
  // BUS MONITOR
  // ---------------------------------------------------------------------------
  function automatic logic [2:0] expected_prot(logic user, logic instruction);
    return {instruction, 1'b0, !user};
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (arvalid && arready) begin
        if (arid == IdRefill) begin
          check(refill_exp.size() == 1 && !refill_exp[0].addr_seen, "refill AR without request");
          if (refill_exp.size() != 0) begin
            check(araddr == refill_exp[0].addr, $sformatf(
                  "refill ARADDR %h, expected %h", araddr, refill_exp[0].addr));
            check(arprot == expected_prot(refill_exp[0].user, 1'b1), "refill ARPROT");
            refill_exp[0].addr_seen = 1;
          end
          check(arlen == 8'd1 && arsize == 3'd3 && arburst == 2'b10, $sformatf(
                "refill burst len %0d size %0d burst %0d", arlen, arsize, arburst));
          check(arcache == 4'b0010, "refill ARCACHE");
        end else if (arid == IdLoad) begin
          check(load_exp.size() == 1 && !load_exp[0].addr_seen, "load AR without request");
          if (load_exp.size() != 0) begin
            check(araddr == load_exp[0].addr, "load ARADDR");
            check(arprot == expected_prot(load_exp[0].user, 1'b0), "load ARPROT");
            check(arsize == (load_exp[0].wide ? 3'd2 : 3'd1), "load ARSIZE");
            load_exp[0].addr_seen = 1;
          end
          check(arlen == 8'd0 && arburst == 2'b01 && arcache == 4'b0000, "load AR fields");
        end else begin
          check(0, $sformatf("AR with ID %0d", arid));
        end
      end

      if (awvalid && awready) begin
        check(awid == IdStore, "store AWID");
        check(store_exp.size() == 1 && !store_exp[0].addr_seen, "AW without a store");
        if (store_exp.size() != 0) begin
          check(awaddr == store_exp[0].addr, "store AWADDR");
          check(awsize == (store_exp[0].wide ? 3'd2 : 3'd1), "store AWSIZE");
          check(awprot == expected_prot(store_exp[0].user, 1'b0), "store AWPROT");
          store_exp[0].addr_seen = 1;
        end
        check(awlen == 8'd0 && awburst == 2'b01 && awcache == 4'b0000, "store AW fields");
      end

      if (wvalid && wready) begin
        check(store_exp.size() == 1 && !store_exp[0].data_seen, "W without a store");
        if (store_exp.size() != 0) begin
          axi_strb_t strb;
          logic [31:0] lanes;
          strb = store_exp[0].wide ? (store_exp[0].addr[2] ? 8'hF0 : 8'h0F) :
              (8'h03 << (2 * store_exp[0].addr[2:1]));
          lanes = store_exp[0].wide ? wdata[32*store_exp[0].addr[2]+:32] :
              32'(wdata[16*store_exp[0].addr[2:1]+:16]);
          check(wstrb == strb, $sformatf("WSTRB %h, expected %h", wstrb, strb));
          check(lanes == (store_exp[0].wide ? store_exp[0].data : 32'(store_exp[0].data[15:0])),
                "W data on the strobed lanes");
          check(wlast, "WLAST");
          store_exp[0].data_seen = 1;
        end
      end
      if (u_dut.refill_busy_q && u_dut.load_busy_q) both_reads_cycles++;
    end
  end

  // ---------------------------------------------------------------------------
  // RESPONSE CHECKS
  // ---------------------------------------------------------------------------
  function automatic logic [1:0] beat_response(axi_addr_t addr);
    axi_addr_t beat;
    beat = {addr[31:3], 3'b000};
    if (!u_mem.beat_resp.exists(beat)) return 2'bxx;
    return u_mem.beat_resp[beat];
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (refill_rsp.valid) begin
        check(refill_exp.size() != 0 && refill_exp[0].addr_seen, "refill beat without request");
        if (refill_exp.size() != 0) begin
          axi_addr_t beat_addr;
          logic [1:0] resp;
          beat_addr = refill_exp[0].beats == 0 ? refill_exp[0].addr : refill_exp[0].addr ^ 8;
          resp = beat_response(beat_addr);
          check(refill_rsp.err == (resp != 2'b00), $sformatf(
                "refill beat at %h: err %0d, memory answered %0d", beat_addr, refill_rsp.err, resp
                ));
          if (resp == 2'b00) begin
            check(refill_rsp.data == u_mem.read_beat(beat_addr), $sformatf(
                  "refill beat %0d at %h: data %h, memory holds %h",
                  refill_exp[0].beats,
                  beat_addr,
                  refill_rsp.data,
                  u_mem.read_beat(
                      beat_addr
                  )
                  ));
          end else begin
            refill_errors++;
          end
          check(refill_rsp.last == (refill_exp[0].beats == 1), "refill RLAST");
          refill_exp[0].beats++;
          if (refill_exp[0].beats == 2) begin
            void'(refill_exp.pop_front());
            refills_done++;
          end
        end
      end

      if (load_rsp.valid) begin
        check(load_exp.size() != 0 && load_exp[0].addr_seen, "load response without request");
        if (load_exp.size() != 0) begin
          logic [ 1:0] resp;
          logic [31:0] expected;
          resp = beat_response(load_exp[0].addr);
          expected = load_exp[0].wide ? u_mem.read_word(load_exp[0].addr) :
              {16'h0, u_mem.read_byte(load_exp[0].addr + 1), u_mem.read_byte(load_exp[0].addr)};
          check(load_rsp.err == (resp != 2'b00), "load error response");
          if (resp == 2'b00) begin
            check(load_rsp.data == expected, $sformatf(
                  "load %h wide %0d: data %h, expected %h",
                  load_exp[0].addr,
                  load_exp[0].wide,
                  load_rsp.data,
                  expected
                  ));
          end else begin
            load_errors++;
          end
          void'(load_exp.pop_front());
          loads_done++;
        end
      end

      check(!err_event.valid || store_rsp.valid, "error event without a write response");
      if (store_rsp.valid) begin
        check(store_exp.size() != 0 && store_exp[0].addr_seen && store_exp[0].data_seen,
              "write response without a store");
        if (store_exp.size() != 0 && u_mem.write_log.size() != 0) begin
          logic [ 1:0] resp;
          logic [31:0] stored;
          resp = u_mem.write_log[$].resp;
          check(u_mem.write_log[$].addr == store_exp[0].addr, "write log address");
          check(store_rsp.err == (resp != 2'b00), "store error response");
          check(err_event.valid == (resp != 2'b00), "store error event");
          if (err_event.valid) begin
            check(err_event.array == ArrAxi && err_event.kind == ErrStoreBus,
                  "store event array and kind");
            check(err_event.addr == store_exp[0].addr[24:1], $sformatf(
                  "store event address %h, expected %h", err_event.addr, store_exp[0].addr[24:1]));
            store_errors++;
          end else begin
            stored = store_exp[0].wide ? u_mem.read_word(store_exp[0].addr) :
                {16'h0, u_mem.read_byte(store_exp[0].addr + 1), u_mem.read_byte(store_exp[0].addr)};
            check(stored == (store_exp[0].wide ? store_exp[0].data : 32'(store_exp[0].data[15:0])),
                  $sformatf("memory at %h holds %h after the store", store_exp[0].addr, stored));
          end
          void'(store_exp.pop_front());
          stores_done++;
        end
      end
    end
  end

  // No valid towards the bus while reset is asserted
  always @(posedge clk) begin
    if (!rst_n) begin
      check(!arvalid && !awvalid && !wvalid, "AXI valid during reset");
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic drain(int unsigned limit);
    int unsigned waited;
    drive  = 1'b0;
    waited = 0;
    while ((refill_exp.size() != 0 || load_exp.size() != 0 || store_exp.size() != 0 ||
            refill_req.valid || load_req.valid || store_req.valid) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, $sformatf(
          "traffic did not drain in %0d cycles (%0d %0d %0d left)",
          limit,
          refill_exp.size(),
          load_exp.size(),
          store_exp.size()
          ));
  endtask

  task automatic run(int unsigned cycles);
    drive = 1'b1;
    repeat (cycles) @(posedge clk);
    drain(4000);
  endtask

  task automatic set_bus(int unsigned ready_pct, int unsigned valid_pct, int unsigned lat_min,
                         int unsigned lat_max);
    u_mem.ar_ready_pct = ready_pct;
    u_mem.aw_ready_pct = ready_pct;
    u_mem.w_ready_pct  = ready_pct;
    u_mem.r_valid_pct  = valid_pct;
    u_mem.b_valid_pct  = valid_pct;
    u_mem.latency_min  = lat_min;
    u_mem.latency_max  = lat_max;
  endtask

  initial begin
    u_mem.set_seed(64'd17);
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    begin_test("random traffic");
    set_bus(70, 80, 1, 12);
    run(4000);

    begin_test("heavy backpressure and long latency");
    set_bus(20, 25, 5, 40);
    run(6000);

    begin_test("no backpressure, back-to-back beats");
    set_bus(100, 100, 0, 1);
    p_refill = 100;
    p_load   = 100;
    p_store  = 100;
    run(3000);

    begin_test("in order, no interleaving");
    u_mem.reorder = 1'b0;
    u_mem.interleave = 1'b0;
    set_bus(60, 60, 1, 8);
    p_refill = 50;
    p_load   = 50;
    p_store  = 50;
    run(3000);
    u_mem.reorder = 1'b1;
    u_mem.interleave = 1'b1;

    begin_test("error responses by range and at random");
    u_mem.add_error_range(RefillBase + 32'h100, RefillBase + 32'h1FF, 2'b10);
    u_mem.add_error_range(RefillBase + 32'h2008, RefillBase + 32'h200F, 2'b11);
    u_mem.add_error_range(LoadBase + 32'h200, LoadBase + 32'h3FF, 2'b11);
    u_mem.add_error_range(StoreBase + 32'h400, StoreBase + 32'h7FF, 2'b10);
    u_mem.error_permille = 80;
    set_bus(70, 70, 1, 10);
    run(6000);
    u_mem.clear_error_ranges();
    u_mem.error_permille = 0;

    begin_test("reset with transactions in flight");
    set_bus(50, 50, 2, 20);
    for (int round = 0; round < 12; round++) begin
      drive = 1'b1;
      repeat ($urandom_range(20, 200)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      drive = 1'b0;
      repeat ($urandom_range(1, 4)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
    end
    run(2000);

    begin_test("final counts");
    check(u_mem.protocol_errors == 0, $sformatf("%0d protocol errors", u_mem.protocol_errors));
    check(u_mem.valid_in_reset == 0, "valid during reset seen by the memory");
    check(u_mem.max_writes_in_flight <= 1, $sformatf(
          "%0d writes in flight at once", u_mem.max_writes_in_flight));
    check(u_mem.max_reads_in_flight == 2, $sformatf(
          "%0d reads in flight at most", u_mem.max_reads_in_flight));
    check(both_reads_cycles > 100, $sformatf(
          "refill and load in flight together in %0d cycles", both_reads_cycles));
    check(u_mem.interleaved_beats > 10, $sformatf(
          "%0d load beats inside a refill burst", u_mem.interleaved_beats));
    check(u_mem.reordered > 10, $sformatf("%0d responses overtook an older ID", u_mem.reordered));
    check(refill_errors > 10 && load_errors > 10 && store_errors > 10, $sformatf(
          "error responses seen: refill %0d, load %0d, store %0d",
          refill_errors,
          load_errors,
          store_errors
          ));
    $display("refills %0d, loads %0d, stores %0d, cycles with both reads in flight %0d",
             refills_done, loads_done, stores_done, both_reads_cycles);
    check(refills_done > 1000 && loads_done > 1000 && stores_done > 1000, "traffic volume");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_axi failed");
    $finish;
  end

endmodule
