// AXI master unit test: the three random sources of every tile against the AXI memory model.
module tb_axi #(
    parameter int unsigned CORES = 1
);

  import hii_pkg::*;
  import hii_axi_pkg::*;

  // ---------------------------------------------------------------------------
  // DUT AND MEMORY
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  axi_refill_req_t [CORES-1:0] refill_req = '0;
  logic [CORES-1:0] refill_ready;
  axi_refill_rsp_t [CORES-1:0] refill_rsp;
  axi_load_req_t [CORES-1:0] load_req = '0;
  logic [CORES-1:0] load_ready;
  axi_load_rsp_t [CORES-1:0] load_rsp;
  axi_store_req_t [CORES-1:0] store_req = '0;
  logic [CORES-1:0] store_ready;
  axi_store_rsp_t [CORES-1:0] store_rsp;
  err_event_t [CORES-1:0] err_event;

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

  hii_axi_master #(
      .CORES(CORES)
  ) u_dut (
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
  // Refills, loads and stores of each tile use separate regions, so each beat's record in
  // the memory model belongs to one source.
  localparam axi_addr_t RefillBase = 32'h8010_0000;
  localparam axi_addr_t LoadBase = 32'h4000_0000;
  localparam axi_addr_t StoreBase = 32'h4004_0000;
  localparam axi_addr_t TileStride = 32'h0001_0000;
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

  txn_t refill_exp[CORES][$];
  txn_t load_exp[CORES][$];
  txn_t store_exp[CORES][$];

  bit drive = 1'b0;
  bit [CORES-1:0] drive_refill = '1;
  bit [CORES-1:0] drive_load = '1;
  bit [CORES-1:0] drive_store = '1;
  int unsigned p_refill = 40;
  int unsigned p_load = 40;
  int unsigned p_store = 40;
  int unsigned tile_pct[CORES];  // a further chance per tile, 100 leaves it out
  int unsigned refills_done[CORES];
  int unsigned loads_done[CORES];
  int unsigned stores_done[CORES];
  int unsigned refill_errors[CORES];
  int unsigned load_errors[CORES];
  int unsigned store_errors[CORES];
  int unsigned both_reads_cycles = 0;

  function automatic axi_id_t tile_id(int unsigned tile, axi_id_t source);
    return axi_id_t'(tile << 2) | source;
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic bit thin(int unsigned tile);
    return tile_pct[tile] >= 100 || chance(tile_pct[tile]);
  endfunction

  function automatic axi_refill_req_t random_refill(int unsigned tile);
    axi_refill_req_t req;
    req.valid = 1'b1;
    req.addr  = RefillBase + tile * TileStride + ($urandom_range(RegionBytes / 8 - 1) * 8);
    req.user  = 1'($urandom_range(1));
    return req;
  endfunction

  function automatic axi_load_req_t random_load(int unsigned tile);
    axi_load_req_t req;
    req.valid = 1'b1;
    req.wide = 1'($urandom_range(1));
    req.addr = LoadBase + tile * TileStride + (req.wide ? $urandom_range(RegionBytes / 4 - 1) * 4 :
                                                $urandom_range(RegionBytes / 2 - 1) * 2);
    req.user = 1'($urandom_range(1));
    return req;
  endfunction

  function automatic axi_store_req_t random_store(int unsigned tile);
    axi_store_req_t req;
    req.valid = 1'b1;
    req.wide = 1'($urandom_range(1));
    req.addr = StoreBase + tile * TileStride + (req.wide ? $urandom_range(RegionBytes / 4 - 1) * 4 :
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
      for (int tile = 0; tile < CORES; tile++) begin
        refill_exp[tile].delete();
        load_exp[tile].delete();
        store_exp[tile].delete();
      end
    end else begin
      for (int tile = 0; tile < CORES; tile++) begin
        axi_refill_req_t next_refill;
        axi_load_req_t   next_load;
        axi_store_req_t  next_store;
        next_refill = refill_req[tile];
        next_load   = load_req[tile];
        next_store  = store_req[tile];

        if (refill_req[tile].valid && refill_ready[tile]) begin
          refill_exp[tile].push_back('{addr: refill_req[tile].addr, user: refill_req[tile].user,
                                     wide: 0, data: 0, beats: 0, addr_seen: 0, data_seen: 0});
          next_refill.valid = 1'b0;
        end
        if (load_req[tile].valid && load_ready[tile]) begin
          load_exp[tile].push_back('{addr: load_req[tile].addr, user: load_req[tile].user,
                                   wide: load_req[tile].wide, data: 0, beats: 0, addr_seen: 0,
                                   data_seen: 0});
          next_load.valid = 1'b0;
        end
        if (store_req[tile].valid && store_ready[tile]) begin
          store_exp[tile].push_back('{addr: store_req[tile].addr, user: store_req[tile].user,
                                    wide: store_req[tile].wide, data: store_req[tile].data,
                                    beats: 0, addr_seen: 0, data_seen: 0});
          next_store.valid = 1'b0;
        end

        if (!next_refill.valid && drive && drive_refill[tile] && chance(p_refill) && thin(tile)) begin
          next_refill = random_refill(tile);
        end
        if (!next_load.valid && drive && drive_load[tile] && chance(p_load) && thin(tile)) begin
          next_load = random_load(tile);
        end
        if (!next_store.valid && drive && drive_store[tile] && chance(p_store) && thin(tile)) begin
          next_store = random_store(tile);
        end
        refill_req[tile] <= next_refill;
        load_req[tile]   <= next_load;
        store_req[tile]  <= next_store;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BUS MONITOR
  // ---------------------------------------------------------------------------
  function automatic logic [2:0] expected_prot(logic user, logic instruction);
    return {instruction, 1'b0, !user};
  endfunction

  // Tile of an ID, or -1 for an ID no source uses
  function automatic int id_tile(axi_id_t id, axi_id_t source);
    for (int tile = 0; tile < CORES; tile++) begin
      if (id == tile_id(tile, source)) return tile;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (arvalid && arready) begin
        int refill_tile;
        int load_tile;
        refill_tile = id_tile(arid, IdRefill);
        load_tile   = id_tile(arid, IdLoad);
        if (refill_tile >= 0) begin
          check(refill_exp[refill_tile].size() == 1 && !refill_exp[refill_tile][0].addr_seen,
                $sformatf("refill AR of tile %0d without request", refill_tile));
          if (refill_exp[refill_tile].size() != 0) begin
            check(araddr == refill_exp[refill_tile][0].addr, $sformatf(
                  "refill ARADDR %h, expected %h", araddr, refill_exp[refill_tile][0].addr));
            check(arprot == expected_prot(refill_exp[refill_tile][0].user, 1'b1), "refill ARPROT");
            refill_exp[refill_tile][0].addr_seen = 1;
          end
          check(arlen == 8'd1 && arsize == 3'd3 && arburst == 2'b10, $sformatf(
                "refill burst len %0d size %0d burst %0d", arlen, arsize, arburst));
          check(arcache == 4'b0010, "refill ARCACHE");
        end else if (load_tile >= 0) begin
          check(load_exp[load_tile].size() == 1 && !load_exp[load_tile][0].addr_seen,
                $sformatf("load AR of tile %0d without request", load_tile));
          if (load_exp[load_tile].size() != 0) begin
            check(araddr == load_exp[load_tile][0].addr, "load ARADDR");
            check(arprot == expected_prot(load_exp[load_tile][0].user, 1'b0), "load ARPROT");
            check(arsize == (load_exp[load_tile][0].wide ? 3'd2 : 3'd1), "load ARSIZE");
            load_exp[load_tile][0].addr_seen = 1;
          end
          check(arlen == 8'd0 && arburst == 2'b01 && arcache == 4'b0000, "load AR fields");
        end else begin
          check(0, $sformatf("AR with ID %0d", arid));
        end
      end

      if (awvalid && awready) begin
        int tile;
        tile = id_tile(awid, IdStore);
        check(tile >= 0, $sformatf("AW with ID %0d", awid));
        if (tile >= 0) begin
          check(store_exp[tile].size() == 1 && !store_exp[tile][0].addr_seen,
                $sformatf("AW without a store of tile %0d", tile));
          if (store_exp[tile].size() != 0) begin
            check(awaddr == store_exp[tile][0].addr, "store AWADDR");
            check(awsize == (store_exp[tile][0].wide ? 3'd2 : 3'd1), "store AWSIZE");
            check(awprot == expected_prot(store_exp[tile][0].user, 1'b0), "store AWPROT");
            store_exp[tile][0].addr_seen = 1;
          end
        end
        check(awlen == 8'd0 && awburst == 2'b01 && awcache == 4'b0000, "store AW fields");
      end

      // W carries no ID: it belongs to the tile whose AW is on the bus or was last accepted
      if (wvalid && wready) begin
        int tile;
        tile = w_owner();
        check(tile >= 0, "W without a store");
        if (tile >= 0) begin
          axi_strb_t strb;
          logic [31:0] lanes;
          txn_t store;
          store = store_exp[tile][0];
          strb = store.wide ? (store.addr[2] ? 8'hF0 : 8'h0F) : (8'h03 << (2 * store.addr[2:1]));
          lanes = store.wide ? wdata[32*store.addr[2]+:32] : 32'(wdata[16*store.addr[2:1]+:16]);
          check(wstrb == strb, $sformatf("WSTRB %h, expected %h", wstrb, strb));
          check(lanes == (store.wide ? store.data : 32'(store.data[15:0])),
                "W data on the strobed lanes");
          check(wlast, "WLAST");
          store_exp[tile][0].data_seen = 1;
        end
      end
      for (int tile = 0; tile < CORES; tile++) begin
        if (u_dut.refill_busy_q[tile] && u_dut.load_busy_q[tile]) both_reads_cycles++;
      end
    end
  end

  // The store whose data is due: one whose address was shown first, else the one on AW now
  function automatic int w_owner();
    for (int tile = 0; tile < CORES; tile++) begin
      if (store_exp[tile].size() == 1 && store_exp[tile][0].addr_seen &&
          !store_exp[tile][0].data_seen) begin
        return tile;
      end
    end
    if (awvalid) begin
      int tile;
      tile = id_tile(awid, IdStore);
      if (tile >= 0 && store_exp[tile].size() == 1 && !store_exp[tile][0].data_seen) return tile;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // FAIRNESS
  // ---------------------------------------------------------------------------
  // A tile waits for AR while one of its idle read sources has a request the master does not
  // take, and for AW from the take of its store until its AW handshake. The other tile may
  // win each channel at most once during one wait.
  int unsigned ar_wait_cycles[CORES];
  int unsigned ar_wait_grants[CORES];
  int unsigned aw_wait_cycles[CORES];
  int unsigned aw_wait_grants[CORES];
  int unsigned ar_wait_max[CORES];
  int unsigned ar_grants_max[CORES];
  int unsigned aw_wait_max[CORES];
  int unsigned aw_grants_max[CORES];
  int unsigned ar_contended = 0;  // cycles in which both tiles wait for AR
  int unsigned aw_contended = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int tile = 0; tile < CORES; tile++) begin
        ar_wait_cycles[tile] = 0;
        ar_wait_grants[tile] = 0;
        aw_wait_cycles[tile] = 0;
        aw_wait_grants[tile] = 0;
      end
    end else begin
      bit [CORES-1:0] ar_take;
      bit [CORES-1:0] ar_wait;
      bit [CORES-1:0] aw_take;
      bit [CORES-1:0] aw_wait;
      for (int tile = 0; tile < CORES; tile++) begin
        ar_take[tile] = (refill_req[tile].valid && refill_ready[tile]) ||
            (load_req[tile].valid && load_ready[tile]);
        ar_wait[tile] = !ar_take[tile] &&
            ((refill_req[tile].valid && refill_exp[tile].size() == 0) ||
             (load_req[tile].valid && load_exp[tile].size() == 0));
        aw_take[tile] = awvalid && awready && awid == tile_id(tile, IdStore);
        aw_wait[tile] = !aw_take[tile] && store_exp[tile].size() != 0 &&
            !store_exp[tile][0].addr_seen;
      end
      if (&ar_wait && CORES > 1) ar_contended++;
      if (&aw_wait && CORES > 1) aw_contended++;
      for (int tile = 0; tile < CORES; tile++) begin
        if (ar_wait[tile]) begin
          ar_wait_cycles[tile]++;
          for (int other = 0; other < CORES; other++) begin
            if (other != tile && ar_take[other]) ar_wait_grants[tile]++;
          end
          if (ar_wait_cycles[tile] > ar_wait_max[tile]) ar_wait_max[tile] = ar_wait_cycles[tile];
          if (ar_wait_grants[tile] > ar_grants_max[tile]) begin
            ar_grants_max[tile] = ar_wait_grants[tile];
          end
        end else begin
          ar_wait_cycles[tile] = 0;
          ar_wait_grants[tile] = 0;
        end
        if (aw_wait[tile]) begin
          aw_wait_cycles[tile]++;
          for (int other = 0; other < CORES; other++) begin
            if (other != tile && awvalid && awready && awid == tile_id(other, IdStore)) begin
              aw_wait_grants[tile]++;
            end
          end
          if (aw_wait_cycles[tile] > aw_wait_max[tile]) aw_wait_max[tile] = aw_wait_cycles[tile];
          if (aw_wait_grants[tile] > aw_grants_max[tile]) begin
            aw_grants_max[tile] = aw_wait_grants[tile];
          end
        end else begin
          aw_wait_cycles[tile] = 0;
          aw_wait_grants[tile] = 0;
        end
        check(ar_wait_grants[tile] <= 1, $sformatf(
              "tile %0d passed over %0d times on AR", tile, ar_wait_grants[tile]));
        check(aw_wait_grants[tile] <= 1, $sformatf(
              "tile %0d passed over %0d times on AW", tile, aw_wait_grants[tile]));
      end
    end
  end

  function automatic void clear_wait_figures();
    for (int tile = 0; tile < CORES; tile++) begin
      ar_wait_max[tile]   = 0;
      ar_grants_max[tile] = 0;
      aw_wait_max[tile]   = 0;
      aw_grants_max[tile] = 0;
    end
  endfunction

  function automatic void show_wait_figures();
    for (int tile = 0; tile < CORES; tile++) begin
      $display("tile %0d: AR wait at most %0d cycles and %0d grants of another tile, AW %0d and %0d",
               tile, ar_wait_max[tile], ar_grants_max[tile], aw_wait_max[tile],
               aw_grants_max[tile]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // RESPONSE CHECKS
  // ---------------------------------------------------------------------------
  function automatic logic [1:0] beat_response(axi_addr_t addr);
    axi_addr_t beat;
    beat = {addr[31:3], 3'b000};
    if (!u_mem.beat_resp.exists(beat)) return 2'bxx;
    return u_mem.beat_resp[beat];
  endfunction

  // Latest completed write of an ID in the memory model's log
  function automatic int last_write(axi_id_t id);
    for (int index = u_mem.write_log.size() - 1; index >= 0; index--) begin
      if (u_mem.write_log[index].id == id) return index;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int tile = 0; tile < CORES; tile++) begin
        if (refill_rsp[tile].valid) begin
          check(refill_exp[tile].size() != 0 && refill_exp[tile][0].addr_seen,
                "refill beat without request");
          if (refill_exp[tile].size() != 0) begin
            axi_addr_t beat_addr;
            logic [1:0] resp;
            beat_addr = refill_exp[tile][0].beats == 0 ? refill_exp[tile][0].addr :
                refill_exp[tile][0].addr ^ 8;
            resp = beat_response(beat_addr);
            check(refill_rsp[tile].err == (resp != 2'b00), $sformatf(
                  "refill beat at %h: err %0d, memory answered %0d",
                  beat_addr,
                  refill_rsp[tile].err,
                  resp
                  ));
            if (resp == 2'b00) begin
              check(refill_rsp[tile].data == u_mem.read_beat(beat_addr), $sformatf(
                    "refill beat %0d at %h: data %h, memory holds %h",
                    refill_exp[tile][0].beats,
                    beat_addr,
                    refill_rsp[tile].data,
                    u_mem.read_beat(
                        beat_addr
                    )
                    ));
            end else begin
              refill_errors[tile]++;
            end
            check(refill_rsp[tile].last == (refill_exp[tile][0].beats == 1), "refill RLAST");
            refill_exp[tile][0].beats++;
            if (refill_exp[tile][0].beats == 2) begin
              void'(refill_exp[tile].pop_front());
              refills_done[tile]++;
            end
          end
        end

        if (load_rsp[tile].valid) begin
          check(load_exp[tile].size() != 0 && load_exp[tile][0].addr_seen,
                "load response without request");
          if (load_exp[tile].size() != 0) begin
            logic [ 1:0] resp;
            logic [31:0] expected;
            txn_t        load;
            load = load_exp[tile][0];
            resp = beat_response(load.addr);
            expected = load.wide ? u_mem.read_word(load.addr) :
                {16'h0, u_mem.read_byte(load.addr + 1), u_mem.read_byte(load.addr)};
            check(load_rsp[tile].err == (resp != 2'b00), "load error response");
            if (resp == 2'b00) begin
              check(load_rsp[tile].data == expected, $sformatf(
                    "load %h wide %0d: data %h, expected %h",
                    load.addr,
                    load.wide,
                    load_rsp[tile].data,
                    expected
                    ));
            end else begin
              load_errors[tile]++;
            end
            void'(load_exp[tile].pop_front());
            loads_done[tile]++;
          end
        end

        check(!err_event[tile].valid || store_rsp[tile].valid,
              $sformatf("error event of tile %0d without its write response", tile));
        if (store_rsp[tile].valid) begin
          int entry;
          entry = last_write(tile_id(tile, IdStore));
          check(store_exp[tile].size() != 0 && store_exp[tile][0].addr_seen &&
                    store_exp[tile][0].data_seen, "write response without a store");
          check(entry >= 0, "write response without a write in the memory");
          if (store_exp[tile].size() != 0 && entry >= 0) begin
            logic [ 1:0] resp;
            logic [31:0] stored;
            txn_t        store;
            store = store_exp[tile][0];
            resp  = u_mem.write_log[entry].resp;
            check(u_mem.write_log[entry].addr == store.addr, "write log address");
            check(store_rsp[tile].err == (resp != 2'b00), "store error response");
            check(err_event[tile].valid == (resp != 2'b00), "store error event");
            if (err_event[tile].valid) begin
              check(err_event[tile].array == ArrAxi && err_event[tile].kind == ErrStoreBus,
                    "store event array and kind");
              check(err_event[tile].addr == store.addr[24:1], $sformatf(
                    "store event address %h, expected %h", err_event[tile].addr, store.addr[24:1]));
              store_errors[tile]++;
            end else begin
              stored = store.wide ? u_mem.read_word(store.addr) :
                  {16'h0, u_mem.read_byte(store.addr + 1), u_mem.read_byte(store.addr)};
              check(stored == (store.wide ? store.data : 32'(store.data[15:0])), $sformatf(
                    "memory at %h holds %h after the store", store.addr, stored));
            end
            void'(store_exp[tile].pop_front());
            stores_done[tile]++;
          end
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
  function automatic bit traffic_left();
    for (int tile = 0; tile < CORES; tile++) begin
      if (refill_exp[tile].size() != 0 || load_exp[tile].size() != 0 ||
          store_exp[tile].size() != 0 || refill_req[tile].valid || load_req[tile].valid ||
          store_req[tile].valid) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic drain(int unsigned limit);
    int unsigned waited;
    drive  = 1'b0;
    waited = 0;
    while (traffic_left() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, $sformatf("traffic did not drain in %0d cycles", limit));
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

  function automatic int unsigned sum(int unsigned counts[CORES]);
    int unsigned total;
    total = 0;
    for (int tile = 0; tile < CORES; tile++) total += counts[tile];
    return total;
  endfunction

  initial begin
    for (int tile = 0; tile < CORES; tile++) begin
      refills_done[tile]  = 0;
      loads_done[tile]    = 0;
      stores_done[tile]   = 0;
      refill_errors[tile] = 0;
      load_errors[tile]   = 0;
      store_errors[tile]  = 0;
    end
    clear_wait_figures();
    for (int tile = 0; tile < CORES; tile++) tile_pct[tile] = 100;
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
    clear_wait_figures();
    run(3000);
    show_wait_figures();
    for (int tile = 0; tile < CORES; tile++) begin
      check(ar_wait_max[tile] <= 1, $sformatf(
            "tile %0d waited %0d cycles for a free AR", tile, ar_wait_max[tile]));
    end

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
    for (int tile = 0; tile < CORES; tile++) begin
      axi_addr_t offset;
      offset = tile * TileStride;
      u_mem.add_error_range(RefillBase + offset + 32'h100, RefillBase + offset + 32'h1FF, 2'b10);
      u_mem.add_error_range(RefillBase + offset + 32'h2008, RefillBase + offset + 32'h200F, 2'b11);
      u_mem.add_error_range(LoadBase + offset + 32'h200, LoadBase + offset + 32'h3FF, 2'b11);
      u_mem.add_error_range(StoreBase + offset + 32'h400, StoreBase + offset + 32'h7FF, 2'b10);
    end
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

    if (CORES > 1) cluster_tests();

    begin_test("final counts");
    check(u_mem.protocol_errors == 0, $sformatf("%0d protocol errors", u_mem.protocol_errors));
    check(u_mem.valid_in_reset == 0, "valid during reset seen by the memory");
    check(u_mem.max_writes_in_flight <= CORES, $sformatf(
          "%0d writes in flight at once", u_mem.max_writes_in_flight));
    check(u_mem.max_reads_in_flight == 2 * CORES, $sformatf(
          "%0d reads in flight at most", u_mem.max_reads_in_flight));
    check(both_reads_cycles > 100, $sformatf(
          "refill and load of one tile in flight together in %0d cycles", both_reads_cycles));
    check(u_mem.interleaved_beats > 10, $sformatf(
          "%0d read beats inside a refill burst", u_mem.interleaved_beats));
    check(u_mem.reordered > 10, $sformatf("%0d responses overtook an older ID", u_mem.reordered));
    for (int tile = 0; tile < CORES; tile++) begin
      check(refill_errors[tile] > 10 && load_errors[tile] > 10 && store_errors[tile] > 10,
            $sformatf(
            "tile %0d error responses seen: refill %0d, load %0d, store %0d",
            tile,
            refill_errors[tile],
            load_errors[tile],
            store_errors[tile]
            ));
      check(refills_done[tile] > 1000 && loads_done[tile] > 1000 && stores_done[tile] > 1000,
            $sformatf("tile %0d traffic volume", tile));
    end
    if (CORES > 1) begin
      $display("cycles with both tiles waiting: AR %0d, AW %0d", ar_contended, aw_contended);
      check(ar_contended > 100 && aw_contended > 100, "both tiles contend on AR and AW");
    end
    $display("refills %0d, loads %0d, stores %0d, cycles with both reads in flight %0d",
             sum(refills_done), sum(loads_done), sum(stores_done), both_reads_cycles);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_axi failed");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // CLUSTER
  // ---------------------------------------------------------------------------
  task automatic cluster_tests();
    int unsigned loads_before;
    int unsigned stores_before;
    int unsigned last;
    last = CORES - 1;

    // Tile 1's write response is held back while tile 0 loads: tile 0's reads go on
    begin_test("loads of one tile past the other tile's unanswered store");
    set_bus(70, 80, 1, 6);
    u_mem.b_valid_pct = 0;
    drive_refill = '0;
    drive_load = '0;
    drive_store = '0;
    drive_load[0] = 1'b1;
    drive_store[last] = 1'b1;
    p_load = 60;
    p_store = 100;
    loads_before = loads_done[0];
    stores_before = stores_done[last];
    drive = 1'b1;
    repeat (1500) @(posedge clk);
    drive = 1'b0;
    check(store_exp[last].size() == 1 && stores_done[last] == stores_before,
          "tile 1's store waits for its response");
    check(loads_done[0] - loads_before > 100, $sformatf(
          "tile 0 made %0d loads while tile 1's store waited", loads_done[0] - loads_before));
    u_mem.b_valid_pct = 80;
    drain(4000);
    drive_refill = '1;
    drive_load = '1;
    drive_store = '1;

    // One tile floods every channel while the other asks now and then
    begin_test("round robin under a flooding tile");
    for (int flood = 0; flood < CORES; flood++) begin
      clear_wait_figures();
      set_bus(50, 70, 1, 10);
      for (int tile = 0; tile < CORES; tile++) tile_pct[tile] = tile == flood ? 100 : 15;
      p_refill = 100;
      p_load = 100;
      p_store = 100;
      drive = 1'b1;
      repeat (3000) @(posedge clk);
      drain(4000);
      show_wait_figures();
    end
    for (int tile = 0; tile < CORES; tile++) tile_pct[tile] = 100;
    p_refill = 40;
    p_load   = 40;
    p_store  = 40;

    begin_test("both tiles, random traffic and errors");
    clear_wait_figures();
    u_mem.error_permille = 40;
    set_bus(60, 60, 0, 20);
    run(8000);
    u_mem.error_permille = 0;
    show_wait_figures();
  endtask

endmodule
