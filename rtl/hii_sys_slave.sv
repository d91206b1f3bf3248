// System slave: 32-bit AXI4 slave into the ITCM, the DTCM and the unit registers.
`include "hii_assert.svh"

module hii_sys_slave
  import hii_pkg::*;
#(
    parameter int unsigned ITCM_WORDS = 8192,  // 32-bit words
    parameter int unsigned DTCM_WORDS = 32768  // 16-bit words
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // AXI4 slave
    input  logic     [ 3:0] s_axi_awid_i,
    input  logic     [31:0] s_axi_awaddr_i,
    input  logic     [ 7:0] s_axi_awlen_i,
    input  logic     [ 2:0] s_axi_awsize_i,
    input  logic     [ 1:0] s_axi_awburst_i,
    input  logic     [ 3:0] s_axi_awcache_i,
    input  logic     [ 2:0] s_axi_awprot_i,
    input  logic            s_axi_awvalid_i,
    output logic            s_axi_awready_o,
    input  logic     [31:0] s_axi_wdata_i,
    input  logic     [ 3:0] s_axi_wstrb_i,
    input  logic            s_axi_wlast_i,
    input  logic            s_axi_wvalid_i,
    output logic            s_axi_wready_o,
    output logic     [ 3:0] s_axi_bid_o,
    output logic     [ 1:0] s_axi_bresp_o,
    output logic            s_axi_bvalid_o,
    input  logic            s_axi_bready_i,
    input  logic     [ 3:0] s_axi_arid_i,
    input  logic     [31:0] s_axi_araddr_i,
    input  logic     [ 7:0] s_axi_arlen_i,
    input  logic     [ 2:0] s_axi_arsize_i,
    input  logic     [ 1:0] s_axi_arburst_i,
    input  logic     [ 3:0] s_axi_arcache_i,
    input  logic     [ 2:0] s_axi_arprot_i,
    input  logic            s_axi_arvalid_i,
    output logic            s_axi_arready_o,
    output logic     [ 3:0] s_axi_rid_o,
    output logic     [31:0] s_axi_rdata_o,
    output logic     [ 1:0] s_axi_rresp_o,
    output logic            s_axi_rlast_o,
    output logic            s_axi_rvalid_o,
    input  logic            s_axi_rready_i,
    // ITCM port: word address in 32-bit words
    output tcm_req_t        itcm_req_o,
    input  logic            itcm_ready_i,
    input  tcm_rsp_t        itcm_rsp_i,
    // DTCM port: address of the even 16-bit word, strobes 1:0 on it and 3:2 on the odd word
    output tcm_req_t        dtcm_req_o,
    input  logic            dtcm_ready_i,
    input  tcm_rsp_t        dtcm_rsp_i,
    // register bus, read data in the cycle of the grant
    output mmr_req_t        mmr_req_o,
    input  logic            mmr_gnt_i,
    input  mmr_rsp_t        mmr_rsp_i
);

  import hii_axi_pkg::*;
  import hii_sys_slave_pkg::*;

  localparam int unsigned TagDepth = 4;  // accesses of one TCM port between request and response
  localparam int unsigned TagPtrWidth = $clog2(TagDepth);

  // ---------------------------------------------------------------------------
  // READ CHANNEL
  // ---------------------------------------------------------------------------
  logic ar_beat_valid;
  beat_t ar_beat;
  logic ar_beat_take;
  chan_req_t rd_req;
  logic rd_ready;
  chan_rsp_t [TcmPorts-1:0] rd_rsp;

  hii_sys_slave_addr #(
      .ITCM_WORDS(ITCM_WORDS),
      .DTCM_WORDS(DTCM_WORDS)
  ) u_ar (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ax_id_i     (s_axi_arid_i),
      .ax_addr_i   (s_axi_araddr_i),
      .ax_len_i    (s_axi_arlen_i),
      .ax_size_i   (s_axi_arsize_i),
      .ax_burst_i  (s_axi_arburst_i),
      .ax_valid_i  (s_axi_arvalid_i),
      .ax_ready_o  (s_axi_arready_o),
      .beat_valid_o(ar_beat_valid),
      .beat_o      (ar_beat),
      .beat_take_i (ar_beat_take)
  );

  hii_sys_slave_rd u_rd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(ar_beat_valid),
      .beat_i      (ar_beat),
      .beat_take_o (ar_beat_take),
      .req_o       (rd_req),
      .req_ready_i (rd_ready),
      .mmr_rdata_i (mmr_rsp_i.rdata),
      .tcm_rsp_i   (rd_rsp),
      .r_id_o      (s_axi_rid_o),
      .r_data_o    (s_axi_rdata_o),
      .r_resp_o    (s_axi_rresp_o),
      .r_last_o    (s_axi_rlast_o),
      .r_valid_o   (s_axi_rvalid_o),
      .r_ready_i   (s_axi_rready_i)
  );

  // ---------------------------------------------------------------------------
  // WRITE CHANNEL
  // ---------------------------------------------------------------------------
  logic aw_beat_valid;
  beat_t aw_beat;
  logic aw_beat_take;
  chan_req_t wr_req;
  logic wr_ready;
  chan_rsp_t [TcmPorts-1:0] wr_rsp;

  hii_sys_slave_addr #(
      .ITCM_WORDS(ITCM_WORDS),
      .DTCM_WORDS(DTCM_WORDS)
  ) u_aw (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ax_id_i     (s_axi_awid_i),
      .ax_addr_i   (s_axi_awaddr_i),
      .ax_len_i    (s_axi_awlen_i),
      .ax_size_i   (s_axi_awsize_i),
      .ax_burst_i  (s_axi_awburst_i),
      .ax_valid_i  (s_axi_awvalid_i),
      .ax_ready_o  (s_axi_awready_o),
      .beat_valid_o(aw_beat_valid),
      .beat_o      (aw_beat),
      .beat_take_i (aw_beat_take)
  );

  hii_sys_slave_wr u_wr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(aw_beat_valid),
      .beat_i      (aw_beat),
      .beat_take_o (aw_beat_take),
      .w_data_i    (s_axi_wdata_i),
      .w_strb_i    (s_axi_wstrb_i),
      .w_valid_i   (s_axi_wvalid_i),
      .w_ready_o   (s_axi_wready_o),
      .req_o       (wr_req),
      .req_ready_i (wr_ready),
      .tcm_rsp_i   (wr_rsp),
      .b_id_o      (s_axi_bid_o),
      .b_resp_o    (s_axi_bresp_o),
      .b_valid_o   (s_axi_bvalid_o),
      .b_ready_i   (s_axi_bready_i)
  );

  // ---------------------------------------------------------------------------
  // PORT ARBITRATION
  // ---------------------------------------------------------------------------
  // Reads and writes alternate on a port they both want. A request that waits keeps the
  // port, so the memory's starvation count applies to it.
  chan_req_t [Ports-1:0] port_req;
  logic [Ports-1:0] port_ready;
  logic [Ports-1:0] port_take;
  logic [Ports-1:0] port_sel_wr;
  logic [Ports-1:0] prio_wr_q;

  assign port_ready[PortItcm] = itcm_ready_i;
  assign port_ready[PortDtcm] = dtcm_ready_i;
  assign port_ready[PortMmr]  = mmr_gnt_i;

  for (genvar port = 0; port < Ports; port++) begin : gen_port
    logic rd_on;
    logic wr_on;

    assign rd_on = rd_req.valid && rd_req.port == port_e'(port);
    assign wr_on = wr_req.valid && wr_req.port == port_e'(port);
    assign port_sel_wr[port] = wr_on && (!rd_on || prio_wr_q[port]);

    always_comb begin
      port_req[port]       = port_sel_wr[port] ? wr_req : rd_req;
      port_req[port].valid = rd_on || wr_on;
    end

    assign port_take[port] = port_req[port].valid && port_ready[port];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prio_wr_q[port] <= 1'b0;
      end else if (port_req[port].valid) begin
        prio_wr_q[port] <= port_take[port] ? !port_sel_wr[port] : port_sel_wr[port];
      end
    end
  end

  assign rd_ready = |(port_take & ~port_sel_wr);
  assign wr_ready = |(port_take & port_sel_wr);

  always_comb begin
    itcm_req_o       = '0;
    itcm_req_o.valid = port_req[PortItcm].valid;
    itcm_req_o.write = port_req[PortItcm].write;
    itcm_req_o.addr  = port_req[PortItcm].addr;
    itcm_req_o.wdata = port_req[PortItcm].wdata;
    itcm_req_o.strb  = port_req[PortItcm].strb;
    dtcm_req_o       = '0;
    dtcm_req_o.valid = port_req[PortDtcm].valid;
    dtcm_req_o.write = port_req[PortDtcm].write;
    dtcm_req_o.addr  = port_req[PortDtcm].addr;
    dtcm_req_o.wdata = port_req[PortDtcm].wdata;
    dtcm_req_o.strb  = port_req[PortDtcm].strb;
    mmr_req_o        = '0;
    mmr_req_o.valid  = port_req[PortMmr].valid;
    mmr_req_o.write  = port_req[PortMmr].write;
    mmr_req_o.addr   = daddr_t'(port_req[PortMmr].addr);
    mmr_req_o.wdata  = port_req[PortMmr].wdata[WordWidth-1:0];
  end

  // ---------------------------------------------------------------------------
  // RESPONSE ROUTING
  // ---------------------------------------------------------------------------
  // Each TCM answers its accesses in order, so a queue of owners per port routes them
  typedef struct packed {
    logic write;
    tag_t tag;
  } owner_t;

  tcm_rsp_t [TcmPorts-1:0] tcm_rsp;

  assign tcm_rsp[PortItcm] = itcm_rsp_i;
  assign tcm_rsp[PortDtcm] = dtcm_rsp_i;

  for (genvar port = 0; port < TcmPorts; port++) begin : gen_owner
    owner_t [TagDepth-1:0] owner_q;
    logic [TagPtrWidth-1:0] push_ptr_q;
    logic [TagPtrWidth-1:0] pop_ptr_q;
    logic [TagPtrWidth:0] count_q;
    owner_t head;

    assign head = owner_q[pop_ptr_q];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        push_ptr_q <= '0;
        pop_ptr_q  <= '0;
        count_q    <= '0;
      end else begin
        if (port_take[port]) begin
          push_ptr_q <= push_ptr_q + 1'b1;
        end
        if (tcm_rsp[port].valid) begin
          pop_ptr_q <= pop_ptr_q + 1'b1;
        end
        count_q <= count_q + (TagPtrWidth + 1)'(port_take[port]) -
            (TagPtrWidth + 1)'(tcm_rsp[port].valid);
      end
    end

    always_ff @(posedge clk_i) begin
      if (port_take[port]) begin
        owner_q[push_ptr_q] <= '{write: port_sel_wr[port], tag: port_req[port].tag};
      end
    end

    always_comb begin
      rd_rsp[port]       = '0;
      rd_rsp[port].valid = tcm_rsp[port].valid && !head.write;
      rd_rsp[port].tag   = head.tag;
      rd_rsp[port].rdata = tcm_rsp[port].rdata;
      rd_rsp[port].error = tcm_rsp[port].error;
      wr_rsp[port]       = rd_rsp[port];
      wr_rsp[port].valid = tcm_rsp[port].valid && head.write;
    end

    `HII_ASSERT(OwnerRoom_A, port_take[port] |-> 32'(count_q) < TagDepth || tcm_rsp[port].valid,
                clk_i, rst_ni)
    `HII_ASSERT(ResponseExpected_A, tcm_rsp[port].valid |-> count_q != '0, clk_i, rst_ni)
  end

  // ---------------------------------------------------------------------------
  // INVARIANTS
  // ---------------------------------------------------------------------------
  logic unused_inputs;

  assign unused_inputs = ^{s_axi_awcache_i, s_axi_awprot_i, s_axi_arcache_i, s_axi_arprot_i,
                           s_axi_wlast_i, mmr_rsp_i.error, mmr_rsp_i.rdata_hi};

  `HII_ASSERT_INIT(ItcmWords_A, ITCM_WORDS >= 2048)
  `HII_ASSERT_INIT(DtcmWords_A, DTCM_WORDS >= 8192)
  `HII_ASSERT(ItcmHeld_A, itcm_req_o.valid && !itcm_ready_i |=> $stable(itcm_req_o), clk_i, rst_ni)
  `HII_ASSERT(DtcmHeld_A, dtcm_req_o.valid && !dtcm_ready_i |=> $stable(dtcm_req_o), clk_i, rst_ni)
  `HII_ASSERT(MmrHeld_A, mmr_req_o.valid && !mmr_gnt_i |=> $stable(mmr_req_o), clk_i, rst_ni)
  `HII_COVER(ItcmShared_C,
             rd_req.valid && wr_req.valid && rd_req.port == PortItcm && wr_req.port == PortItcm,
             clk_i, rst_ni)
  `HII_COVER(DtcmShared_C,
             rd_req.valid && wr_req.valid && rd_req.port == PortDtcm && wr_req.port == PortDtcm,
             clk_i, rst_ni)
  `HII_COVER(MmrShared_C,
             rd_req.valid && wr_req.valid && rd_req.port == PortMmr && wr_req.port == PortMmr,
             clk_i, rst_ni)
  `HII_COVER(ItcmWait_C, itcm_req_o.valid && !itcm_ready_i, clk_i, rst_ni)
  `HII_COVER(DtcmWait_C, dtcm_req_o.valid && !dtcm_ready_i, clk_i, rst_ni)

endmodule
