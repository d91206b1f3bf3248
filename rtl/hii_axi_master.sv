// AXI4 master shared by the cache refills, external loads and write-buffer stores of the tiles.
`include "hii_assert.svh"

module hii_axi_master
  import hii_pkg::*;
  import hii_axi_pkg::*;
#(
    parameter int unsigned CORES = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // cache refill, ID {core, 0}
    input  axi_refill_req_t [CORES-1:0] refill_req_i,
    output logic            [CORES-1:0] refill_ready_o,
    output axi_refill_rsp_t [CORES-1:0] refill_rsp_o,

    // external load, ID {core, 1}
    input  axi_load_req_t [CORES-1:0] load_req_i,
    output logic          [CORES-1:0] load_ready_o,
    output axi_load_rsp_t [CORES-1:0] load_rsp_o,

    // write-buffer store, ID {core, 2}
    input  axi_store_req_t [CORES-1:0] store_req_i,
    output logic           [CORES-1:0] store_ready_o,
    output axi_store_rsp_t [CORES-1:0] store_rsp_o,

    // error response on a posted store
    output err_event_t [CORES-1:0] err_event_o,

    // AXI4 master
    output axi_id_t         m_axi_awid_o,
    output axi_addr_t       m_axi_awaddr_o,
    output logic      [7:0] m_axi_awlen_o,
    output logic      [2:0] m_axi_awsize_o,
    output logic      [1:0] m_axi_awburst_o,
    output logic      [3:0] m_axi_awcache_o,
    output logic      [2:0] m_axi_awprot_o,
    output logic            m_axi_awvalid_o,
    input  logic            m_axi_awready_i,
    output axi_data_t       m_axi_wdata_o,
    output axi_strb_t       m_axi_wstrb_o,
    output logic            m_axi_wlast_o,
    output logic            m_axi_wvalid_o,
    input  logic            m_axi_wready_i,
    input  axi_id_t         m_axi_bid_i,
    input  logic      [1:0] m_axi_bresp_i,
    input  logic            m_axi_bvalid_i,
    output logic            m_axi_bready_o,
    output axi_id_t         m_axi_arid_o,
    output axi_addr_t       m_axi_araddr_o,
    output logic      [7:0] m_axi_arlen_o,
    output logic      [2:0] m_axi_arsize_o,
    output logic      [1:0] m_axi_arburst_o,
    output logic      [3:0] m_axi_arcache_o,
    output logic      [2:0] m_axi_arprot_o,
    output logic            m_axi_arvalid_o,
    input  logic            m_axi_arready_i,
    input  axi_id_t         m_axi_rid_i,
    input  axi_data_t       m_axi_rdata_i,
    input  logic      [1:0] m_axi_rresp_i,
    input  logic            m_axi_rlast_i,
    input  logic            m_axi_rvalid_i,
    output logic            m_axi_rready_o
);

  localparam int unsigned LaneWidth = 2;  // 16-bit lane in a beat
  localparam int unsigned TileWidth = CORES > 1 ? $clog2(CORES) : 1;

  typedef logic [TileWidth-1:0] tile_t;

  typedef struct packed {
    axi_id_t    id;
    axi_addr_t  addr;
    logic [7:0] len;
    axi_size_e  size;
    axi_burst_e burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } addr_beat_t;

  typedef struct packed {
    axi_id_t   id;
    axi_data_t data;
    axi_resp_e resp;
    logic      last;
  } read_beat_t;

  typedef struct packed {
    axi_id_t   id;
    axi_resp_e resp;
  } write_resp_t;

  function automatic logic [2:0] prot(logic user, logic instruction);
    logic [2:0] bits;
    bits = '0;
    bits[ProtPrivileged] = !user;
    bits[ProtInstruction] = instruction;
    return bits;
  endfunction

  function automatic logic bus_error(axi_resp_e resp);
    return resp == RespSlverr || resp == RespDecerr;
  endfunction

  // The core number sits above the two source bits
  function automatic axi_id_t tile_id(int unsigned tile, axi_id_t source);
    return axi_id_t'(tile << 2) | source;
  endfunction

  // ---------------------------------------------------------------------------
  // RESPONSE READY
  // ---------------------------------------------------------------------------
  // Every source takes its responses at once, so R and B are always ready out of reset
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign m_axi_rready_o = ready_q;
  assign m_axi_bready_o = ready_q;

  // ---------------------------------------------------------------------------
  // READ ADDRESS
  // ---------------------------------------------------------------------------
  // One transaction per read source, so the round robin never starves either. Inside a tile
  // the refill and the load alternate, and between the tiles the AR register alternates.
  logic ar_valid_q;
  addr_beat_t ar_q;
  logic ar_free;
  logic [CORES-1:0] refill_busy_q;
  logic [CORES-1:0] load_busy_q;
  logic [CORES-1:0] load_wide_q;
  logic [CORES-1:0][LaneWidth-1:0] load_lane_q;
  logic [CORES-1:0] prefer_load_q;
  logic [CORES-1:0] refill_want;
  logic [CORES-1:0] load_want;
  logic [CORES-1:0] tile_pick_load;
  logic [CORES-1:0] ar_grant;
  logic [CORES-1:0] ar_blocked;  // the AR register goes to another tile
  logic [CORES-1:0] refill_take;
  logic [CORES-1:0] load_take;
  addr_beat_t ar_new;

  assign ar_free = !ar_valid_q || m_axi_arready_i;

  for (genvar tile = 0; tile < CORES; tile++) begin : gen_ar_tile
    assign refill_want[tile] = refill_req_i[tile].valid && !refill_busy_q[tile];
    assign load_want[tile] = load_req_i[tile].valid && !load_busy_q[tile];
    assign tile_pick_load[tile] = prefer_load_q[tile] || !refill_want[tile];

    assign load_take[tile] = ar_free && ar_grant[tile] && load_want[tile] && tile_pick_load[tile];
    assign refill_take[tile] = ar_free && ar_grant[tile] && refill_want[tile] && !load_take[tile];

    assign refill_ready_o[tile] = ar_free && !refill_busy_q[tile] && !load_take[tile] &&
        !ar_blocked[tile];
    assign load_ready_o[tile] = ar_free && !load_busy_q[tile] && tile_pick_load[tile] &&
        !ar_blocked[tile];
  end

  if (CORES == 1) begin : gen_ar_one
    assign ar_grant   = 1'b1;
    assign ar_blocked = 1'b0;
  end else begin : gen_ar_rr
    logic [CORES-1:0] tile_want;
    tile_t ar_turn_q;  // tile that wins when both want

    assign tile_want = refill_want | load_want;

    for (genvar tile = 0; tile < CORES; tile++) begin : gen_grant
      assign ar_grant[tile] = tile_want[tile] && (ar_turn_q == tile_t'(tile) || !tile_want[tile^1]);
      assign ar_blocked[tile] = ar_grant[tile^1];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ar_turn_q <= '0;
      end else if (ar_free && |tile_want) begin
        ar_turn_q <= ar_grant[0] ? tile_t'(1) : tile_t'(0);
      end
    end

    `HII_ASSERT(OneArGrant_A, !(&ar_grant), clk_i, rst_ni)
  end

  always_comb begin
    ar_new = '{
        id: IdRefill,
        addr: refill_req_i[0].addr,
        len: RefillLen,
        size: Size8,
        burst: BurstWrap,
        cache: CacheRefill,
        prot: prot(refill_req_i[0].user, 1'b1)
    };
    for (int unsigned tile = 0; tile < CORES; tile++) begin
      if (load_take[tile]) begin
        ar_new = '{
            id: tile_id(tile, IdLoad),
            addr: load_req_i[tile].addr,
            len: 8'd0,
            size: load_req_i[tile].wide ? Size4 : Size2,
            burst: BurstIncr,
            cache: CacheData,
            prot: prot(load_req_i[tile].user, 1'b0)
        };
      end else if (refill_take[tile]) begin
        ar_new = '{
            id: tile_id(tile, IdRefill),
            addr: refill_req_i[tile].addr,
            len: RefillLen,
            size: Size8,
            burst: BurstWrap,
            cache: CacheRefill,
            prot: prot(refill_req_i[tile].user, 1'b1)
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q    <= 1'b0;
      prefer_load_q <= '0;
    end else begin
      if (ar_free) begin
        ar_valid_q <= |load_take || |refill_take;
      end
      for (int unsigned tile = 0; tile < CORES; tile++) begin
        if (load_take[tile]) begin
          prefer_load_q[tile] <= 1'b0;
        end else if (refill_take[tile]) begin
          prefer_load_q[tile] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (|load_take || |refill_take) begin
      ar_q <= ar_new;
    end
    for (int unsigned tile = 0; tile < CORES; tile++) begin
      if (load_take[tile]) begin
        load_wide_q[tile] <= load_req_i[tile].wide;
        load_lane_q[tile] <= load_req_i[tile].addr[2:1];
      end
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o    = ar_q.id;
  assign m_axi_araddr_o  = ar_q.addr;
  assign m_axi_arlen_o   = ar_q.len;
  assign m_axi_arsize_o  = ar_q.size;
  assign m_axi_arburst_o = ar_q.burst;
  assign m_axi_arcache_o = ar_q.cache;
  assign m_axi_arprot_o  = ar_q.prot;

  // ---------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------
  logic r_valid_q;
  read_beat_t r_q;
  logic [CORES-1:0] r_refill;
  logic [CORES-1:0] r_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid_i && ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i) begin
      r_q <= '{
          id: m_axi_rid_i,
          data: m_axi_rdata_i,
          resp: axi_resp_e'(m_axi_rresp_i),
          last: m_axi_rlast_i
      };
    end
  end

  for (genvar tile = 0; tile < CORES; tile++) begin : gen_r_tile
    logic [31:0] load_word;

    assign r_refill[tile] = r_valid_q && r_q.id == tile_id(tile, IdRefill) && refill_busy_q[tile];
    assign r_load[tile]   = r_valid_q && r_q.id == tile_id(tile, IdLoad) && load_busy_q[tile];

    always_comb begin
      if (load_wide_q[tile]) begin
        load_word = r_q.data[32*load_lane_q[tile][1]+:32];
      end else begin
        load_word = 32'(r_q.data[16*load_lane_q[tile]+:16]);
      end
    end

    assign refill_rsp_o[tile] = '{
            valid: r_refill[tile],
            data: r_q.data,
            err: bus_error(r_q.resp),
            last: r_q.last
        };

    assign load_rsp_o[tile] = '{valid: r_load[tile], data: load_word, err: bus_error(r_q.resp)};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_busy_q <= '0;
      load_busy_q   <= '0;
    end else begin
      for (int unsigned tile = 0; tile < CORES; tile++) begin
        if (refill_take[tile]) begin
          refill_busy_q[tile] <= 1'b1;
        end else if (r_refill[tile] && r_q.last) begin
          refill_busy_q[tile] <= 1'b0;
        end
        if (load_take[tile]) begin
          load_busy_q[tile] <= 1'b1;
        end else if (r_load[tile] && r_q.last) begin
          load_busy_q[tile] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE
  // ---------------------------------------------------------------------------
  // Each tile takes a store only after its previous one has its write response, into its
  // own AW and W registers. The bus shows one tile's pair until both have their handshake.
  logic [CORES-1:0] store_busy_q;
  logic [CORES-1:0] aw_valid_q;
  logic [CORES-1:0] w_valid_q;
  addr_beat_t [CORES-1:0] aw_q;
  axi_data_t [CORES-1:0] w_data_q;
  axi_strb_t [CORES-1:0] w_strb_q;
  logic [CORES-1:0] store_take;
  logic [CORES-1:0] aw_ready;
  logic [CORES-1:0] w_ready;
  tile_t wr_sel;  // tile on the AW and W channels
  logic b_valid_q;
  write_resp_t b_q;
  logic [CORES-1:0] b_store;

  for (genvar tile = 0; tile < CORES; tile++) begin : gen_w_tile
    axi_strb_t store_strb;

    assign store_ready_o[tile] = !store_busy_q[tile];
    assign store_take[tile] = store_req_i[tile].valid && !store_busy_q[tile];
    assign aw_ready[tile] = m_axi_awready_i && wr_sel == tile_t'(tile);
    assign w_ready[tile] = m_axi_wready_i && wr_sel == tile_t'(tile);

    always_comb begin
      if (store_req_i[tile].wide) begin
        store_strb = store_req_i[tile].addr[2] ? 8'hF0 : 8'h0F;
      end else begin
        store_strb = axi_strb_t'(2'b11) << {store_req_i[tile].addr[2:1], 1'b0};
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        store_busy_q[tile] <= 1'b0;
        aw_valid_q[tile]   <= 1'b0;
        w_valid_q[tile]    <= 1'b0;
      end else begin
        if (store_take[tile]) begin
          store_busy_q[tile] <= 1'b1;
          aw_valid_q[tile]   <= 1'b1;
          w_valid_q[tile]    <= 1'b1;
        end else begin
          if (b_store[tile]) begin
            store_busy_q[tile] <= 1'b0;
          end
          if (aw_ready[tile]) begin
            aw_valid_q[tile] <= 1'b0;
          end
          if (w_ready[tile]) begin
            w_valid_q[tile] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (store_take[tile]) begin
        aw_q[tile] <= '{
            id: tile_id(tile, IdStore),
            addr: store_req_i[tile].addr,
            len: 8'd0,
            size: store_req_i[tile].wide ? Size4 : Size2,
            burst: BurstIncr,
            cache: CacheData,
            prot: prot(store_req_i[tile].user, 1'b0)
        };
        w_data_q[tile] <= store_req_i[tile].wide ? {2{store_req_i[tile].data}} :
            {4{store_req_i[tile].data[15:0]}};
        w_strb_q[tile] <= store_strb;
      end
    end
  end

  // A tile keeps the channels while its AW or W waits. Else a tile other than the last one
  // served goes first, so a waiting tile is passed over by at most one store.
  if (CORES == 1) begin : gen_w_one
    assign wr_sel = '0;
  end else begin : gen_w_rr
    logic wr_lock_q;  // the selected pair was shown and is not finished
    tile_t wr_last_q;
    logic [CORES-1:0] pending;

    assign pending = aw_valid_q | w_valid_q;

    always_comb begin
      wr_sel = wr_last_q;
      if (!wr_lock_q && pending[wr_last_q^1'b1]) begin
        wr_sel = wr_last_q ^ 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_lock_q <= 1'b0;
        wr_last_q <= '0;
      end else begin
        wr_last_q <= wr_sel;
        wr_lock_q <= (aw_valid_q[wr_sel] && !m_axi_awready_i) ||
            (w_valid_q[wr_sel] && !m_axi_wready_i);
      end
    end

    `HII_ASSERT(LockHeldPair_A, wr_lock_q |-> pending[wr_last_q], clk_i, rst_ni)
  end

  addr_beat_t aw_out;

  assign aw_out          = aw_q[wr_sel];
  assign m_axi_awvalid_o = aw_valid_q[wr_sel];
  assign m_axi_awid_o    = aw_out.id;
  assign m_axi_awaddr_o  = aw_out.addr;
  assign m_axi_awlen_o   = aw_out.len;
  assign m_axi_awsize_o  = aw_out.size;
  assign m_axi_awburst_o = aw_out.burst;
  assign m_axi_awcache_o = aw_out.cache;
  assign m_axi_awprot_o  = aw_out.prot;
  assign m_axi_wvalid_o  = w_valid_q[wr_sel];
  assign m_axi_wdata_o   = w_data_q[wr_sel];
  assign m_axi_wstrb_o   = w_strb_q[wr_sel];
  assign m_axi_wlast_o   = 1'b1;

  // WRITE RESPONSE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid_i && ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_bvalid_i) begin
      b_q <= '{id: m_axi_bid_i, resp: axi_resp_e'(m_axi_bresp_i)};
    end
  end

  // The event holds the external word address, bits 24:1 of the byte address
  for (genvar tile = 0; tile < CORES; tile++) begin : gen_b_tile
    assign b_store[tile] = b_valid_q && b_q.id == tile_id(tile, IdStore) && store_busy_q[tile];
    assign store_rsp_o[tile] = '{valid: b_store[tile], err: bus_error(b_q.resp)};

    always_comb begin
      err_event_o[tile]       = '0;
      err_event_o[tile].valid = b_store[tile] && bus_error(b_q.resp);
      err_event_o[tile].array = ArrAxi;
      err_event_o[tile].kind  = ErrStoreBus;
      err_event_o[tile].addr  = aw_q[tile].addr[24:1];
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HII_ASSERT_INIT(CoresRange_A, CORES >= 1 && CORES <= MaxCores)
  `HII_ASSERT(ArHold_A, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable(ar_q),
              clk_i, rst_ni)
  `HII_ASSERT(AwHold_A, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable(aw_out),
              clk_i, rst_ni)
  `HII_ASSERT(WHold_A, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                       ({m_axi_wdata_o, m_axi_wstrb_o}), clk_i, rst_ni)
  `HII_ASSERT(ReadExpected_A, r_valid_q |-> $onehot({r_refill, r_load}), clk_i, rst_ni)
  `HII_ASSERT(WriteExpected_A, b_valid_q |-> $onehot(b_store)
                               && (b_store & (aw_valid_q | w_valid_q)) == '0, clk_i, rst_ni)

  for (genvar tile = 0; tile < CORES; tile++) begin : gen_tile_check
    `HII_ASSERT(RefillHold_A,
                refill_req_i[tile].valid && !refill_ready_o[tile] |=> refill_req_i[tile].valid &&
                    $stable(
                    refill_req_i[tile]
                ),
                clk_i, rst_ni)
    `HII_ASSERT(LoadHold_A,
                load_req_i[tile].valid && !load_ready_o[tile] |=> load_req_i[tile].valid && $stable(
                    load_req_i[tile]
                ),
                clk_i, rst_ni)
    `HII_ASSERT(StoreHold_A,
                store_req_i[tile].valid && !store_ready_o[tile] |=>
                                 store_req_i[tile].valid && $stable(
                    store_req_i[tile]
                ),
                clk_i, rst_ni)
    `HII_ASSERT(RefillAligned_A, refill_req_i[tile].valid |-> refill_req_i[tile].addr[2:0] == '0,
                clk_i, rst_ni)
    `HII_ASSERT(LoadAligned_A,
                load_req_i[tile].valid |-> !load_req_i[tile].addr[0] &&
                    !(load_req_i[tile].wide && load_req_i[tile].addr[1]),
                clk_i, rst_ni)
    `HII_ASSERT(StoreAligned_A,
                store_req_i[tile].valid |-> !store_req_i[tile].addr[0] &&
                    !(store_req_i[tile].wide && store_req_i[tile].addr[1]),
                clk_i, rst_ni)
    `HII_ASSERT(LoadSingleBeat_A, r_load[tile] |-> r_q.last, clk_i, rst_ni)
    `HII_ASSERT(OneWrite_A, aw_valid_q[tile] || w_valid_q[tile] |-> store_busy_q[tile], clk_i,
                rst_ni)
    `HII_COVER(BothReadsInFlight_C, refill_busy_q[tile] && load_busy_q[tile], clk_i, rst_ni)
  end

  `HII_ASSERT_KNOWN(ValidsKnown_A, {m_axi_arvalid_o, m_axi_awvalid_o, m_axi_wvalid_o, r_refill,
                                    r_load, b_store}, clk_i, rst_ni)
  `HII_COVER(ArStalled_C, m_axi_arvalid_o && !m_axi_arready_i, clk_i, rst_ni)

endmodule
