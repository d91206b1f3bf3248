// System slave: 32-bit AXI4 slave into the ITCMs, the DTCM and the unit registers of the cores.
`include "hii_assert.svh"

module hii_sys_slave
  import hii_pkg::*;
#(
    parameter int unsigned CORES      = 1,
    parameter int unsigned ITCM_WORDS = 8192,  // 32-bit words
    parameter int unsigned DTCM_WORDS = 32768  // 16-bit words
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // AXI4 slave
    input  logic     [      3:0] s_axi_awid_i,
    input  logic     [     31:0] s_axi_awaddr_i,
    input  logic     [      7:0] s_axi_awlen_i,
    input  logic     [      2:0] s_axi_awsize_i,
    input  logic     [      1:0] s_axi_awburst_i,
    input  logic     [      3:0] s_axi_awcache_i,
    input  logic     [      2:0] s_axi_awprot_i,
    input  logic                 s_axi_awvalid_i,
    output logic                 s_axi_awready_o,
    input  logic     [     31:0] s_axi_wdata_i,
    input  logic     [      3:0] s_axi_wstrb_i,
    input  logic                 s_axi_wlast_i,
    input  logic                 s_axi_wvalid_i,
    output logic                 s_axi_wready_o,
    output logic     [      3:0] s_axi_bid_o,
    output logic     [      1:0] s_axi_bresp_o,
    output logic                 s_axi_bvalid_o,
    input  logic                 s_axi_bready_i,
    input  logic     [      3:0] s_axi_arid_i,
    input  logic     [     31:0] s_axi_araddr_i,
    input  logic     [      7:0] s_axi_arlen_i,
    input  logic     [      2:0] s_axi_arsize_i,
    input  logic     [      1:0] s_axi_arburst_i,
    input  logic     [      3:0] s_axi_arcache_i,
    input  logic     [      2:0] s_axi_arprot_i,
    input  logic                 s_axi_arvalid_i,
    output logic                 s_axi_arready_o,
    output logic     [      3:0] s_axi_rid_o,
    output logic     [     31:0] s_axi_rdata_o,
    output logic     [      1:0] s_axi_rresp_o,
    output logic                 s_axi_rlast_o,
    output logic                 s_axi_rvalid_o,
    input  logic                 s_axi_rready_i,
    // ITCM ports: word address in 32-bit words
    output tcm_req_t [CORES-1:0] itcm_req_o,
    input  logic     [CORES-1:0] itcm_ready_i,
    input  tcm_rsp_t [CORES-1:0] itcm_rsp_i,
    // DTCM port: address of the even 16-bit word, strobes 1:0 on it and 3:2 on the odd word
    output tcm_req_t             dtcm_req_o,
    input  logic                 dtcm_ready_i,
    input  tcm_rsp_t             dtcm_rsp_i,
    // register buses, read data in the cycle of the grant
    output mmr_req_t [CORES-1:0] mmr_req_o,
    input  logic     [CORES-1:0] mmr_gnt_i,
    input  mmr_rsp_t [CORES-1:0] mmr_rsp_i
);

  import hii_axi_pkg::*;
  import hii_sys_slave_pkg::*;

  localparam int unsigned TagDepth = 4;  // accesses of one TCM port between request and response
  localparam int unsigned TagPtrWidth = $clog2(TagDepth);

  // Downstream ports: the ITCM of each core, the DTCM, then the register bus of each core.
  // The first CORES + 1 answer through the owner queues.
  localparam int unsigned DtcmIndex = CORES;
  localparam int unsigned Targets = 2 * CORES + 1;

  // A request is on a target by its port and core fields
  function automatic logic on_target(logic valid, port_e port, logic core, int unsigned target);
    int unsigned owner;

    owner = CORES > 1 ? 32'(core) : 0;
    if (target == DtcmIndex) begin
      return valid && port == PortDtcm;
    end
    if (target < DtcmIndex) begin
      return valid && port == PortItcm && owner == target;
    end
    return valid && port == PortMmr && owner == target - DtcmIndex - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // READ CHANNEL
  // ---------------------------------------------------------------------------
  logic ar_beat_valid;
  beat_t ar_beat;
  logic ar_beat_take;
  chan_req_t rd_req;
  logic rd_ready;
  chan_rsp_t [CORES:0] rd_rsp;
  word_t rd_mmr_rdata;

  hii_sys_slave_addr #(
      .CORES     (CORES),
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

  hii_sys_slave_rd #(
      .CORES(CORES)
  ) u_rd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(ar_beat_valid),
      .beat_i      (ar_beat),
      .beat_take_o (ar_beat_take),
      .req_o       (rd_req),
      .req_ready_i (rd_ready),
      .mmr_rdata_i (rd_mmr_rdata),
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
  chan_rsp_t [CORES:0] wr_rsp;

  hii_sys_slave_addr #(
      .CORES     (CORES),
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

  hii_sys_slave_wr #(
      .CORES(CORES)
  ) u_wr (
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
  chan_req_t [Targets-1:0] port_req;
  logic [Targets-1:0] port_ready;
  logic [Targets-1:0] port_take;
  logic [Targets-1:0] port_sel_wr;
  logic [Targets-1:0] prio_wr_q;

  assign port_ready[DtcmIndex] = dtcm_ready_i;

  for (genvar core = 0; core < CORES; core++) begin : gen_core_ready
    assign port_ready[core] = itcm_ready_i[core];
    assign port_ready[DtcmIndex+1+core] = mmr_gnt_i[core];
  end

  for (genvar port = 0; port < Targets; port++) begin : gen_port
    logic rd_on;
    logic wr_on;

    assign rd_on = on_target(rd_req.valid, rd_req.port, rd_req.core, port);
    assign wr_on = on_target(wr_req.valid, wr_req.port, wr_req.core, port);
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
    dtcm_req_o       = '0;
    dtcm_req_o.valid = port_req[DtcmIndex].valid;
    dtcm_req_o.write = port_req[DtcmIndex].write;
    dtcm_req_o.addr  = port_req[DtcmIndex].addr;
    dtcm_req_o.wdata = port_req[DtcmIndex].wdata;
    dtcm_req_o.strb  = port_req[DtcmIndex].strb;
  end

  for (genvar core = 0; core < CORES; core++) begin : gen_core_req
    localparam int unsigned MmrIndex = DtcmIndex + 1 + core;

    always_comb begin
      itcm_req_o[core]       = '0;
      itcm_req_o[core].valid = port_req[core].valid;
      itcm_req_o[core].write = port_req[core].write;
      itcm_req_o[core].addr  = port_req[core].addr;
      itcm_req_o[core].wdata = port_req[core].wdata;
      itcm_req_o[core].strb  = port_req[core].strb;
      mmr_req_o[core]        = '0;
      mmr_req_o[core].valid  = port_req[MmrIndex].valid;
      mmr_req_o[core].write  = port_req[MmrIndex].write;
      mmr_req_o[core].addr   = daddr_t'(port_req[MmrIndex].addr);
      mmr_req_o[core].wdata  = port_req[MmrIndex].wdata[WordWidth-1:0];
    end
  end

  // The read channel has one register access at a time
  if (CORES == 1) begin : gen_rdata_one
    assign rd_mmr_rdata = mmr_rsp_i[0].rdata;
  end else begin : gen_rdata_mux
    assign rd_mmr_rdata = mmr_rsp_i[rd_req.core].rdata;
  end

  // ---------------------------------------------------------------------------
  // RESPONSE ROUTING
  // ---------------------------------------------------------------------------
  // Each TCM answers its accesses in order, so a queue of owners per port routes them
  typedef struct packed {
    logic write;
    tag_t tag;
  } owner_t;

  tcm_rsp_t [CORES:0] tcm_rsp;

  assign tcm_rsp[DtcmIndex] = dtcm_rsp_i;

  for (genvar core = 0; core < CORES; core++) begin : gen_itcm_rsp
    assign tcm_rsp[core] = itcm_rsp_i[core];
  end

  for (genvar port = 0; port <= CORES; port++) begin : gen_owner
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
                           s_axi_wlast_i, mmr_rsp_i};

  `HII_ASSERT_INIT(ItcmWords_A, ITCM_WORDS >= 2048)
  `HII_ASSERT_INIT(DtcmWords_A, DTCM_WORDS >= 8192)
  `HII_ASSERT_INIT(CoresRange_A, CORES >= 1 && CORES <= MaxCores)
  `HII_ASSERT(DtcmHeld_A, dtcm_req_o.valid && !dtcm_ready_i |=> $stable(dtcm_req_o), clk_i, rst_ni)

  for (genvar core = 0; core < CORES; core++) begin : gen_core_check
    `HII_ASSERT(ItcmHeld_A,
                itcm_req_o[core].valid && !itcm_ready_i[core] |=> $stable(itcm_req_o[core]), clk_i,
                rst_ni)
    `HII_ASSERT(MmrHeld_A, mmr_req_o[core].valid && !mmr_gnt_i[core] |=> $stable(mmr_req_o[core]),
                clk_i, rst_ni)
    `HII_COVER(ItcmWait_C, itcm_req_o[core].valid && !itcm_ready_i[core], clk_i, rst_ni)
  end

  `HII_COVER(ItcmShared_C,
             rd_req.valid && wr_req.valid && rd_req.port == PortItcm && wr_req.port == PortItcm,
             clk_i, rst_ni)
  `HII_COVER(DtcmShared_C,
             rd_req.valid && wr_req.valid && rd_req.port == PortDtcm && wr_req.port == PortDtcm,
             clk_i, rst_ni)
  `HII_COVER(MmrShared_C,
             rd_req.valid && wr_req.valid && rd_req.port == PortMmr && wr_req.port == PortMmr,
             clk_i, rst_ni)
  `HII_COVER(DtcmWait_C, dtcm_req_o.valid && !dtcm_ready_i, clk_i, rst_ni)

endmodule
