// AXI4 master shared by cache refills, external loads and write-buffer stores.
`include "hii_assert.svh"

module hii_axi_master
  import hii_pkg::*;
  import hii_axi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // cache refill, ID 0
    input  axi_refill_req_t refill_req_i,
    output logic            refill_ready_o,
    output axi_refill_rsp_t refill_rsp_o,

    // external load, ID 1
    input  axi_load_req_t load_req_i,
    output logic          load_ready_o,
    output axi_load_rsp_t load_rsp_o,

    // write-buffer store, ID 2
    input  axi_store_req_t store_req_i,
    output logic           store_ready_o,
    output axi_store_rsp_t store_rsp_o,

    // error response on a posted store
    output err_event_t err_event_o,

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
  // One transaction per read source, so the round robin never starves either
  logic ar_valid_q;
  addr_beat_t ar_q;
  logic ar_free;
  logic refill_busy_q;
  logic load_busy_q;
  logic load_wide_q;
  logic [LaneWidth-1:0] load_lane_q;
  logic prefer_load_q;
  logic refill_want;
  logic load_want;
  logic refill_take;
  logic load_take;
  addr_beat_t ar_new;

  assign ar_free        = !ar_valid_q || m_axi_arready_i;
  assign refill_want    = refill_req_i.valid && !refill_busy_q;
  assign load_want      = load_req_i.valid && !load_busy_q;
  assign load_take      = ar_free && load_want && (prefer_load_q || !refill_want);
  assign refill_take    = ar_free && refill_want && !load_take;

  assign refill_ready_o = ar_free && !refill_busy_q && !load_take;
  assign load_ready_o   = ar_free && !load_busy_q && (prefer_load_q || !refill_want);

  always_comb begin
    if (load_take) begin
      ar_new = '{
          id: IdLoad,
          addr: load_req_i.addr,
          len: 8'd0,
          size: load_req_i.wide ? Size4 : Size2,
          burst: BurstIncr,
          cache: CacheData,
          prot: prot(load_req_i.user, 1'b0)
      };
    end else begin
      ar_new = '{
          id: IdRefill,
          addr: refill_req_i.addr,
          len: RefillLen,
          size: Size8,
          burst: BurstWrap,
          cache: CacheRefill,
          prot: prot(refill_req_i.user, 1'b1)
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q    <= 1'b0;
      prefer_load_q <= 1'b0;
    end else begin
      if (ar_free) begin
        ar_valid_q <= load_take || refill_take;
      end
      if (load_take) begin
        prefer_load_q <= 1'b0;
      end else if (refill_take) begin
        prefer_load_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_take || refill_take) begin
      ar_q <= ar_new;
    end
    if (load_take) begin
      load_wide_q <= load_req_i.wide;
      load_lane_q <= load_req_i.addr[2:1];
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
  logic r_refill;
  logic r_load;
  logic [31:0] load_word;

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

  assign r_refill = r_valid_q && r_q.id == IdRefill && refill_busy_q;
  assign r_load   = r_valid_q && r_q.id == IdLoad && load_busy_q;

  always_comb begin
    if (load_wide_q) begin
      load_word = r_q.data[32*load_lane_q[1]+:32];
    end else begin
      load_word = 32'(r_q.data[16*load_lane_q+:16]);
    end
  end

  assign refill_rsp_o = '{
          valid: r_refill,
          data: r_q.data,
          err: bus_error(r_q.resp),
          last: r_q.last
      };

  assign load_rsp_o = '{valid: r_load, data: load_word, err: bus_error(r_q.resp)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_busy_q <= 1'b0;
      load_busy_q   <= 1'b0;
    end else begin
      if (refill_take) begin
        refill_busy_q <= 1'b1;
      end else if (r_refill && r_q.last) begin
        refill_busy_q <= 1'b0;
      end
      if (load_take) begin
        load_busy_q <= 1'b1;
      end else if (r_load && r_q.last) begin
        load_busy_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE
  // ---------------------------------------------------------------------------
  // A store is issued only after the previous one has its write response
  logic store_busy_q;
  logic aw_valid_q;
  logic w_valid_q;
  addr_beat_t aw_q;
  axi_data_t w_data_q;
  axi_strb_t w_strb_q;
  logic store_take;
  axi_strb_t store_strb;
  logic b_valid_q;
  write_resp_t b_q;
  logic b_store;

  assign store_ready_o = !store_busy_q;
  assign store_take = store_req_i.valid && !store_busy_q;

  always_comb begin
    if (store_req_i.wide) begin
      store_strb = store_req_i.addr[2] ? 8'hF0 : 8'h0F;
    end else begin
      store_strb = axi_strb_t'(2'b11) << {store_req_i.addr[2:1], 1'b0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_busy_q <= 1'b0;
      aw_valid_q   <= 1'b0;
      w_valid_q    <= 1'b0;
    end else begin
      if (store_take) begin
        store_busy_q <= 1'b1;
        aw_valid_q   <= 1'b1;
        w_valid_q    <= 1'b1;
      end else begin
        if (b_store) begin
          store_busy_q <= 1'b0;
        end
        if (m_axi_awready_i) begin
          aw_valid_q <= 1'b0;
        end
        if (m_axi_wready_i) begin
          w_valid_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_take) begin
      aw_q <= '{
          id: IdStore,
          addr: store_req_i.addr,
          len: 8'd0,
          size: store_req_i.wide ? Size4 : Size2,
          burst: BurstIncr,
          cache: CacheData,
          prot: prot(store_req_i.user, 1'b0)
      };
      w_data_q <= store_req_i.wide ? {2{store_req_i.data}} : {4{store_req_i.data[15:0]}};
      w_strb_q <= store_strb;
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awid_o    = aw_q.id;
  assign m_axi_awaddr_o  = aw_q.addr;
  assign m_axi_awlen_o   = aw_q.len;
  assign m_axi_awsize_o  = aw_q.size;
  assign m_axi_awburst_o = aw_q.burst;
  assign m_axi_awcache_o = aw_q.cache;
  assign m_axi_awprot_o  = aw_q.prot;
  assign m_axi_wvalid_o  = w_valid_q;
  assign m_axi_wdata_o   = w_data_q;
  assign m_axi_wstrb_o   = w_strb_q;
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

  assign b_store = b_valid_q && b_q.id == IdStore && store_busy_q;
  assign store_rsp_o = '{valid: b_store, err: bus_error(b_q.resp)};

  // The event holds the external word address, bits 24:1 of the byte address
  always_comb begin
    err_event_o       = '0;
    err_event_o.valid = b_store && bus_error(b_q.resp);
    err_event_o.array = ArrAxi;
    err_event_o.kind  = ErrStoreBus;
    err_event_o.addr  = aw_q.addr[24:1];
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HII_ASSERT(ArHold_A, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable(ar_q),
              clk_i, rst_ni)
  `HII_ASSERT(AwHold_A, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable(aw_q),
              clk_i, rst_ni)
  `HII_ASSERT(WHold_A, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                       ({w_data_q, w_strb_q}), clk_i, rst_ni)
  `HII_ASSERT(RefillHold_A, refill_req_i.valid && !refill_ready_o |=> refill_req_i.valid && $stable
                            (refill_req_i), clk_i, rst_ni)
  `HII_ASSERT(LoadHold_A, load_req_i.valid && !load_ready_o |=> load_req_i.valid && $stable
                          (load_req_i), clk_i, rst_ni)
  `HII_ASSERT(StoreHold_A, store_req_i.valid && !store_ready_o |=> store_req_i.valid && $stable
                           (store_req_i), clk_i, rst_ni)
  `HII_ASSERT(RefillAligned_A, refill_req_i.valid |-> refill_req_i.addr[2:0] == '0, clk_i, rst_ni)
  `HII_ASSERT(LoadAligned_A,
              load_req_i.valid |-> !load_req_i.addr[0] && !(load_req_i.wide && load_req_i.addr[1]),
              clk_i, rst_ni)
  `HII_ASSERT(
      StoreAligned_A,
      store_req_i.valid |-> !store_req_i.addr[0] && !(store_req_i.wide && store_req_i.addr[1]),
      clk_i, rst_ni)
  `HII_ASSERT(
      ReadExpected_A,
      r_valid_q |-> (r_q.id == IdRefill && refill_busy_q) || (r_q.id == IdLoad && load_busy_q),
      clk_i, rst_ni)
  `HII_ASSERT(LoadSingleBeat_A, r_load |-> r_q.last, clk_i, rst_ni)
  `HII_ASSERT(WriteExpected_A, b_valid_q |-> b_store && !aw_valid_q && !w_valid_q, clk_i, rst_ni)
  `HII_ASSERT(OneWrite_A, m_axi_awvalid_o |-> store_busy_q, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(ValidsKnown_A, {m_axi_arvalid_o, m_axi_awvalid_o, m_axi_wvalid_o,
                                    refill_rsp_o.valid, load_rsp_o.valid, store_rsp_o.valid},
                    clk_i, rst_ni)
  `HII_COVER(BothReadsInFlight_C, refill_busy_q && load_busy_q, clk_i, rst_ni)
  `HII_COVER(ArStalled_C, m_axi_arvalid_o && !m_axi_arready_i, clk_i, rst_ni)

endmodule
