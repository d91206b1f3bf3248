// Hiiumaa-DSP core complex: core tiles, the shared data memory and the system ports.
`include "hii_assert.svh"

module hii_dsp_top
  import hii_pkg::*;
  import hii_axi_pkg::*;
  import hii_core_pkg::*;
#(
    parameter int unsigned CORES      = 1,
    parameter int unsigned ITCM_KB    = 32,
    parameter int unsigned DTCM_KB    = 64,
    parameter int unsigned DTCM_BANKS = 16,
    parameter int unsigned ICACHE_KB  = 8,
    parameter int unsigned IRQ_LINES  = 32
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic   [    CORES-1:0] fetch_en_i,
    input  pc_t    [    CORES-1:0] boot_addr_i,
    input  logic                   test_en_i,
    input  logic   [IRQ_LINES-1:0] irq_i,
    // AXI4 master
    output logic   [          3:0] m_axi_awid_o,
    output logic   [         31:0] m_axi_awaddr_o,
    output logic   [          7:0] m_axi_awlen_o,
    output logic   [          2:0] m_axi_awsize_o,
    output logic   [          1:0] m_axi_awburst_o,
    output logic   [          3:0] m_axi_awcache_o,
    output logic   [          2:0] m_axi_awprot_o,
    output logic                   m_axi_awvalid_o,
    input  logic                   m_axi_awready_i,
    output logic   [         63:0] m_axi_wdata_o,
    output logic   [          7:0] m_axi_wstrb_o,
    output logic                   m_axi_wlast_o,
    output logic                   m_axi_wvalid_o,
    input  logic                   m_axi_wready_i,
    input  logic   [          3:0] m_axi_bid_i,
    input  logic   [          1:0] m_axi_bresp_i,
    input  logic                   m_axi_bvalid_i,
    output logic                   m_axi_bready_o,
    output logic   [          3:0] m_axi_arid_o,
    output logic   [         31:0] m_axi_araddr_o,
    output logic   [          7:0] m_axi_arlen_o,
    output logic   [          2:0] m_axi_arsize_o,
    output logic   [          1:0] m_axi_arburst_o,
    output logic   [          3:0] m_axi_arcache_o,
    output logic   [          2:0] m_axi_arprot_o,
    output logic                   m_axi_arvalid_o,
    input  logic                   m_axi_arready_i,
    input  logic   [          3:0] m_axi_rid_i,
    input  logic   [         63:0] m_axi_rdata_i,
    input  logic   [          1:0] m_axi_rresp_i,
    input  logic                   m_axi_rlast_i,
    input  logic                   m_axi_rvalid_i,
    output logic                   m_axi_rready_o,
    // AXI4 slave
    input  logic   [          3:0] s_axi_awid_i,
    input  logic   [         31:0] s_axi_awaddr_i,
    input  logic   [          7:0] s_axi_awlen_i,
    input  logic   [          2:0] s_axi_awsize_i,
    input  logic   [          1:0] s_axi_awburst_i,
    input  logic   [          3:0] s_axi_awcache_i,
    input  logic   [          2:0] s_axi_awprot_i,
    input  logic                   s_axi_awvalid_i,
    output logic                   s_axi_awready_o,
    input  logic   [         31:0] s_axi_wdata_i,
    input  logic   [          3:0] s_axi_wstrb_i,
    input  logic                   s_axi_wlast_i,
    input  logic                   s_axi_wvalid_i,
    output logic                   s_axi_wready_o,
    output logic   [          3:0] s_axi_bid_o,
    output logic   [          1:0] s_axi_bresp_o,
    output logic                   s_axi_bvalid_o,
    input  logic                   s_axi_bready_i,
    input  logic   [          3:0] s_axi_arid_i,
    input  logic   [         31:0] s_axi_araddr_i,
    input  logic   [          7:0] s_axi_arlen_i,
    input  logic   [          2:0] s_axi_arsize_i,
    input  logic   [          1:0] s_axi_arburst_i,
    input  logic   [          3:0] s_axi_arcache_i,
    input  logic   [          2:0] s_axi_arprot_i,
    input  logic                   s_axi_arvalid_i,
    output logic                   s_axi_arready_o,
    output logic   [          3:0] s_axi_rid_o,
    output logic   [         31:0] s_axi_rdata_o,
    output logic   [          1:0] s_axi_rresp_o,
    output logic                   s_axi_rlast_o,
    output logic                   s_axi_rvalid_o,
    input  logic                   s_axi_rready_i,
    // JTAG
    input  logic                   tck_i,
    input  logic                   tms_i,
    input  logic                   tdi_i,
    input  logic                   trst_ni,
    output logic                   tdo_o,
    output logic                   tdo_oe_o,
    // status
    output logic   [    CORES-1:0] core_idle_o,
    output logic   [    CORES-1:0] halted_o,
    output logic   [    CORES-1:0] err_nmi_o,
    output logic                   reset_req_o,
    output trace_t [    CORES-1:0] trace_o
);

  localparam int unsigned ItcmWords = ITCM_KB * 1024 / 4;
  localparam int unsigned DtcmWords = DTCM_KB * 512;

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  // The domain takes the reset at the next clk_i edge. The early copies fall with rst_ni and
  // close the RAM enables and the port handshakes, so no flop that the reset clears can move a
  // RAM pin before its enable is closed, and the ports drop at once.
  logic rst_n;
  logic ram_rst_n;
  logic port_rst_n;

  hii_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_no     (rst_n),
      .ram_rst_no (ram_rst_n),
      .port_rst_no(port_rst_n)
  );

  // ---------------------------------------------------------------------------
  // TILES
  // ---------------------------------------------------------------------------
  dm_read_t              [CORES-1:0] dm_rd_b;
  dm_read_t              [CORES-1:0] dm_rd_c;
  dm_read_t              [CORES-1:0] dm_rd_d;
  logic                  [CORES-1:0] dm_ac1_valid;
  logic                  [CORES-1:0] dm_ac1_advance;
  logic                  [CORES-1:0] dm_ac2_advance;
  logic                  [CORES-1:0] dm_r_advance;
  logic                  [CORES-1:0] dm_flush;
  logic                  [CORES-1:0] dm_ac1_hold;
  dm_rdata_t             [CORES-1:0] dm_rdata_b;
  dm_rdata_t             [CORES-1:0] dm_rdata_c;
  dm_rdata_t             [CORES-1:0] dm_rdata_d;
  dm_write_t             [CORES-1:0] dm_wr_e;
  dm_write_t             [CORES-1:0] dm_wr_f;
  logic                  [CORES-1:0] dm_w_hold;
  logic                  [CORES-1:0] dm_w_force;
  dm_banks_t             [CORES-1:0] dm_banks;
  mmr_req_t              [CORES-1:0] shared_mmr_req;
  logic                  [CORES-1:0] shared_mmr_core;
  mmr_rsp_t              [CORES-1:0] shared_mmr_rsp;
  tcm_req_t              [  CORES:0] dtcm_chain_req;
  logic                  [  CORES:0] dtcm_chain_ready;
  tcm_rsp_t              [  CORES:0] dtcm_chain_rsp;
  logic                  [CORES-1:0] dtcm_keep;
  logic                              itcm_scrub_en;
  err_event_t            [CORES-1:0] dtcm_err;
  err_event_t            [CORES-1:0] scrub_cfg_err;
  logic                  [CORES-1:0] mmr_commit;
  logic                  [CORES-1:0] mmr_cancel;
  logic                  [CORES-1:0] doorbell;
  err_event_t            [CORES-1:0] cluster_cfg_err;
  axi_refill_req_t       [CORES-1:0] refill_req;
  logic                  [CORES-1:0] refill_ready;
  axi_refill_rsp_t       [CORES-1:0] refill_rsp;
  axi_load_req_t         [CORES-1:0] load_req;
  logic                  [CORES-1:0] load_ready;
  axi_load_rsp_t         [CORES-1:0] load_rsp;
  axi_store_req_t        [CORES-1:0] store_req;
  logic                  [CORES-1:0] store_ready;
  axi_store_rsp_t        [CORES-1:0] store_rsp;
  err_event_t            [CORES-1:0] store_err;
  tcm_req_t              [CORES-1:0] itcm_dma_req;
  logic                  [CORES-1:0] itcm_dma_ready;
  tcm_rsp_t              [CORES-1:0] itcm_dma_rsp;
  mmr_req_t              [CORES-1:0] slave_mmr_req;
  logic                  [CORES-1:0] slave_mmr_gnt;
  mmr_rsp_t              [CORES-1:0] mmr_rsp;
  logic                  [CORES-1:0] dbg_cmd_valid;
  hii_dbg_pkg::dbg_cmd_t             dbg_cmd;
  logic                  [CORES-1:0] dbg_cmd_done;
  hii_dbg_pkg::dbg_rsp_t [CORES-1:0] dbg_rsp;
  logic                  [CORES-1:0] group_halt;
  logic                  [CORES-1:0] group_halted;
  logic                  [CORES-1:0] tile_reset_req;

  // Debug and DMA reach the DTCM through a chain of the tiles' debug arbiters: the slave
  // enters at tile 0, and each tile puts its own debug access ahead of what comes from below.
  // Only one core takes a debug command at a time.
  for (genvar core = 0; core < CORES; core++) begin : gen_tile
    hii_tile #(
        .CORES     (CORES),
        .ITCM_WORDS(ItcmWords),
        .DTCM_WORDS(DtcmWords),
        .DTCM_BANKS(DTCM_BANKS),
        .ICACHE_KB (ICACHE_KB),
        .IRQ_LINES (IRQ_LINES)
    ) u_tile (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .ram_rst_ni       (ram_rst_n),
        .dbg_rst_ni       (trst_ni),
        .test_en_i        (test_en_i),
        .fetch_en_i       (fetch_en_i[core]),
        .boot_addr_i      (boot_addr_i[core]),
        .irq_i            (irq_i),
        .dm_rd_b_o        (dm_rd_b[core]),
        .dm_rd_c_o        (dm_rd_c[core]),
        .dm_rd_d_o        (dm_rd_d[core]),
        .dm_ac1_valid_o   (dm_ac1_valid[core]),
        .dm_ac1_advance_o (dm_ac1_advance[core]),
        .dm_ac2_advance_o (dm_ac2_advance[core]),
        .dm_r_advance_o   (dm_r_advance[core]),
        .dm_flush_o       (dm_flush[core]),
        .dm_ac1_hold_i    (dm_ac1_hold[core]),
        .dm_rdata_b_i     (dm_rdata_b[core]),
        .dm_rdata_c_i     (dm_rdata_c[core]),
        .dm_rdata_d_i     (dm_rdata_d[core]),
        .dm_wr_e_o        (dm_wr_e[core]),
        .dm_wr_f_o        (dm_wr_f[core]),
        .dm_banks_o       (dm_banks[core]),
        .dm_w_hold_i      (dm_w_hold[core]),
        .dm_w_force_i     (dm_w_force[core]),
        .shared_mmr_req_o (shared_mmr_req[core]),
        .shared_mmr_core_o(shared_mmr_core[core]),
        .shared_mmr_rsp_i (shared_mmr_rsp[core]),
        .dtcm_req_o       (dtcm_chain_req[core+1]),
        .dtcm_ready_i     (dtcm_chain_ready[core+1]),
        .dtcm_rsp_i       (dtcm_chain_rsp[core+1]),
        .dtcm_keep_o      (dtcm_keep[core]),
        .itcm_scrub_en_i  (itcm_scrub_en),
        .dtcm_err_i       (dtcm_err[core]),
        .scrub_cfg_err_i  (scrub_cfg_err[core]),
        .mmr_commit_o     (mmr_commit[core]),
        .mmr_cancel_o     (mmr_cancel[core]),
        .doorbell_i       (doorbell[core]),
        .cluster_cfg_err_i(cluster_cfg_err[core]),
        .refill_req_o     (refill_req[core]),
        .refill_ready_i   (refill_ready[core]),
        .refill_rsp_i     (refill_rsp[core]),
        .load_req_o       (load_req[core]),
        .load_ready_i     (load_ready[core]),
        .load_rsp_i       (load_rsp[core]),
        .store_req_o      (store_req[core]),
        .store_ready_i    (store_ready[core]),
        .store_rsp_i      (store_rsp[core]),
        .store_err_i      (store_err[core]),
        .itcm_dma_req_i   (itcm_dma_req[core]),
        .itcm_dma_ready_o (itcm_dma_ready[core]),
        .itcm_dma_rsp_o   (itcm_dma_rsp[core]),
        .dtcm_dma_req_i   (dtcm_chain_req[core]),
        .dtcm_dma_ready_o (dtcm_chain_ready[core]),
        .dtcm_dma_rsp_o   (dtcm_chain_rsp[core]),
        .slave_mmr_req_i  (slave_mmr_req[core]),
        .slave_mmr_gnt_o  (slave_mmr_gnt[core]),
        .mmr_rsp_o        (mmr_rsp[core]),
        .dbg_cmd_valid_i  (dbg_cmd_valid[core]),
        .dbg_cmd_i        (dbg_cmd),
        .dbg_cmd_done_o   (dbg_cmd_done[core]),
        .dbg_rsp_o        (dbg_rsp[core]),
        .group_halt_i     (group_halt[core]),
        .group_halted_o   (group_halted[core]),
        .core_idle_o      (core_idle_o[core]),
        .halted_o         (halted_o[core]),
        .err_nmi_o        (err_nmi_o[core]),
        .reset_req_o      (tile_reset_req[core]),
        .trace_o          (trace_o[core])
    );

    // each grouped core follows the halt of the other
    assign group_halt[core] = CORES > 1 && group_halted[CORES-1-core];
  end

  assign reset_req_o = |tile_reset_req && port_rst_n;

  // ---------------------------------------------------------------------------
  // SHARED REGISTERS
  // ---------------------------------------------------------------------------
  // The DTCM's register block answers the rest of each core's window. Errors found by the
  // scrubber, DMA or debug and the parity events of shared registers go to core 0.
  mmr_req_t   [CORES-1:0] dmem_mmr_req;
  mmr_rsp_t   [CORES-1:0] dmem_mmr_rsp;
  err_event_t             dmem_cfg_err;
  err_event_t             cluster_regs_err;

  always_comb begin
    scrub_cfg_err      = '0;
    scrub_cfg_err[0]   = dmem_cfg_err;
    cluster_cfg_err    = '0;
    cluster_cfg_err[0] = cluster_regs_err;
  end

  if (CORES > 1) begin : gen_cluster_regs
    logic     [CORES-1:0] cluster_hit;
    mmr_req_t [CORES-1:0] cluster_core_req;
    mmr_rsp_t [CORES-1:0] cluster_core_rsp;
    mmr_req_t [CORES-1:0] cluster_bus_req;
    mmr_rsp_t [CORES-1:0] cluster_bus_rsp;

    always_comb begin
      for (int unsigned core = 0; core < CORES; core++) begin
        cluster_hit[core] = shared_mmr_req[core].addr[15:4] == MmrClusterBase[15:4];
        dmem_mmr_req[core] = shared_mmr_req[core];
        dmem_mmr_req[core].valid = shared_mmr_req[core].valid && !cluster_hit[core];
        cluster_core_req[core] = shared_mmr_req[core];
        cluster_core_req[core].valid = shared_mmr_req[core].valid && cluster_hit[core] &&
            shared_mmr_core[core];
        // the bus port carries nothing of a core access, whose pair it does not take
        cluster_bus_req[core] = '0;
        if (cluster_hit[core] && !shared_mmr_core[core]) begin
          cluster_bus_req[core] = shared_mmr_req[core];
        end
        if (!cluster_hit[core]) begin
          shared_mmr_rsp[core] = dmem_mmr_rsp[core];
        end else if (shared_mmr_core[core]) begin
          shared_mmr_rsp[core] = cluster_core_rsp[core];
        end else begin
          shared_mmr_rsp[core] = cluster_bus_rsp[core];
        end
      end
    end

    hii_cluster_regs #(
        .CORES(CORES)
    ) u_cluster_regs (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .core_mmr_req_i(cluster_core_req),
        .core_mmr_rsp_o(cluster_core_rsp),
        .core_commit_i (mmr_commit),
        .core_cancel_i (mmr_cancel),
        .bus_mmr_req_i (cluster_bus_req),
        .bus_mmr_rsp_o (cluster_bus_rsp),
        .doorbell_o    (doorbell),
        .cfg_event_o   (cluster_regs_err)
    );
  end else begin : gen_no_cluster_regs
    // the block's addresses read zero from the DTCM's register block, as every unlisted one
    logic unused_cluster;

    assign unused_cluster   = ^{shared_mmr_core, mmr_commit, mmr_cancel};
    assign dmem_mmr_req     = shared_mmr_req;
    assign shared_mmr_rsp   = dmem_mmr_rsp;
    assign doorbell         = '0;
    assign cluster_regs_err = '0;
  end

  // ---------------------------------------------------------------------------
  // DTCM
  // ---------------------------------------------------------------------------
  hii_dmem #(
      .DTCM_WORDS(DtcmWords),
      .BANKS     (DTCM_BANKS),
      .CORES     (CORES)
  ) u_dmem (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .ram_rst_ni     (ram_rst_n),
      .rd_b_i         (dm_rd_b),
      .rd_c_i         (dm_rd_c),
      .rd_d_i         (dm_rd_d),
      .ac1_valid_i    (dm_ac1_valid),
      .ac1_advance_i  (dm_ac1_advance),
      .ac1_hold_o     (dm_ac1_hold),
      .ac2_advance_i  (dm_ac2_advance),
      .r_advance_i    (dm_r_advance),
      .flush_i        (dm_flush),
      .rdata_b_o      (dm_rdata_b),
      .rdata_c_o      (dm_rdata_c),
      .rdata_d_o      (dm_rdata_d),
      .wr_e_i         (dm_wr_e),
      .wr_f_i         (dm_wr_f),
      .w_hold_o       (dm_w_hold),
      .w_force_o      (dm_w_force),
      .banks_i        (dm_banks),
      .ext_req_i      (dtcm_chain_req[CORES]),
      .ext_ready_o    (dtcm_chain_ready[CORES]),
      .ext_rsp_o      (dtcm_chain_rsp[CORES]),
      .ext_keep_i     (dtcm_keep[CORES-1]),
      .mmr_req_i      (dmem_mmr_req),
      .mmr_rsp_o      (dmem_mmr_rsp),
      .itcm_scrub_en_o(itcm_scrub_en),
      .err_event_o    (dtcm_err),
      .cfg_event_o    (dmem_cfg_err)
  );

  // ---------------------------------------------------------------------------
  // AXI MASTER
  // ---------------------------------------------------------------------------
  logic master_awvalid;
  logic master_wvalid;
  logic master_arvalid;

  assign m_axi_awvalid_o = master_awvalid && port_rst_n;
  assign m_axi_wvalid_o  = master_wvalid && port_rst_n;
  assign m_axi_arvalid_o = master_arvalid && port_rst_n;

  hii_axi_master #(
      .CORES(CORES)
  ) u_axi_master (
      .clk_i          (clk_i),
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
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awvalid_o(master_awvalid),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (master_wvalid),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arvalid_o(master_arvalid),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

  // ---------------------------------------------------------------------------
  // SYSTEM SLAVE
  // ---------------------------------------------------------------------------
  logic slave_awready;
  logic slave_wready;
  logic slave_bvalid;
  logic slave_arready;
  logic slave_rvalid;

  assign s_axi_awready_o = slave_awready && port_rst_n;
  assign s_axi_wready_o  = slave_wready && port_rst_n;
  assign s_axi_bvalid_o  = slave_bvalid && port_rst_n;
  assign s_axi_arready_o = slave_arready && port_rst_n;
  assign s_axi_rvalid_o  = slave_rvalid && port_rst_n;

  hii_sys_slave #(
      .CORES     (CORES),
      .ITCM_WORDS(ItcmWords),
      .DTCM_WORDS(DtcmWords)
  ) u_sys_slave (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .s_axi_awid_i   (s_axi_awid_i),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_awlen_i  (s_axi_awlen_i),
      .s_axi_awsize_i (s_axi_awsize_i),
      .s_axi_awburst_i(s_axi_awburst_i),
      .s_axi_awcache_i(s_axi_awcache_i),
      .s_axi_awprot_i (s_axi_awprot_i),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(slave_awready),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_wlast_i  (s_axi_wlast_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (slave_wready),
      .s_axi_bid_o    (s_axi_bid_o),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .s_axi_bvalid_o (slave_bvalid),
      .s_axi_bready_i (s_axi_bready_i),
      .s_axi_arid_i   (s_axi_arid_i),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_arlen_i  (s_axi_arlen_i),
      .s_axi_arsize_i (s_axi_arsize_i),
      .s_axi_arburst_i(s_axi_arburst_i),
      .s_axi_arcache_i(s_axi_arcache_i),
      .s_axi_arprot_i (s_axi_arprot_i),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(slave_arready),
      .s_axi_rid_o    (s_axi_rid_o),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .s_axi_rlast_o  (s_axi_rlast_o),
      .s_axi_rvalid_o (slave_rvalid),
      .s_axi_rready_i (s_axi_rready_i),
      .itcm_req_o     (itcm_dma_req),
      .itcm_ready_i   (itcm_dma_ready),
      .itcm_rsp_i     (itcm_dma_rsp),
      .dtcm_req_o     (dtcm_chain_req[0]),
      .dtcm_ready_i   (dtcm_chain_ready[0]),
      .dtcm_rsp_i     (dtcm_chain_rsp[0]),
      .mmr_req_o      (slave_mmr_req),
      .mmr_gnt_i      (slave_mmr_gnt),
      .mmr_rsp_i      (mmr_rsp)
  );

  // ---------------------------------------------------------------------------
  // DEBUG TRANSPORT
  // ---------------------------------------------------------------------------
  logic                  [CORES-1:0]                            dbg_update;
  hii_dbg_pkg::dbg_cmd_t                                        dbg_tck_cmd;
  logic                  [CORES-1:0][hii_dbg_pkg::CmdWidth-1:0] dbg_capture;

  // The TAP and the TCK side of the crossing take trst_ni without a synchronizer, so the
  // first TCK edge after its release moves the TAP. The host holds TCK still around the
  // release, which is why the release is not timed.
  hii_jtag_tap #(
      .CORES(CORES)
  ) u_jtag_tap (
      .tck_i        (tck_i),
      .trst_ni      (trst_ni),
      .tms_i        (tms_i),
      .tdi_i        (tdi_i),
      .tdo_o        (tdo_o),
      .tdo_oe_o     (tdo_oe_o),
      .dbg_capture_i(dbg_capture),
      .dbg_update_o (dbg_update),
      .dbg_cmd_o    (dbg_tck_cmd)
  );

  hii_dbg_cdc #(
      .CORES(CORES)
  ) u_dbg_cdc (
      .tck_i      (tck_i),
      .tck_rst_ni (trst_ni),
      .update_i   (dbg_update),
      .cmd_i      (dbg_tck_cmd),
      .capture_o  (dbg_capture),
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .port_rst_ni(port_rst_n),
      .cmd_valid_o(dbg_cmd_valid),
      .cmd_o      (dbg_cmd),
      .cmd_done_i (dbg_cmd_done),
      .rsp_i      (dbg_rsp)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HII_ASSERT_INIT(CoresRange_A, CORES >= 1 && CORES <= MaxCores)
  `HII_ASSERT_INIT(ItcmSizeRange_A, ITCM_KB >= 8 && ITCM_KB <= 64)
  `HII_ASSERT_INIT(DtcmSizeRange_A, DTCM_KB >= 16 && DTCM_KB <= 64)
  `HII_ASSERT_INIT(BanksRange_A, DTCM_BANKS >= 8 && DTCM_BANKS <= 16)
  `HII_ASSERT_INIT(IcacheSizeRange_A, ICACHE_KB >= 4 && ICACHE_KB <= 16)
  `HII_ASSERT_INIT(IrqLinesRange_A, IRQ_LINES >= 8 && IRQ_LINES <= 64)

endmodule
