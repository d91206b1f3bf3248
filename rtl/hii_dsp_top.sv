// Hiiumaa-DSP core complex: core, tightly coupled memories and the system ports.
`include "hii_assert.svh"

module hii_dsp_top
  import hii_pkg::*;
  import hii_axi_pkg::*;
  import hii_core_pkg::*;
#(
    parameter int unsigned ITCM_KB    = 32,
    parameter int unsigned DTCM_KB    = 64,
    parameter int unsigned DTCM_BANKS = 16,
    parameter int unsigned ICACHE_KB  = 8,
    parameter int unsigned IRQ_LINES  = 32
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   fetch_en_i,
    input  pc_t                    boot_addr_i,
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
    output logic                   core_idle_o,
    output logic                   halted_o,
    output logic                   err_nmi_o,
    output logic                   reset_req_o,
    output trace_t                 trace_o
);

  localparam int unsigned ItcmWords = ITCM_KB * 1024 / 4;
  localparam int unsigned DtcmWords = DTCM_KB * 512;

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  logic rst_n;

  hii_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ---------------------------------------------------------------------------
  // CORE
  // ---------------------------------------------------------------------------
  logic                         core_clk;
  logic                         core_asleep;
  irq_offer_t                   irq_offer;
  irq_answer_t                  irq_answer;
  logic                         irq_wake;
  ifetch_req_t                  itcm_req;
  logic                         itcm_gnt;
  ifetch_rsp_t                  itcm_rsp;
  ifetch_req_t                  icache_req;
  logic                         icache_user;
  logic                         icache_inval;
  logic                         icache_gnt;
  ifetch_rsp_t                  icache_rsp;
  dm_read_t                     dm_rd_b;
  dm_read_t                     dm_rd_c;
  dm_read_t                     dm_rd_d;
  logic                         dm_ac1_valid;
  logic                         dm_ac1_advance;
  logic                         dm_ac2_advance;
  logic                         dm_r_advance;
  logic                         dm_flush;
  logic                         dm_ac1_hold;
  dm_rdata_t                    dm_rdata_b;
  dm_rdata_t                    dm_rdata_c;
  dm_rdata_t                    dm_rdata_d;
  dm_write_t                    dm_wr_e;
  dm_write_t                    dm_wr_f;
  logic                         dm_w_hold;
  logic                         dm_w_force;
  mmr_req_t                     core_mmr_req;
  mmr_rsp_t                     mmr_rsp;
  logic                         nmi_req;
  logic                         core_halted;
  logic                         core_dbg_wake;
  logic                         core_d_hold;
  run_req_t                     core_run_req;
  run_rsp_t                     core_run_rsp;
  reg_req_t                     core_reg_req;
  reg_rsp_t                     core_reg_rsp;
  bp_set_t                      core_bp;
  wp_set_t                      core_wp;
  logic                         core_halt_on_reset;
  logic                         nmi_ack;
  err_event_t                   core_err;
  xld_req_t                     xld_req;
  xld_rsp_t                     xld_rsp;
  logic                         xld_keep;
  kept_level_t                  xld_keep_level;
  xst_pair_t                    xst_req;
  xst_free_t                    xst_free;
  logic                         xmem_idle;
  mpu_cfg_t                     mpu_cfg;
  logic        [MpuRegions-1:0] mpu_region_bad;
  logic                         xpage_bad;
  logic                         itcm_ext_busy;  // a slave or debug access to the ITCM is present

  // The core's clock stops while it sleeps with nothing outstanding. The wake
  // comes from flops on clk_i, so the gate opens for the edge that sees it. A
  // debug request held for the core opens it in the same way.
  hii_clock_gate u_core_clock_gate (
      .clk_i    (clk_i),
      .en_i     (!core_asleep || irq_wake || core_dbg_wake),
      .test_en_i(test_en_i),
      .clk_o    (core_clk)
  );

  hii_core #(
      .ITCM_WORDS(ItcmWords),
      .DTCM_WORDS(DtcmWords),
      .DTCM_BANKS(DTCM_BANKS)
  ) u_core (
      .clk_i           (core_clk),
      .rst_ni          (rst_n),
      .fetch_en_i      (fetch_en_i),
      .boot_addr_i     (boot_addr_i),
      .itcm_req_o      (itcm_req),
      .itcm_gnt_i      (itcm_gnt),
      .itcm_rsp_i      (itcm_rsp),
      .itcm_ext_i      (itcm_ext_busy),
      .icache_req_o    (icache_req),
      .icache_user_o   (icache_user),
      .icache_inval_o  (icache_inval),
      .icache_gnt_i    (icache_gnt),
      .icache_rsp_i    (icache_rsp),
      .dm_rd_b_o       (dm_rd_b),
      .dm_rd_c_o       (dm_rd_c),
      .dm_rd_d_o       (dm_rd_d),
      .dm_ac1_valid_o  (dm_ac1_valid),
      .dm_ac1_advance_o(dm_ac1_advance),
      .dm_ac2_advance_o(dm_ac2_advance),
      .dm_r_advance_o  (dm_r_advance),
      .dm_flush_o      (dm_flush),
      .dm_ac1_hold_i   (dm_ac1_hold),
      .dm_rdata_b_i    (dm_rdata_b),
      .dm_rdata_c_i    (dm_rdata_c),
      .dm_rdata_d_i    (dm_rdata_d),
      .dm_wr_e_o       (dm_wr_e),
      .dm_wr_f_o       (dm_wr_f),
      .dm_w_hold_i     (dm_w_hold),
      .dm_w_force_i    (dm_w_force),
      .mmr_req_o       (core_mmr_req),
      .mmr_rsp_i       (mmr_rsp),
      .xld_req_o       (xld_req),
      .xld_rsp_i       (xld_rsp),
      .xld_keep_o      (xld_keep),
      .xld_keep_level_o(xld_keep_level),
      .xst_req_o       (xst_req),
      .xst_free_i      (xst_free),
      .xmem_idle_i     (xmem_idle),
      .mpu_cfg_i       (mpu_cfg),
      .mpu_region_bad_i(mpu_region_bad),
      .xpage_bad_i     (xpage_bad),
      .irq_offer_i     (irq_offer),
      .irq_answer_o    (irq_answer),
      .irq_wake_i      (irq_wake),
      .core_idle_o     (core_asleep),
      .run_req_i       (core_run_req),
      .run_rsp_o       (core_run_rsp),
      .reg_req_i       (core_reg_req),
      .reg_rsp_o       (core_reg_rsp),
      .bp_i            (core_bp),
      .wp_i            (core_wp),
      .halt_on_reset_i (core_halt_on_reset),
      .halted_o        (core_halted),
      .d_hold_o        (core_d_hold),
      .err_event_o     (core_err),
      .trace_o         (trace_o)
  );

  // ---------------------------------------------------------------------------
  // MEMORIES
  // ---------------------------------------------------------------------------
  logic       itcm_scrub_en;
  tcm_req_t   itcm_ext_req;
  logic       itcm_ext_ready;
  tcm_rsp_t   itcm_ext_rsp;
  logic       itcm_ext_keep;
  err_event_t itcm_err;
  tcm_req_t   dmem_ext_req;
  logic       dmem_ext_ready;
  tcm_rsp_t   dmem_ext_rsp;
  logic       dmem_ext_keep;
  tcm_req_t   itcm_dma_req;
  logic       itcm_dma_ready;
  tcm_rsp_t   itcm_dma_rsp;
  tcm_req_t   dmem_dma_req;
  logic       dmem_dma_ready;
  tcm_rsp_t   dmem_dma_rsp;
  err_event_t dmem_err;
  err_event_t scrub_cfg_err;
  mmr_req_t   dmem_mmr_req;
  mmr_rsp_t   dmem_mmr_rsp;

  hii_itcm #(
      .ITCM_WORDS(ItcmWords)
  ) u_itcm (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .fetch_req_i(itcm_req),
      .fetch_gnt_o(itcm_gnt),
      .fetch_rsp_o(itcm_rsp),
      .ext_req_i  (itcm_ext_req),
      .ext_ready_o(itcm_ext_ready),
      .ext_rsp_o  (itcm_ext_rsp),
      .ext_keep_i (itcm_ext_keep),
      .scrub_en_i (itcm_scrub_en),
      .err_event_o(itcm_err)
  );

  assign itcm_ext_busy = itcm_ext_req.valid;

  hii_dmem #(
      .DTCM_WORDS(DtcmWords),
      .BANKS     (DTCM_BANKS)
  ) u_dmem (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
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
      .ext_req_i      (dmem_ext_req),
      .ext_ready_o    (dmem_ext_ready),
      .ext_rsp_o      (dmem_ext_rsp),
      .ext_keep_i     (dmem_ext_keep),
      .mmr_req_i      (dmem_mmr_req),
      .mmr_rsp_o      (dmem_mmr_rsp),
      .itcm_scrub_en_o(itcm_scrub_en),
      .err_event_o    (dmem_err),
      .cfg_event_o    (scrub_cfg_err)
  );

  // ---------------------------------------------------------------------------
  // INSTRUCTION CACHE AND AXI MASTER
  // ---------------------------------------------------------------------------
  mmr_req_t        cache_mmr_req;
  mmr_rsp_t        cache_mmr_rsp;
  axi_refill_req_t refill_req;
  logic            refill_ready;
  axi_refill_rsp_t refill_rsp;
  err_event_t      cache_err;
  err_event_t      store_err;
  err_event_t      axi_err;
  err_event_t      icctrl_err;
  err_event_t      xpage_err;
  axi_load_req_t   load_req;
  logic            load_ready;
  axi_load_rsp_t   load_rsp;
  axi_store_req_t  store_req;
  logic            store_ready;
  axi_store_rsp_t  store_rsp;
  mmr_req_t        xmem_mmr_req;
  mmr_rsp_t        xmem_mmr_rsp;

  hii_icache #(
      .ICACHE_KB(ICACHE_KB)
  ) u_icache (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .fetch_req_i   (icache_req),
      .fetch_user_i  (icache_user),
      .fetch_gnt_o   (icache_gnt),
      .fetch_rsp_o   (icache_rsp),
      .inval_i       (icache_inval),
      .mmr_req_i     (cache_mmr_req),
      .mmr_rsp_o     (cache_mmr_rsp),
      .refill_req_o  (refill_req),
      .refill_ready_i(refill_ready),
      .refill_rsp_i  (refill_rsp),
      .err_event_o   (cache_err),
      .cfg_event_o   (icctrl_err)
  );

  hii_axi_master u_axi_master (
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
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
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
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

  // ---------------------------------------------------------------------------
  // EXTERNAL DATA UNIT
  // ---------------------------------------------------------------------------
  // The unit merges its load errors with the master's store errors into the AXI source.
  hii_xmem u_xmem (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .mmr_req_i      (xmem_mmr_req),
      .mmr_rsp_o      (xmem_mmr_rsp),
      .st_req_i       (xst_req),
      .st_free_o      (xst_free),
      .idle_o         (xmem_idle),
      .ld_req_i       (xld_req),
      .ld_rsp_o       (xld_rsp),
      .ld_keep_i      (xld_keep),
      .ld_keep_level_i(xld_keep_level),
      .load_req_o     (load_req),
      .load_ready_i   (load_ready),
      .load_rsp_i     (load_rsp),
      .store_req_o    (store_req),
      .store_ready_i  (store_ready),
      .store_rsp_i    (store_rsp),
      .store_err_i    (store_err),
      .err_event_o    (axi_err),
      .page_bad_o     (xpage_bad),
      .cfg_event_o    (xpage_err)
  );

  // ---------------------------------------------------------------------------
  // REGISTER BUS
  // ---------------------------------------------------------------------------
  // The core's register accesses cannot wait, so debug and then the slave take the bus
  // only in cycles the core leaves free.
  mmr_req_t slave_mmr_req;
  logic     slave_mmr_gnt;
  mmr_req_t dbg_mmr_req;
  logic     dbg_mmr_gnt;
  mmr_req_t unit_mmr_req;
  logic     unit_mmr_err;
  logic     unit_mmr_cache;
  logic     unit_mmr_dbg;
  logic     unit_mmr_xmem;
  logic     unit_mmr_mpu;
  mmr_req_t err_mmr_req;
  mmr_rsp_t err_mmr_rsp;
  mmr_req_t cnt_mmr_req;
  mmr_rsp_t cnt_mmr_rsp;
  mmr_req_t mpu_mmr_req;
  mmr_rsp_t mpu_mmr_rsp;
  logic     unit_mmr_intc;
  mmr_req_t intc_mmr_req;
  mmr_rsp_t intc_mmr_rsp;

  assign dbg_mmr_gnt   = dbg_mmr_req.valid && !core_mmr_req.valid;
  assign slave_mmr_gnt = slave_mmr_req.valid && !core_mmr_req.valid && !dbg_mmr_req.valid;

  always_comb begin
    if (core_mmr_req.valid) begin
      unit_mmr_req = core_mmr_req;
    end else if (dbg_mmr_req.valid) begin
      unit_mmr_req = dbg_mmr_req;
    end else begin
      unit_mmr_req = slave_mmr_req;
    end
  end

  // UNIT DECODE
  // Everything else in the window is answered by the DTCM's register block.
  assign unit_mmr_mpu = unit_mmr_req.addr[15:7] == MmrMpuBase[15:7];
  assign unit_mmr_err = unit_mmr_req.addr >= MmrErrBase &&
      unit_mmr_req.addr < MmrErrBase + daddr_t'(MmrBlockWords);
  assign unit_mmr_dbg = unit_mmr_req.addr >= MmrDbgBase && unit_mmr_req.addr < MmrXmemBase;
  assign unit_mmr_xmem = unit_mmr_req.addr[15:4] == MmrXmemBase[15:4];
  assign unit_mmr_cache = unit_mmr_req.addr[15:4] == MmrCacheBase[15:4];
  assign unit_mmr_intc = unit_mmr_req.addr[15:7] == MmrIntcBase[15:7];

  always_comb begin
    mpu_mmr_req = unit_mmr_req;
    mpu_mmr_req.valid = unit_mmr_req.valid && unit_mmr_mpu;
    err_mmr_req = unit_mmr_req;
    err_mmr_req.valid = unit_mmr_req.valid && unit_mmr_err;
    cnt_mmr_req = unit_mmr_req;
    cnt_mmr_req.valid = unit_mmr_req.valid && unit_mmr_dbg;
    xmem_mmr_req = unit_mmr_req;
    xmem_mmr_req.valid = unit_mmr_req.valid && unit_mmr_xmem;
    cache_mmr_req = unit_mmr_req;
    cache_mmr_req.valid = unit_mmr_req.valid && unit_mmr_cache;
    intc_mmr_req = unit_mmr_req;
    intc_mmr_req.valid = unit_mmr_req.valid && unit_mmr_intc;
    dmem_mmr_req = unit_mmr_req;
    dmem_mmr_req.valid  = unit_mmr_req.valid && !(unit_mmr_intc || unit_mmr_mpu || unit_mmr_err ||
        unit_mmr_dbg || unit_mmr_xmem || unit_mmr_cache);
  end

  always_comb begin
    unique case (1'b1)
      unit_mmr_intc:  mmr_rsp = intc_mmr_rsp;
      unit_mmr_mpu:   mmr_rsp = mpu_mmr_rsp;
      unit_mmr_err:   mmr_rsp = err_mmr_rsp;
      unit_mmr_dbg:   mmr_rsp = cnt_mmr_rsp;
      unit_mmr_xmem:  mmr_rsp = xmem_mmr_rsp;
      unit_mmr_cache: mmr_rsp = cache_mmr_rsp;
      default:        mmr_rsp = dmem_mmr_rsp;
    endcase
  end

  // PAIR ACCESSES
  // Only the core makes 32-bit accesses, and a pair stays in one block because every
  // block starts at an even address.
  `HII_ASSERT(MmrPairFromCore_A, unit_mmr_req.valid && unit_mmr_req.pair |-> core_mmr_req.valid,
              clk_i, rst_n)
  `HII_ASSERT(MmrPairEven_A, unit_mmr_req.valid && unit_mmr_req.pair |-> !unit_mmr_req.addr[0],
              clk_i, rst_n)
  `HII_ASSERT(MmrSingleHighZero_A,
              unit_mmr_req.valid && !unit_mmr_req.pair |-> mmr_rsp.rdata_hi == '0, clk_i, rst_n)

  // ---------------------------------------------------------------------------
  // SYSTEM SLAVE
  // ---------------------------------------------------------------------------
  hii_sys_slave #(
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
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_wlast_i  (s_axi_wlast_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (s_axi_wready_o),
      .s_axi_bid_o    (s_axi_bid_o),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (s_axi_bready_i),
      .s_axi_arid_i   (s_axi_arid_i),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_arlen_i  (s_axi_arlen_i),
      .s_axi_arsize_i (s_axi_arsize_i),
      .s_axi_arburst_i(s_axi_arburst_i),
      .s_axi_arcache_i(s_axi_arcache_i),
      .s_axi_arprot_i (s_axi_arprot_i),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_rid_o    (s_axi_rid_o),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .s_axi_rlast_o  (s_axi_rlast_o),
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (s_axi_rready_i),
      .itcm_req_o     (itcm_dma_req),
      .itcm_ready_i   (itcm_dma_ready),
      .itcm_rsp_i     (itcm_dma_rsp),
      .dtcm_req_o     (dmem_dma_req),
      .dtcm_ready_i   (dmem_dma_ready),
      .dtcm_rsp_i     (dmem_dma_rsp),
      .mmr_req_o      (slave_mmr_req),
      .mmr_gnt_i      (slave_mmr_gnt),
      .mmr_rsp_i      (mmr_rsp)
  );

  // ---------------------------------------------------------------------------
  // ERROR UNIT
  // ---------------------------------------------------------------------------
  err_event_t [ErrSources-1:0] err_events;
  err_event_t                  mpu_err;
  err_event_t                  icfg_err;
  err_event_t                  dbg_cfg_err;

  always_comb begin
    err_events               = '0;
    err_events[ErrSrcItcm]   = itcm_err;
    err_events[ErrSrcDtcm]   = dmem_err;
    err_events[ErrSrcCore]   = core_err;
    err_events[ErrSrcCache]  = cache_err;
    err_events[ErrSrcAxi]    = axi_err;
    err_events[ErrSrcMpu]    = mpu_err;
    err_events[ErrSrcIcfg]   = icfg_err;
    err_events[ErrSrcXpage]  = xpage_err;
    err_events[ErrSrcIcctrl] = icctrl_err;
    err_events[ErrSrcScrub]  = scrub_cfg_err;
    err_events[ErrSrcDbg]    = dbg_cfg_err;
  end

  hii_err_unit #(
      .DTCM_BANKS(DTCM_BANKS)
  ) u_err_unit (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .event_i    (err_events),
      .mmr_req_i  (err_mmr_req),
      .mmr_rsp_o  (err_mmr_rsp),
      .halt_i     (core_halted),
      .nmi_req_o  (nmi_req),
      .nmi_ack_i  (nmi_ack),
      .err_nmi_o  (err_nmi_o),
      .reset_req_o(reset_req_o)
  );

  // ---------------------------------------------------------------------------
  // INTERRUPT CONTROLLER
  // ---------------------------------------------------------------------------
  hii_intc #(
      .IRQ_LINES(IRQ_LINES)
  ) u_intc (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .irq_i      (irq_i),
      .nmi_req_i  (nmi_req),
      .mmr_req_i  (intc_mmr_req),
      .mmr_rsp_o  (intc_mmr_rsp),
      .offer_o    (irq_offer),
      .answer_i   (irq_answer),
      .wake_o     (irq_wake),
      .cfg_event_o(icfg_err)
  );

  assign nmi_ack = irq_answer.ack && irq_answer.nmi;
  // The port follows the core's sleep a cycle later, which keeps the path from the queue
  // through the core's fetch request off the output
  logic core_idle_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      core_idle_q <= 1'b0;
    end else begin
      core_idle_q <= core_asleep;
    end
  end

  assign core_idle_o = core_idle_q;

  // ---------------------------------------------------------------------------
  // MPU
  // ---------------------------------------------------------------------------
  hii_mpu u_mpu (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .mmr_req_i   (mpu_mmr_req),
      .mmr_rsp_o   (mpu_mmr_rsp),
      .cfg_o       (mpu_cfg),
      .region_bad_o(mpu_region_bad),
      .event_o     (mpu_err)
  );

  // ---------------------------------------------------------------------------
  // DEBUG
  // ---------------------------------------------------------------------------
  logic                                                     dbg_rst_n;
  logic                                                     dbg_update;
  hii_dbg_pkg::dbg_cmd_t                                    dbg_tck_cmd;
  logic                      [   hii_dbg_pkg::CmdWidth-1:0] dbg_capture;
  logic                                                     dbg_cmd_valid;
  hii_dbg_pkg::dbg_cmd_t                                    dbg_cmd;
  logic                                                     dbg_cmd_done;
  hii_dbg_pkg::dbg_rsp_t                                    dbg_rsp;
  tcm_req_t                                                 dbg_itcm_req;
  logic                                                     dbg_itcm_ready;
  tcm_rsp_t                                                 dbg_itcm_rsp;
  tcm_req_t                                                 dbg_dmem_req;
  logic                                                     dbg_dmem_ready;
  tcm_rsp_t                                                 dbg_dmem_rsp;
  hii_dbg_pkg::dbg_run_req_t                                dbg_run_req;
  hii_dbg_pkg::dbg_run_rsp_t                                dbg_run_rsp;
  hii_dbg_pkg::dbg_reg_req_t                                dbg_reg_req;
  hii_dbg_pkg::dbg_reg_rsp_t                                dbg_reg_rsp;
  hii_dbg_pkg::dbg_bp_t      [hii_dbg_pkg::Breakpoints-1:0] dbg_bp;
  hii_dbg_pkg::dbg_wp_t      [hii_dbg_pkg::Watchpoints-1:0] dbg_wp;
  logic                                                     dbg_halt_on_reset;

  hii_rst_sync u_dbg_rst_sync (
      .clk_i (clk_i),
      .rst_ni(trst_ni),
      .rst_no(dbg_rst_n)
  );

  // The TAP and the TCK side of the crossing take trst_ni without a synchronizer, so the
  // first TCK edge after its release moves the TAP. The host holds TCK still around the
  // release, which is why the release is not timed.
  hii_jtag_tap u_jtag_tap (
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

  hii_dbg_cdc u_dbg_cdc (
      .tck_i      (tck_i),
      .tck_rst_ni (trst_ni),
      .update_i   (dbg_update),
      .cmd_i      (dbg_tck_cmd),
      .capture_o  (dbg_capture),
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .cmd_valid_o(dbg_cmd_valid),
      .cmd_o      (dbg_cmd),
      .cmd_done_i (dbg_cmd_done),
      .rsp_i      (dbg_rsp)
  );

  hii_dbg #(
      .ITCM_WORDS(ItcmWords),
      .DTCM_WORDS(DtcmWords)
  ) u_dbg (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .dbg_rst_ni     (dbg_rst_n),
      .cmd_valid_i    (dbg_cmd_valid),
      .cmd_i          (dbg_cmd),
      .cmd_done_o     (dbg_cmd_done),
      .rsp_o          (dbg_rsp),
      .itcm_req_o     (dbg_itcm_req),
      .itcm_ready_i   (dbg_itcm_ready),
      .itcm_rsp_i     (dbg_itcm_rsp),
      .dtcm_req_o     (dbg_dmem_req),
      .dtcm_ready_i   (dbg_dmem_ready),
      .dtcm_rsp_i     (dbg_dmem_rsp),
      .mmr_req_o      (dbg_mmr_req),
      .mmr_gnt_i      (dbg_mmr_gnt),
      .mmr_rsp_i      (mmr_rsp),
      .cnt_req_i      (cnt_mmr_req),
      .cnt_rsp_o      (cnt_mmr_rsp),
      .d_hold_i       (core_d_hold),
      .run_req_o      (dbg_run_req),
      .run_rsp_i      (dbg_run_rsp),
      .halted_i       (core_halted),
      .reg_req_o      (dbg_reg_req),
      .reg_rsp_i      (dbg_reg_rsp),
      .bp_o           (dbg_bp),
      .wp_o           (dbg_wp),
      .halt_on_reset_o(dbg_halt_on_reset),
      .cfg_event_o    (dbg_cfg_err)
  );

  hii_dbg_arb u_itcm_dbg_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .dbg_req_i  (dbg_itcm_req),
      .dbg_ready_o(dbg_itcm_ready),
      .dbg_rsp_o  (dbg_itcm_rsp),
      .dma_req_i  (itcm_dma_req),
      .dma_ready_o(itcm_dma_ready),
      .dma_rsp_o  (itcm_dma_rsp),
      .mem_req_o  (itcm_ext_req),
      .mem_ready_i(itcm_ext_ready),
      .mem_rsp_i  (itcm_ext_rsp),
      .mem_keep_o (itcm_ext_keep)
  );

  hii_dbg_arb u_dmem_dbg_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .dbg_req_i  (dbg_dmem_req),
      .dbg_ready_o(dbg_dmem_ready),
      .dbg_rsp_o  (dbg_dmem_rsp),
      .dma_req_i  (dmem_dma_req),
      .dma_ready_o(dmem_dma_ready),
      .dma_rsp_o  (dmem_dma_rsp),
      .mem_req_o  (dmem_ext_req),
      .mem_ready_i(dmem_ext_ready),
      .mem_rsp_i  (dmem_ext_rsp),
      .mem_keep_o (dmem_ext_keep)
  );

  // core run control
  assign core_run_req       = dbg_run_req;
  assign core_reg_req       = dbg_reg_req;
  assign core_bp            = dbg_bp;
  assign core_wp            = dbg_wp;
  assign core_halt_on_reset = dbg_halt_on_reset;
  assign core_dbg_wake      = dbg_run_req.valid || dbg_reg_req.valid;
  assign dbg_run_rsp        = core_run_rsp;
  assign dbg_reg_rsp        = core_reg_rsp;
  assign halted_o           = core_halted;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HII_ASSERT_INIT(ItcmSizeRange_A, ITCM_KB >= 8 && ITCM_KB <= 64)
  `HII_ASSERT_INIT(DtcmSizeRange_A, DTCM_KB >= 16 && DTCM_KB <= 64)
  `HII_ASSERT_INIT(BanksRange_A, DTCM_BANKS >= 8 && DTCM_BANKS <= 16)
  `HII_ASSERT_INIT(IcacheSizeRange_A, ICACHE_KB >= 4 && ICACHE_KB <= 16)
  `HII_ASSERT_INIT(IrqLinesRange_A, IRQ_LINES >= 8 && IRQ_LINES <= 64)

endmodule
