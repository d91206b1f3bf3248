// One core with its private memories, cache, external data unit and control units.
`include "hii_assert.svh"

module hii_tile
  import hii_pkg::*;
  import hii_axi_pkg::*;
  import hii_core_pkg::*;
#(
    parameter int unsigned CORES      = 1,      // cores of the complex, 2 for the cluster build
    parameter int unsigned ITCM_WORDS = 8192,
    parameter int unsigned DTCM_WORDS = 32768,
    parameter int unsigned DTCM_BANKS = 16,
    parameter int unsigned ICACHE_KB  = 8,
    parameter int unsigned IRQ_LINES  = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ram_rst_ni,  // early reset, for the RAM enable gates only
    input logic dbg_rst_ni,
    input logic test_en_i,
    input logic fetch_en_i,
    input pc_t boot_addr_i,
    input logic [IRQ_LINES-1:0] irq_i,
    // DTCM core ports
    output dm_read_t dm_rd_b_o,
    output dm_read_t dm_rd_c_o,
    output dm_read_t dm_rd_d_o,
    output logic dm_ac1_valid_o,
    output logic dm_ac1_advance_o,
    output logic dm_ac2_advance_o,
    output logic dm_r_advance_o,
    output logic dm_flush_o,
    input logic dm_ac1_hold_i,
    input dm_rdata_t dm_rdata_b_i,
    input dm_rdata_t dm_rdata_c_i,
    input dm_rdata_t dm_rdata_d_i,
    output dm_write_t dm_wr_e_o,
    output dm_write_t dm_wr_f_o,
    output dm_banks_t dm_banks_o,
    input logic dm_w_hold_i,
    input logic dm_w_force_i,
    // DTCM register block, debug and DMA port, scrubber and errors
    output mmr_req_t shared_mmr_req_o,
    output logic shared_mmr_core_o,
    input mmr_rsp_t shared_mmr_rsp_i,
    output tcm_req_t dtcm_req_o,
    input logic dtcm_ready_i,
    input tcm_rsp_t dtcm_rsp_i,
    output logic dtcm_keep_o,
    input logic itcm_scrub_en_i,
    input err_event_t dtcm_err_i,
    input err_event_t scrub_cfg_err_i,
    // cluster registers
    output logic mmr_commit_o,
    output logic mmr_cancel_o,
    input logic doorbell_i,
    input err_event_t cluster_cfg_err_i,
    // AXI master
    output axi_refill_req_t refill_req_o,
    input logic refill_ready_i,
    input axi_refill_rsp_t refill_rsp_i,
    output axi_load_req_t load_req_o,
    input logic load_ready_i,
    input axi_load_rsp_t load_rsp_i,
    output axi_store_req_t store_req_o,
    input logic store_ready_i,
    input axi_store_rsp_t store_rsp_i,
    input err_event_t store_err_i,
    // system slave
    input tcm_req_t itcm_dma_req_i,
    output logic itcm_dma_ready_o,
    output tcm_rsp_t itcm_dma_rsp_o,
    input tcm_req_t dtcm_dma_req_i,
    output logic dtcm_dma_ready_o,
    output tcm_rsp_t dtcm_dma_rsp_o,
    input mmr_req_t slave_mmr_req_i,
    output logic slave_mmr_gnt_o,
    output mmr_rsp_t mmr_rsp_o,
    // debug crossing
    input logic dbg_cmd_valid_i,
    input hii_dbg_pkg::dbg_cmd_t dbg_cmd_i,
    output logic dbg_cmd_done_o,
    output hii_dbg_pkg::dbg_rsp_t dbg_rsp_o,
    input logic group_halt_i,
    output logic group_halted_o,
    // status
    output logic core_idle_o,
    output logic halted_o,
    output logic err_nmi_o,
    output logic reset_req_o,
    output trace_t trace_o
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
  logic                         icache_cancel;
  logic                         icache_wait;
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
  ifetch_req_t                  core_itcm_fault;
  logic                         itcm_fault_ack;
  xld_req_t                     xld_req;
  xld_rsp_t                     xld_rsp;
  logic                         xld_keep;
  kept_level_t                  xld_keep_level;
  xld_commit_t                  xld_commit;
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
      .ITCM_WORDS(ITCM_WORDS),
      .DTCM_WORDS(DTCM_WORDS),
      .DTCM_BANKS(DTCM_BANKS),
      .CLUSTER   (CORES > 1)
  ) u_core (
      .clk_i           (core_clk),
      .rst_ni          (rst_ni),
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
      .icache_cancel_o (icache_cancel),
      .icache_wait_i   (icache_wait),
      .dm_rd_b_o       (dm_rd_b_o),
      .dm_rd_c_o       (dm_rd_c_o),
      .dm_rd_d_o       (dm_rd_d_o),
      .dm_ac1_valid_o  (dm_ac1_valid_o),
      .dm_ac1_advance_o(dm_ac1_advance_o),
      .dm_ac2_advance_o(dm_ac2_advance_o),
      .dm_r_advance_o  (dm_r_advance_o),
      .dm_flush_o      (dm_flush_o),
      .dm_ac1_hold_i   (dm_ac1_hold_i),
      .dm_rdata_b_i    (dm_rdata_b_i),
      .dm_rdata_c_i    (dm_rdata_c_i),
      .dm_rdata_d_i    (dm_rdata_d_i),
      .dm_wr_e_o       (dm_wr_e_o),
      .dm_wr_f_o       (dm_wr_f_o),
      .dm_banks_o      (dm_banks_o),
      .dm_w_hold_i     (dm_w_hold_i),
      .dm_w_force_i    (dm_w_force_i),
      .mmr_req_o       (core_mmr_req),
      .mmr_rsp_i       (mmr_rsp),
      .mmr_commit_o    (mmr_commit_o),
      .mmr_cancel_o    (mmr_cancel_o),
      .xld_req_o       (xld_req),
      .xld_rsp_i       (xld_rsp),
      .xld_keep_o      (xld_keep),
      .xld_keep_level_o(xld_keep_level),
      .xld_commit_o    (xld_commit),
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
      .itcm_fault_o    (core_itcm_fault),
      .itcm_fault_ack_i(itcm_fault_ack),
      .trace_o         (trace_o)
  );

  // ---------------------------------------------------------------------------
  // ITCM
  // ---------------------------------------------------------------------------
  tcm_req_t   itcm_ext_req;
  logic       itcm_ext_ready;
  tcm_rsp_t   itcm_ext_rsp;
  logic       itcm_ext_keep;
  err_event_t itcm_err;

  hii_itcm #(
      .ITCM_WORDS(ITCM_WORDS)
  ) u_itcm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ram_rst_ni (ram_rst_ni),
      .fetch_req_i(itcm_req),
      .fetch_gnt_o(itcm_gnt),
      .fetch_rsp_o(itcm_rsp),
      .ext_req_i  (itcm_ext_req),
      .ext_ready_o(itcm_ext_ready),
      .ext_rsp_o  (itcm_ext_rsp),
      .ext_keep_i (itcm_ext_keep),
      .scrub_en_i (itcm_scrub_en_i),
      .fault_req_i(core_itcm_fault),
      .fault_ack_o(itcm_fault_ack),
      .err_event_o(itcm_err)
  );

  assign itcm_ext_busy = itcm_ext_req.valid;

  // ---------------------------------------------------------------------------
  // INSTRUCTION CACHE
  // ---------------------------------------------------------------------------
  mmr_req_t   cache_mmr_req;
  mmr_rsp_t   cache_mmr_rsp;
  err_event_t cache_err;
  err_event_t axi_err;
  err_event_t icctrl_err;
  err_event_t xpage_err;
  mmr_req_t   xmem_mmr_req;
  mmr_rsp_t   xmem_mmr_rsp;

  hii_icache #(
      .ICACHE_KB(ICACHE_KB)
  ) u_icache (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ram_rst_ni    (ram_rst_ni),
      .fetch_req_i   (icache_req),
      .fetch_user_i  (icache_user),
      .fetch_gnt_o   (icache_gnt),
      .fetch_rsp_o   (icache_rsp),
      .fetch_cancel_i(icache_cancel),
      .fetch_wait_o  (icache_wait),
      .inval_i       (icache_inval),
      .mmr_req_i     (cache_mmr_req),
      .mmr_rsp_o     (cache_mmr_rsp),
      .refill_req_o  (refill_req_o),
      .refill_ready_i(refill_ready_i),
      .refill_rsp_i  (refill_rsp_i),
      .err_event_o   (cache_err),
      .cfg_event_o   (icctrl_err)
  );

  // ---------------------------------------------------------------------------
  // EXTERNAL DATA UNIT
  // ---------------------------------------------------------------------------
  // The unit merges its load errors with the master's store errors into the AXI source.
  hii_xmem u_xmem (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mmr_req_i      (xmem_mmr_req),
      .mmr_rsp_o      (xmem_mmr_rsp),
      .st_req_i       (xst_req),
      .st_free_o      (xst_free),
      .idle_o         (xmem_idle),
      .ld_req_i       (xld_req),
      .ld_rsp_o       (xld_rsp),
      .ld_keep_i      (xld_keep),
      .ld_keep_level_i(xld_keep_level),
      .ld_commit_i    (xld_commit),
      .load_req_o     (load_req_o),
      .load_ready_i   (load_ready_i),
      .load_rsp_i     (load_rsp_i),
      .store_req_o    (store_req_o),
      .store_ready_i  (store_ready_i),
      .store_rsp_i    (store_rsp_i),
      .store_err_i    (store_err_i),
      .err_event_o    (axi_err),
      .page_bad_o     (xpage_bad),
      .cfg_event_o    (xpage_err)
  );

  // ---------------------------------------------------------------------------
  // REGISTER BUS
  // ---------------------------------------------------------------------------
  // The core's register accesses cannot wait, so debug and then the slave take the bus
  // only in cycles the core leaves free.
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

  assign dbg_mmr_gnt = dbg_mmr_req.valid && !core_mmr_req.valid;
  assign slave_mmr_gnt_o = slave_mmr_req_i.valid && !core_mmr_req.valid && !dbg_mmr_req.valid;

  always_comb begin
    if (core_mmr_req.valid) begin
      unit_mmr_req = core_mmr_req;
    end else if (dbg_mmr_req.valid) begin
      unit_mmr_req = dbg_mmr_req;
    end else begin
      unit_mmr_req = slave_mmr_req_i;
    end
  end

  // UNIT DECODE
  // Everything else in the window goes out to the DTCM's register block.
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
    shared_mmr_req_o = unit_mmr_req;
    shared_mmr_req_o.valid = unit_mmr_req.valid && !(unit_mmr_intc || unit_mmr_mpu ||
        unit_mmr_err || unit_mmr_dbg || unit_mmr_xmem || unit_mmr_cache);
  end

  always_comb begin
    unique case (1'b1)
      unit_mmr_intc:  mmr_rsp = intc_mmr_rsp;
      unit_mmr_mpu:   mmr_rsp = mpu_mmr_rsp;
      unit_mmr_err:   mmr_rsp = err_mmr_rsp;
      unit_mmr_dbg:   mmr_rsp = cnt_mmr_rsp;
      unit_mmr_xmem:  mmr_rsp = xmem_mmr_rsp;
      unit_mmr_cache: mmr_rsp = cache_mmr_rsp;
      default:        mmr_rsp = shared_mmr_rsp_i;
    endcase
  end

  assign mmr_rsp_o = mmr_rsp;
  assign shared_mmr_core_o = core_mmr_req.valid;

  // PAIR ACCESSES
  // Only the core makes 32-bit accesses, and a pair stays in one block because every
  // block starts at an even address.
  `HII_ASSERT(MmrPairFromCore_A, unit_mmr_req.valid && unit_mmr_req.pair |-> core_mmr_req.valid,
              clk_i, rst_ni)
  `HII_ASSERT(MmrPairEven_A, unit_mmr_req.valid && unit_mmr_req.pair |-> !unit_mmr_req.addr[0],
              clk_i, rst_ni)
  `HII_ASSERT(MmrSingleHighZero_A,
              unit_mmr_req.valid && !unit_mmr_req.pair |-> mmr_rsp.rdata_hi == '0, clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // ERROR UNIT
  // ---------------------------------------------------------------------------
  err_event_t [ErrSources-1:0] err_events;
  err_event_t                  mpu_err;
  err_event_t                  icfg_err;
  err_event_t                  dbg_cfg_err;

  always_comb begin
    err_events                = '0;
    err_events[ErrSrcItcm]    = itcm_err;
    err_events[ErrSrcDtcm]    = dtcm_err_i;
    err_events[ErrSrcCore]    = core_err;
    err_events[ErrSrcCache]   = cache_err;
    err_events[ErrSrcAxi]     = axi_err;
    err_events[ErrSrcMpu]     = mpu_err;
    err_events[ErrSrcIcfg]    = icfg_err;
    err_events[ErrSrcXpage]   = xpage_err;
    err_events[ErrSrcIcctrl]  = icctrl_err;
    err_events[ErrSrcScrub]   = scrub_cfg_err_i;
    err_events[ErrSrcDbg]     = dbg_cfg_err;
    err_events[ErrSrcCluster] = cluster_cfg_err_i;
  end

  hii_err_unit #(
      .DTCM_BANKS(DTCM_BANKS)
  ) u_err_unit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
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
      .IRQ_LINES(IRQ_LINES),
      .DOORBELL (CORES > 1)
  ) u_intc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .irq_i      (irq_i),
      .doorbell_i (doorbell_i),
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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
      .rst_ni      (rst_ni),
      .mmr_req_i   (mpu_mmr_req),
      .mmr_rsp_o   (mpu_mmr_rsp),
      .cfg_o       (mpu_cfg),
      .region_bad_o(mpu_region_bad),
      .event_o     (mpu_err)
  );

  // ---------------------------------------------------------------------------
  // DEBUG
  // ---------------------------------------------------------------------------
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

  hii_dbg #(
      .CORES     (CORES),
      .ITCM_WORDS(ITCM_WORDS),
      .DTCM_WORDS(DTCM_WORDS)
  ) u_dbg (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dbg_rst_ni     (dbg_rst_ni),
      .cmd_valid_i    (dbg_cmd_valid_i),
      .cmd_i          (dbg_cmd_i),
      .cmd_done_o     (dbg_cmd_done_o),
      .rsp_o          (dbg_rsp_o),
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
      .group_halt_i   (group_halt_i),
      .halted_o       (group_halted_o),
      .cfg_event_o    (dbg_cfg_err)
  );

  hii_dbg_arb u_itcm_dbg_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .dbg_req_i  (dbg_itcm_req),
      .dbg_ready_o(dbg_itcm_ready),
      .dbg_rsp_o  (dbg_itcm_rsp),
      .dma_req_i  (itcm_dma_req_i),
      .dma_ready_o(itcm_dma_ready_o),
      .dma_rsp_o  (itcm_dma_rsp_o),
      .mem_req_o  (itcm_ext_req),
      .mem_ready_i(itcm_ext_ready),
      .mem_rsp_i  (itcm_ext_rsp),
      .mem_keep_o (itcm_ext_keep)
  );

  hii_dbg_arb u_dmem_dbg_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .dbg_req_i  (dbg_dmem_req),
      .dbg_ready_o(dbg_dmem_ready),
      .dbg_rsp_o  (dbg_dmem_rsp),
      .dma_req_i  (dtcm_dma_req_i),
      .dma_ready_o(dtcm_dma_ready_o),
      .dma_rsp_o  (dtcm_dma_rsp_o),
      .mem_req_o  (dtcm_req_o),
      .mem_ready_i(dtcm_ready_i),
      .mem_rsp_i  (dtcm_rsp_i),
      .mem_keep_o (dtcm_keep_o)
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

endmodule
