module tb_top #(
    parameter int unsigned ItcmKb = 32,
    parameter int unsigned DtcmKb = 64,
    parameter int unsigned DtcmBanks = 16,
    parameter int unsigned IcacheKb = 8,
    parameter int unsigned IrqLines = 32,
    parameter int unsigned CORES = 1
);

  import hii_pkg::*;
  import hii_iss_pkg::*;
  import tb_image_pkg::*;
  import tb_random_pkg::*;
  import tb_share_pkg::*;
  import hii_axi_pkg::AxiProgBase;

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  localparam int unsigned ItcmBytes = ItcmKb * 1024;
  localparam int unsigned ItcmWords = ItcmBytes / 4;
  localparam int unsigned DtcmWords = DtcmKb * 512;
  localparam int unsigned BankWords = DtcmWords / DtcmBanks;
  localparam int unsigned AddrBits = $clog2(DtcmWords);
  localparam int unsigned PairBits = $clog2(2 * BankWords);
  localparam int unsigned RowBits = $clog2(BankWords);
  localparam int unsigned BankBits = $clog2(DtcmBanks);
  localparam longint unsigned IdleLimit = 200 + IcacheKb * 32;  // covers the sweep after isync
  localparam longint unsigned WakeDelay = 20;  // idle to interrupt line 0
  localparam int unsigned DrainCycles = 20;  // end of the program to the DTCM sweep
  localparam longint unsigned SettleCycles = 128;  // write response to the model taking a DMA write
  localparam longint unsigned ReadSlack = 2;  // cycles before a read request whose values count
  localparam longint unsigned PeerHaltLimit = 2000;  // core 0's halt to the other cores' halts

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND IDLE INPUTS
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  logic   fetch_en;
  logic   irq_line0;
  logic [IrqLines-1:0] irq_source;
  logic [IrqLines-1:0] irq_lines;
  pc_t                 boot_addr = '0;
  trace_t trace;

  // Per-core ports; the names without an index are core 0's
  logic   [CORES-1:0] core_fetch_en;
  pc_t    [CORES-1:0] core_boot_addr;
  trace_t [CORES-1:0] core_trace;
  logic   [CORES-1:0] core_idle_all;
  logic   [CORES-1:0] core_halted;
  logic   [CORES-1:0] core_err_nmi;
  logic   [CORES-1:0] core_held = '0;  // kept from fetching by +hold_core1
  pc_t                peer_boot_addr = '0;
  trace_t [CORES-1:0] peer_trace;  // sampled with core 0's trace, for the other cores' checkers
  event               peer_tick;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Status outputs, not used by these tests
  /* verilator lint_off UNUSEDSIGNAL */
  logic core_idle, halted, err_nmi, reset_req;
  /* verilator lint_on UNUSEDSIGNAL */

  assign core_fetch_en[0] = fetch_en;
  assign core_boot_addr[0] = boot_addr;
  assign trace = core_trace[0];
  assign core_idle = core_idle_all[0];
  assign halted = core_halted[0];
  assign err_nmi = core_err_nmi[0];
  for (genvar k = 1; k < CORES; k++) begin : gen_peer_ports
    assign core_fetch_en[k]  = fetch_en & ~core_held[k];
    assign core_boot_addr[k] = peer_boot_addr;
  end

  // JTAG pins, driven by the JTAG host
  logic tck, tms, tdi, trst_n, tdo, tdo_oe;

  // AXI master, answered by the memory model
  logic m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready;
  logic m_axi_awready, m_axi_wready, m_axi_bvalid, m_axi_arready, m_axi_rvalid;
  logic [3:0] m_axi_awid, m_axi_arid, m_axi_bid, m_axi_rid;
  logic [31:0] m_axi_awaddr, m_axi_araddr;
  logic [7:0] m_axi_awlen, m_axi_arlen;
  logic [2:0] m_axi_awsize, m_axi_arsize, m_axi_awprot, m_axi_arprot;
  logic [1:0] m_axi_awburst, m_axi_arburst, m_axi_bresp, m_axi_rresp;
  logic [3:0] m_axi_awcache, m_axi_arcache;
  logic [63:0] m_axi_wdata, m_axi_rdata;
  logic [7:0] m_axi_wstrb;
  logic m_axi_wlast, m_axi_rlast;

  // AXI slave, driven by the DMA host
  logic [3:0] s_axi_awid, s_axi_arid, s_axi_bid, s_axi_rid;
  logic [31:0] s_axi_awaddr, s_axi_araddr, s_axi_wdata, s_axi_rdata;
  logic [7:0] s_axi_awlen, s_axi_arlen;
  logic [2:0] s_axi_awsize, s_axi_arsize, s_axi_awprot, s_axi_arprot;
  logic [1:0] s_axi_awburst, s_axi_arburst, s_axi_bresp, s_axi_rresp;
  logic [3:0] s_axi_awcache, s_axi_arcache, s_axi_wstrb;
  logic s_axi_awvalid, s_axi_awready, s_axi_wlast, s_axi_wvalid, s_axi_wready;
  logic s_axi_bvalid, s_axi_bready, s_axi_arvalid, s_axi_arready;
  logic s_axi_rlast, s_axi_rvalid, s_axi_rready;

  // The netlist is built at the default parameters and has none
`ifndef TB_GATE
  hii_dsp_top #(
`ifdef TB_CLUSTER
      .CORES     (CORES),
`endif
      .ITCM_KB   (ItcmKb),
      .DTCM_KB   (DtcmKb),
      .DTCM_BANKS(DtcmBanks),
      .ICACHE_KB (IcacheKb),
      .IRQ_LINES (IrqLines)
  ) u_dut (
`else
  hii_dsp_top u_dut (
`endif
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fetch_en_i     (core_fetch_en),
      .boot_addr_i    (core_boot_addr),
      .test_en_i      (1'b0),
      .irq_i          (irq_lines),
      .m_axi_awid_o   (m_axi_awid),
      .m_axi_awaddr_o (m_axi_awaddr),
      .m_axi_awlen_o  (m_axi_awlen),
      .m_axi_awsize_o (m_axi_awsize),
      .m_axi_awburst_o(m_axi_awburst),
      .m_axi_awcache_o(m_axi_awcache),
      .m_axi_awprot_o (m_axi_awprot),
      .m_axi_awvalid_o(m_axi_awvalid),
      .m_axi_awready_i(m_axi_awready),
      .m_axi_wdata_o  (m_axi_wdata),
      .m_axi_wstrb_o  (m_axi_wstrb),
      .m_axi_wlast_o  (m_axi_wlast),
      .m_axi_wvalid_o (m_axi_wvalid),
      .m_axi_wready_i (m_axi_wready),
      .m_axi_bid_i    (m_axi_bid),
      .m_axi_bresp_i  (m_axi_bresp),
      .m_axi_bvalid_i (m_axi_bvalid),
      .m_axi_bready_o (m_axi_bready),
      .m_axi_arid_o   (m_axi_arid),
      .m_axi_araddr_o (m_axi_araddr),
      .m_axi_arlen_o  (m_axi_arlen),
      .m_axi_arsize_o (m_axi_arsize),
      .m_axi_arburst_o(m_axi_arburst),
      .m_axi_arcache_o(m_axi_arcache),
      .m_axi_arprot_o (m_axi_arprot),
      .m_axi_arvalid_o(m_axi_arvalid),
      .m_axi_arready_i(m_axi_arready),
      .m_axi_rid_i    (m_axi_rid),
      .m_axi_rdata_i  (m_axi_rdata),
      .m_axi_rresp_i  (m_axi_rresp),
      .m_axi_rlast_i  (m_axi_rlast),
      .m_axi_rvalid_i (m_axi_rvalid),
      .m_axi_rready_o (m_axi_rready),
      .s_axi_awid_i   (s_axi_awid),
      .s_axi_awaddr_i (s_axi_awaddr),
      .s_axi_awlen_i  (s_axi_awlen),
      .s_axi_awsize_i (s_axi_awsize),
      .s_axi_awburst_i(s_axi_awburst),
      .s_axi_awcache_i(s_axi_awcache),
      .s_axi_awprot_i (s_axi_awprot),
      .s_axi_awvalid_i(s_axi_awvalid),
      .s_axi_awready_o(s_axi_awready),
      .s_axi_wdata_i  (s_axi_wdata),
      .s_axi_wstrb_i  (s_axi_wstrb),
      .s_axi_wlast_i  (s_axi_wlast),
      .s_axi_wvalid_i (s_axi_wvalid),
      .s_axi_wready_o (s_axi_wready),
      .s_axi_bid_o    (s_axi_bid),
      .s_axi_bresp_o  (s_axi_bresp),
      .s_axi_bvalid_o (s_axi_bvalid),
      .s_axi_bready_i (s_axi_bready),
      .s_axi_arid_i   (s_axi_arid),
      .s_axi_araddr_i (s_axi_araddr),
      .s_axi_arlen_i  (s_axi_arlen),
      .s_axi_arsize_i (s_axi_arsize),
      .s_axi_arburst_i(s_axi_arburst),
      .s_axi_arcache_i(s_axi_arcache),
      .s_axi_arprot_i (s_axi_arprot),
      .s_axi_arvalid_i(s_axi_arvalid),
      .s_axi_arready_o(s_axi_arready),
      .s_axi_rid_o    (s_axi_rid),
      .s_axi_rdata_o  (s_axi_rdata),
      .s_axi_rresp_o  (s_axi_rresp),
      .s_axi_rlast_o  (s_axi_rlast),
      .s_axi_rvalid_o (s_axi_rvalid),
      .s_axi_rready_i (s_axi_rready),
      .tck_i          (tck),
      .tms_i          (tms),
      .tdi_i          (tdi),
      .trst_ni        (trst_n),
      .tdo_o          (tdo),
      .tdo_oe_o       (tdo_oe),
      .core_idle_o    (core_idle_all),
      .halted_o       (core_halted),
      .err_nmi_o      (core_err_nmi),
      .reset_req_o    (reset_req),
      .trace_o        (core_trace)
  );

  // ---------------------------------------------------------------------------
  // DMA HOST AND PROTOCOL CHECKER ON THE SLAVE PORT
  // ---------------------------------------------------------------------------
  axi_dma_host u_dma (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_o   (s_axi_awid),
      .awaddr_o (s_axi_awaddr),
      .awlen_o  (s_axi_awlen),
      .awsize_o (s_axi_awsize),
      .awburst_o(s_axi_awburst),
      .awcache_o(s_axi_awcache),
      .awprot_o (s_axi_awprot),
      .awvalid_o(s_axi_awvalid),
      .awready_i(s_axi_awready),
      .wdata_o  (s_axi_wdata),
      .wstrb_o  (s_axi_wstrb),
      .wlast_o  (s_axi_wlast),
      .wvalid_o (s_axi_wvalid),
      .wready_i (s_axi_wready),
      .bid_i    (s_axi_bid),
      .bresp_i  (s_axi_bresp),
      .bvalid_i (s_axi_bvalid),
      .bready_o (s_axi_bready),
      .arid_o   (s_axi_arid),
      .araddr_o (s_axi_araddr),
      .arlen_o  (s_axi_arlen),
      .arsize_o (s_axi_arsize),
      .arburst_o(s_axi_arburst),
      .arcache_o(s_axi_arcache),
      .arprot_o (s_axi_arprot),
      .arvalid_o(s_axi_arvalid),
      .arready_i(s_axi_arready),
      .rid_i    (s_axi_rid),
      .rdata_i  (s_axi_rdata),
      .rresp_i  (s_axi_rresp),
      .rlast_i  (s_axi_rlast),
      .rvalid_i (s_axi_rvalid),
      .rready_o (s_axi_rready)
  );

  axi_checker #(
      .NAME("s_axi")
  ) u_axi_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (s_axi_awid),
      .awaddr_i (s_axi_awaddr),
      .awlen_i  (s_axi_awlen),
      .awsize_i (s_axi_awsize),
      .awburst_i(s_axi_awburst),
      .awcache_i(s_axi_awcache),
      .awprot_i (s_axi_awprot),
      .awvalid_i(s_axi_awvalid),
      .awready_i(s_axi_awready),
      .wdata_i  (s_axi_wdata),
      .wstrb_i  (s_axi_wstrb),
      .wlast_i  (s_axi_wlast),
      .wvalid_i (s_axi_wvalid),
      .wready_i (s_axi_wready),
      .bid_i    (s_axi_bid),
      .bresp_i  (s_axi_bresp),
      .bvalid_i (s_axi_bvalid),
      .bready_i (s_axi_bready),
      .arid_i   (s_axi_arid),
      .araddr_i (s_axi_araddr),
      .arlen_i  (s_axi_arlen),
      .arsize_i (s_axi_arsize),
      .arburst_i(s_axi_arburst),
      .arcache_i(s_axi_arcache),
      .arprot_i (s_axi_arprot),
      .arvalid_i(s_axi_arvalid),
      .arready_i(s_axi_arready),
      .rid_i    (s_axi_rid),
      .rdata_i  (s_axi_rdata),
      .rresp_i  (s_axi_rresp),
      .rlast_i  (s_axi_rlast),
      .rvalid_i (s_axi_rvalid),
      .rready_i (s_axi_rready)
  );

  // ---------------------------------------------------------------------------
  // MEMORY MODEL AND PROTOCOL CHECKER ON THE MASTER PORT
  // ---------------------------------------------------------------------------
  axi_mem_model #(
      .DATA_WIDTH(64)
  ) u_axi_mem (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axi_awid_i   (m_axi_awid),
      .s_axi_awaddr_i (m_axi_awaddr),
      .s_axi_awlen_i  (m_axi_awlen),
      .s_axi_awsize_i (m_axi_awsize),
      .s_axi_awburst_i(m_axi_awburst),
      .s_axi_awcache_i(m_axi_awcache),
      .s_axi_awprot_i (m_axi_awprot),
      .s_axi_awvalid_i(m_axi_awvalid),
      .s_axi_awready_o(m_axi_awready),
      .s_axi_wdata_i  (m_axi_wdata),
      .s_axi_wstrb_i  (m_axi_wstrb),
      .s_axi_wlast_i  (m_axi_wlast),
      .s_axi_wvalid_i (m_axi_wvalid),
      .s_axi_wready_o (m_axi_wready),
      .s_axi_bid_o    (m_axi_bid),
      .s_axi_bresp_o  (m_axi_bresp),
      .s_axi_bvalid_o (m_axi_bvalid),
      .s_axi_bready_i (m_axi_bready),
      .s_axi_arid_i   (m_axi_arid),
      .s_axi_araddr_i (m_axi_araddr),
      .s_axi_arlen_i  (m_axi_arlen),
      .s_axi_arsize_i (m_axi_arsize),
      .s_axi_arburst_i(m_axi_arburst),
      .s_axi_arcache_i(m_axi_arcache),
      .s_axi_arprot_i (m_axi_arprot),
      .s_axi_arvalid_i(m_axi_arvalid),
      .s_axi_arready_o(m_axi_arready),
      .s_axi_rid_o    (m_axi_rid),
      .s_axi_rdata_o  (m_axi_rdata),
      .s_axi_rresp_o  (m_axi_rresp),
      .s_axi_rlast_o  (m_axi_rlast),
      .s_axi_rvalid_o (m_axi_rvalid),
      .s_axi_rready_i (m_axi_rready)
  );

  axi_checker #(
      .DATA_WIDTH     (64),
      .DESIGN_IS_SLAVE(1'b0),
      .IN_ORDER       (1'b0),
      .NAME           ("m_axi")
  ) u_m_axi_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (m_axi_awid),
      .awaddr_i (m_axi_awaddr),
      .awlen_i  (m_axi_awlen),
      .awsize_i (m_axi_awsize),
      .awburst_i(m_axi_awburst),
      .awcache_i(m_axi_awcache),
      .awprot_i (m_axi_awprot),
      .awvalid_i(m_axi_awvalid),
      .awready_i(m_axi_awready),
      .wdata_i  (m_axi_wdata),
      .wstrb_i  (m_axi_wstrb),
      .wlast_i  (m_axi_wlast),
      .wvalid_i (m_axi_wvalid),
      .wready_i (m_axi_wready),
      .bid_i    (m_axi_bid),
      .bresp_i  (m_axi_bresp),
      .bvalid_i (m_axi_bvalid),
      .bready_i (m_axi_bready),
      .arid_i   (m_axi_arid),
      .araddr_i (m_axi_araddr),
      .arlen_i  (m_axi_arlen),
      .arsize_i (m_axi_arsize),
      .arburst_i(m_axi_arburst),
      .arcache_i(m_axi_arcache),
      .arprot_i (m_axi_arprot),
      .arvalid_i(m_axi_arvalid),
      .arready_i(m_axi_arready),
      .rid_i    (m_axi_rid),
      .rdata_i  (m_axi_rdata),
      .rresp_i  (m_axi_rresp),
      .rlast_i  (m_axi_rlast),
      .rvalid_i (m_axi_rvalid),
      .rready_i (m_axi_rready)
  );

  // ---------------------------------------------------------------------------
  // EXTERNAL DATA WINDOW
  // ---------------------------------------------------------------------------
  xmem_monitor #(
      .CORES(CORES)
  ) u_xmem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (m_axi_awid),
      .awaddr_i (m_axi_awaddr),
      .awlen_i  (m_axi_awlen),
      .awsize_i (m_axi_awsize),
      .awcache_i(m_axi_awcache),
      .awprot_i (m_axi_awprot),
      .awvalid_i(m_axi_awvalid),
      .awready_i(m_axi_awready),
      .wdata_i  (m_axi_wdata),
      .wstrb_i  (m_axi_wstrb),
      .wlast_i  (m_axi_wlast),
      .wvalid_i (m_axi_wvalid),
      .wready_i (m_axi_wready),
      .bid_i    (m_axi_bid),
      .bresp_i  (m_axi_bresp),
      .bvalid_i (m_axi_bvalid),
      .bready_i (m_axi_bready),
      .arid_i   (m_axi_arid),
      .araddr_i (m_axi_araddr),
      .arlen_i  (m_axi_arlen),
      .arsize_i (m_axi_arsize),
      .arcache_i(m_axi_arcache),
      .arprot_i (m_axi_arprot),
      .arvalid_i(m_axi_arvalid),
      .arready_i(m_axi_arready),
      .rid_i    (m_axi_rid),
      .rresp_i  (m_axi_rresp),
      .rvalid_i (m_axi_rvalid),
      .rready_i (m_axi_rready)
  );

  // ---------------------------------------------------------------------------
  // DMA CASES AND ADC
  // ---------------------------------------------------------------------------
  tb_dma_cases #(
      .ITCM_BYTES(ItcmBytes),
      .DTCM_WORDS(DtcmWords),
      .DTCM_BANKS(DtcmBanks)
  ) u_cases ();

  adc_model u_adc ();

  // ---------------------------------------------------------------------------
  // JTAG HOST AND DEBUG CASES
  // ---------------------------------------------------------------------------
  jtag_host u_jtag (
      .tck_o   (tck),
      .tms_o   (tms),
      .tdi_o   (tdi),
      .trst_no (trst_n),
      .tdo_i   (tdo),
      .tdo_oe_i(tdo_oe)
  );

  tb_jtag_cases #(
      .ITCM_KB   (ItcmKb),
      .DTCM_KB   (DtcmKb),
      .DTCM_BANKS(DtcmBanks)
  ) u_jtag_cases ();

  // ---------------------------------------------------------------------------
  // INTERRUPT SOURCES AND ENTRY CHECKER
  // ---------------------------------------------------------------------------
  irq_source_model #(
      .LINES     (IrqLines),
      .DTCM_WORDS(DtcmWords)
  ) u_irq_source (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .trace_i  (trace),
      .arvalid_i(m_axi_arvalid),
      .arready_i(m_axi_arready),
      .arid_i   (m_axi_arid),
      .araddr_i (m_axi_araddr),
      .irq_o    (irq_source)
  );

  string trigger_verdicts[CORES];  // bus triggers of each core's source model not yet met

  // Programs of the other cores raise lines through the same bench word
  logic [IrqLines-1:0] peer_irq_source;

  if (CORES > 1) begin : gen_peer_irq
    logic [CORES-2:0][IrqLines-1:0] sources;
    for (genvar k = 1; k < CORES; k++) begin : gen_core
      irq_source_model #(
          .LINES     (IrqLines),
          .DTCM_WORDS(DtcmWords),
          .CORE      (k)
      ) u_irq_source (
          .clk_i    (clk),
          .rst_ni   (rst_n),
          .trace_i  (core_trace[k]),
          .arvalid_i(m_axi_arvalid),
          .arready_i(m_axi_arready),
          .arid_i   (m_axi_arid),
          .araddr_i (m_axi_araddr),
          .irq_o    (sources[k-1])
      );
    end
    always_comb begin
      peer_irq_source = '0;
      for (int k = 0; k < CORES - 1; k++) peer_irq_source |= sources[k];
    end
  end else begin : gen_no_peer_irq
    assign peer_irq_source = '0;
  end

  assign irq_lines = irq_source | peer_irq_source | IrqLines'(irq_line0);

  tb_irq_check #(
      .LINES     (IrqLines),
      .ITCM_BYTES(ItcmBytes),
      .DTCM_WORDS(DtcmWords)
  ) u_irq_check (
      .irq_i    (irq_lines),
      .err_nmi_i(err_nmi)
  );

  // ---------------------------------------------------------------------------
  // CHECKERS OF THE OTHER CORES
  // ---------------------------------------------------------------------------
  for (genvar k = 1; k < CORES; k++) begin : gen_peer_check
    tb_core_check #(
        .CORE      (k),
        .ITCM_BYTES(ItcmBytes),
        .DTCM_WORDS(DtcmWords),
        .LINES     (IrqLines)
    ) u_check ();
  end

  // ---------------------------------------------------------------------------
  // UPSET INJECTION AND FUNCTIONAL COVERAGE
  // ---------------------------------------------------------------------------
  // Both read signals inside the RTL, so a gate-level build (TB_GATE) leaves them out and
  // reaches the TCM words through the SRAM macro models instead
`ifndef TB_GATE
  tb_upset #(
      .ITCM_KB   (ItcmKb),
      .DTCM_KB   (DtcmKb),
      .DTCM_BANKS(DtcmBanks),
      .ICACHE_KB (IcacheKb)
  ) u_upset ();

  // The bins follow one core's ports, so the cluster build leaves them out
  if (CORES == 1) begin : gen_cover
    tb_cover u_cover ();
  end
`else
  tb_gate_tcm u_gate_tcm ();
`endif

  tb_cache_reset u_cache_reset ();

  // ---------------------------------------------------------------------------
  // SECDED CODES
  // ---------------------------------------------------------------------------
  logic [31:0] itcm_data;
  logic [ImemCheckWidth+31:0] itcm_code;
  logic [15:0] dtcm_data;
  logic [DmemCheckWidth+15:0] dtcm_code;

  hii_secded_enc #(
      .DATA_WIDTH(32)
  ) u_enc_itcm (
      .data_i(itcm_data),
      .code_o(itcm_code)
  );

  hii_secded_enc #(
      .DATA_WIDTH(16)
  ) u_enc_dtcm (
      .data_i(dtcm_data),
      .code_o(dtcm_code)
  );

  task automatic encode_itcm(input logic [31:0] value, output logic [ImemCheckWidth+31:0] code);
    itcm_data = value;
    #1ps;
    code = itcm_code;
  endtask

  task automatic encode_dtcm(input logic [15:0] value, output logic [DmemCheckWidth+15:0] code);
    dtcm_data = value;
    #1ps;
    code = dtcm_code;
  endtask

  // ---------------------------------------------------------------------------
  // MEMORY LOADING
  // ---------------------------------------------------------------------------
  logic [DmemCheckWidth+15:0] bank_code[DtcmBanks][int unsigned];
  logic [DmemCheckWidth+15:0] dtcm_zero;
  logic load_go = 1'b0;
  int banks_loaded = 0;
  logic sweep_go = 1'b0;
  int banks_swept = 0;
  int sweep_errors = 0;
  string sweep_first;
  logic [15:0] dtcm_seen[int unsigned];  // data bits of every word at the sweep

  // bit flips in one DTCM word, requested by the DMA cases
  event upset_go;
  int unsigned upset_bank;
  int unsigned upset_row;
  logic [DmemCheckWidth+15:0] upset_mask;
  int upsets_done = 0;

  function automatic void dtcm_place(input logic [AddrBits-1:0] addr,
                                     output logic [BankBits-1:0] bank, output int unsigned row);
    bank = {addr[AddrBits-1:PairBits], addr[0]};
    row  = int'(addr[PairBits-1:1]);
  endfunction

  for (genvar b = 0; b < DtcmBanks; b++) begin : gen_bank_load
    initial begin
      wait (load_go);
`ifndef TB_GATE
      u_dut.u_dmem.gen_bank[b].u_sram.fill(dtcm_zero);
      foreach (bank_code[b][row])
      u_dut.u_dmem.gen_bank[b].u_sram.poke(RowBits'(row), bank_code[b][row]);
`else
      u_gate_tcm.dtcm_fill(b, dtcm_zero);
      foreach (bank_code[b][row]) u_gate_tcm.dtcm_poke(b, row, bank_code[b][row]);
`endif
      banks_loaded++;

      // final sweep: the data bits of every word of the bank against the model
      wait (sweep_go);
      for (int unsigned row = 0; row < BankWords; row++) begin
        /* verilator lint_off UNUSEDSIGNAL */
        logic [DmemCheckWidth+15:0] code;  // check bits are left to the ECC tests
        /* verilator lint_on UNUSEDSIGNAL */
        logic [AddrBits-1:0] addr;
        logic [BankBits-1:0] bank;
        bank = BankBits'(b);
        addr = {bank[BankBits-1:1], RowBits'(row), bank[0]};
`ifndef TB_GATE
        code = u_dut.u_dmem.gen_bank[b].u_sram.peek(RowBits'(row));
`else
        code = u_gate_tcm.dtcm_peek(b, row);
`endif
        dtcm_seen[int'(addr)] = code[15:0];
`ifndef TB_GATE
        if (code[15:0] !== iss.get_mem(int'(addr)) &&
            u_upset.latent_dtcm(int'(addr), 64'(code)) &&
            u_upset.word_before[15:0] === iss.get_mem(int'(addr))) begin
          $display("UPSET-LATENT [%04h] holds the single upset bit, which every reader corrects",
                   addr);
          dtcm_seen[int'(addr)] = u_upset.word_before[15:0];
        end else
`endif
        if (standing_value(int'(addr), code[15:0])) begin
          $display("[%04h] holds %04h, written by two cores in one cycle", addr, code[15:0]);
        end else if (code[15:0] !== iss.get_mem(int'(addr))) begin
          if (sweep_errors == 0)
            sweep_first = $sformatf(
                "[%04h] expected %04h seen %04h", addr, iss.get_mem(int'(addr)), code[15:0]
            );
          sweep_errors++;
        end
      end
      banks_swept++;
    end

    initial begin
      forever begin
        @(upset_go);
        if (upset_bank == b) begin
          logic [DmemCheckWidth+15:0] code;
`ifndef TB_GATE
          code = u_dut.u_dmem.gen_bank[b].u_sram.peek(RowBits'(upset_row));
          u_dut.u_dmem.gen_bank[b].u_sram.poke(RowBits'(upset_row), code ^ upset_mask);
`else
          code = u_gate_tcm.dtcm_peek(b, upset_row);
          u_gate_tcm.dtcm_poke(b, upset_row, code ^ upset_mask);
`endif
          upsets_done++;
        end
      end
    end
  end

  // Flips the given code bits of a DTCM word in the SRAM model (data bits 15:0, check bits above)
  task automatic flip_dtcm_bits(input int unsigned addr, input logic [DmemCheckWidth+15:0] mask);
    logic [BankBits-1:0] bank;
    int unsigned row;
    int done_before;
    dtcm_place(AddrBits'(addr), bank, row);
    done_before = upsets_done;
    upset_bank  = int'(bank);
    upset_row   = row;
    upset_mask  = mask;
    ->upset_go;
    wait (upsets_done == done_before + 1);
  endtask

  // +dtcm_dump=FILE,START,COUNT writes COUNT words from hex word address START, one per line
  function automatic void dump_dtcm();
    string arg;
    string path;
    int unsigned start;
    int unsigned count;
    int comma;
    int fd;
    if (!$value$plusargs("dtcm_dump=%s", arg)) return;
    comma = -1;
    for (int i = 0; i < arg.len(); i++) begin
      if (arg[i] == ",") begin
        comma = i;
        break;
      end
    end
    path = arg.substr(0, comma - 1);
    arg  = arg.substr(comma + 1, arg.len() - 1);
    void'($sscanf(arg, "%h,%d", start, count));
    fd = $fopen(path, "w");
    for (int unsigned addr = start; addr < start + count; addr++) begin
      $fdisplay(fd, "%04h", dtcm_seen.exists(addr) ? dtcm_seen[addr] : 16'h0000);
    end
    $fclose(fd);
  endfunction

  // A word that differs from core 0's model but holds a value that may stand after two cores'
  // stores in one cycle
  function automatic bit standing_value(int unsigned addr, logic [15:0] value);
    logic [15:0] values[$];
    if (CORES == 1 || share_env == null || value === iss.get_mem(addr)) return 0;
    share_env.standing(addr, values);
    foreach (values[v]) if (values[v] === value) return 1;
    return 0;
  endfunction

  // After the final packet: let buffered stores drain, then compare the whole DTCM
  task automatic final_sweep();
    if (traffic_on) begin
      wait (traffic_done);
      u_dma.wait_idle();
      repeat (DrainCycles) @(negedge clk);
      settle_pending(1);
      $display("DMA traffic: %0d reads and %0d writes", traffic_reads, traffic_writes);
    end
    u_xmem.drain();
    repeat (DrainCycles) @(posedge clk);
    sweep_go = 1'b1;
    wait (banks_swept == DtcmBanks);
    dump_dtcm();
    if (sweep_errors != 0)
      finish_test(0, $sformatf(
                  "DTCM differs from the model in %0d words after the end, first %s",
                  sweep_errors,
                  sweep_first
                  ));
    else if (expect_verdict() != "") finish_test(0, expect_verdict());
    else finish_test(1, "");
  endtask

  // ---------------------------------------------------------------------------
  // CHECKER STATE
  // ---------------------------------------------------------------------------
  hii_iss iss;
  tb_image image;
  string prog_path;
  int unsigned seed;
  longint unsigned max_cycles;
  longint unsigned cycle = 0;
  longint unsigned last_retire = 0;
  int unsigned packets = 0;
  bit running = 0;
  longint unsigned wake_at = 0;
  tb_random generator;
  int random_packets;
  string dump_path;
  bit show_trace;
  bit finished = 0;
  longint unsigned halt_wait = 0;  // cycle in which core 0 halted before another core
  logic [39:0] shadow_regs[64];
  logic [15:0] shadow_mem[int unsigned];

  function automatic logic [15:0] shadow_word(int unsigned addr);
    if (shadow_mem.exists(addr)) return shadow_mem[addr];
    if (image.data.exists(addr)) return image.data[addr];
    return 16'h0000;
  endfunction

  function automatic string trace_text(trace_t tr);
    string text;
    if (!tr.valid) return "no packet";
    text = $sformatf("pc=%06h len=%0d entry=%0b user=%0b fault=%0d", tr.pc, tr.len, tr.entry,
                     tr.user, tr.fault);
    for (int i = 0; i < TraceRegWrites; i++) begin
      if (tr.regs[i].valid)
        text = {text, $sformatf(" %s=%010h", reg_name(tr.regs[i].idx), tr.regs[i].value)};
    end
    for (int i = 0; i < TraceMemWrites; i++) begin
      if (tr.mems[i].valid)
        text = {text, $sformatf(" [%04h]=%04h", tr.mems[i].addr, tr.mems[i].data)};
    end
    return text;
  endfunction

  // Image of a generated program, for a rerun with +prog
  function automatic void write_image(string path);
    int fd;
    fd = $fopen(path, "w");
    foreach (image.prog[a]) $fdisplay(fd, "@%06x %02x", a, image.prog[a]);
    foreach (image.data[a]) $fdisplay(fd, "D%04x %04x", a, image.data[a]);
    $fclose(fd);
  endfunction

  task automatic finish_test(bit pass, string why);
    if (pass) begin
      why  = external_verdict();
      pass = why == "";
    end
    if (pass) begin
      why  = u_irq_check.verdict();
      pass = why == "";
    end
    if (pass && share_env != null) begin
      why  = share_verdict();
      pass = why == "";
    end
    finished = 1;
`ifndef TB_GATE
    u_upset.end_of_test(pass);
`endif
    if (pass) begin
      $display("PASS %s: %0d packets, %0d cycles, halted at pc %06h", prog_path, packets, cycle,
               iss.pc);
      $display("1 passed, 0 failed");
      $finish;
    end else begin
      $display("FAIL %s: %s", prog_path, why);
      $display("0 passed, 1 failed");
      $fatal(1, "test failed");
    end
  endtask

  // Empty when the shared DTCM and cluster register rules held and every started core halted
  function automatic string share_verdict();
    share_env.settle_zero_reads(64'hFFFF_FFFF_0000_0000);
    share_env.summary();
    if (share_env.errors.size() != 0)
      return $sformatf("%0d shared-memory errors, the first: %s", share_env.errors.size(),
                       share_env.errors[0]);
    for (int k = 1; k < CORES; k++) begin
      if (!core_held[k] && !share_env.halted[k])
        return $sformatf("core %0d did not reach its halt before core 0", k);
    end
    return "";
  endfunction

  // ---------------------------------------------------------------------------
  // EXTERNAL PROGRAM
  // ---------------------------------------------------------------------------
  // A program can carry bench options in its source, one per line as "; bench: +key=value",
  // the same keys as plusargs (a plusarg wins):
  //   fetch_error=FIRST:LAST    refill beats touching these program bytes answer SLVERR
  //   same_cycles=A:B:C:D       last A-to-B retirement time must equal the last C-to-D one
  //   ext_reload=PC:SRC:DST:LEN when the packet at PC retires, LEN program bytes are copied
  //                             from SRC to DST in external memory and in the model
  //   boot=ADDR                 boot_addr_i, also after an rst_ni in the run
  //   expect_words=ADDR:VALUE,...  DTCM words that must hold these values at the end
  //   dma_traffic=RF:RN:WF:WN   the DMA host reads words RF to RF + RN - 1 and writes words
  //                             WF to WF + WN - 1 at random until the program ends
  //   itcm_ecc=ADDR,...         the ITCM words at these program addresses are loaded with
  //                             two flipped bits, an uncorrectable code
  // Addresses are hexadecimal program addresses.
  localparam int unsigned ZeroLines = 3;  // lines after program bytes that read as zero
  localparam int unsigned LineBytes = 16;
  localparam int unsigned BeatBytes = 8;

  string source_options[string];
  bit same_cycles_on = 0;
  logic [23:0] block_pc[4];
  longint unsigned block_start[2];
  longint signed block_cycles[2] = '{-1, -1};
  bit reload_armed = 0;
  logic [23:0] reload_pc;
  int unsigned reload_source;
  int unsigned reload_dest;
  int unsigned reload_length;

  function automatic string program_name(string path);
    int start;
    int stop;
    start = 0;
    stop  = path.len();
    for (int i = 0; i < path.len(); i++) begin
      if (path[i] == "/") start = i + 1;
    end
    for (int i = path.len() - 1; i > start; i--) begin
      if (path[i] == ".") begin
        stop = i;
        break;
      end
    end
    return path.substr(start, stop - 1);
  endfunction

  // The image lost its comments, so the options are read from the program's source
  function automatic void read_source_options(string path);
    int fd;
    string line;
    string option;
    int equals;
    fd = $fopen({"dv/tests/cases/top/", program_name(path), ".s"}, "r");
    if (fd == 0) fd = $fopen({"dv/tests/cases/cluster/", program_name(path), ".s"}, "r");
    if (fd == 0) fd = $fopen({"dv/tests/cases/jtag/", program_name(path), ".s"}, "r");
    if (fd == 0) return;
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "; bench: +%s", option) != 1) continue;
      equals = -1;
      for (int i = 0; i < option.len(); i++) begin
        if (option[i] == "=") begin
          equals = i;
          break;
        end
      end
      if (equals > 0)
        source_options[option.substr(0, equals-1)] = option.substr(equals + 1, option.len() - 1);
    end
    $fclose(fd);
  endfunction

  function automatic bit bench_option(string key, output string value);
    if ($value$plusargs({key, "=%s"}, value)) return 1;
    if (!source_options.exists(key)) return 0;
    value = source_options[key];
    return 1;
  endfunction

  // Traffic shape of the memory by seed: defaults, no wait, slow, heavy backpressure
  function automatic void configure_memory();
    u_axi_mem.set_seed(64'(seed));
    case (seed % 4)
      2: begin
        u_axi_mem.ar_ready_pct = 100;
        u_axi_mem.r_valid_pct  = 100;
        u_axi_mem.latency_min  = 1;
        u_axi_mem.latency_max  = 1;
      end
      3: begin
        u_axi_mem.latency_min = 10;
        u_axi_mem.latency_max = 40;
      end
      0: begin
        u_axi_mem.ar_ready_pct = 30;
        u_axi_mem.r_valid_pct  = 40;
      end
      default: ;
    endcase
  endfunction

  // Program bytes above the ITCM go to the memory model, and the lines around them read as
  // zero like unloaded bytes of the model
  function automatic void load_external();
    int unsigned line;
    foreach (image.prog[a]) begin
      if (a < ExtProgBase) continue;
      line = a - a % LineBytes;
      for (int unsigned b = line; b < line + (ZeroLines + 1) * LineBytes; b++) begin
        if (!image.prog.exists(b)) u_axi_mem.write_byte(AxiProgBase + b, 8'h00);
      end
    end
    foreach (image.prog[a]) begin
      if (a >= ExtProgBase) u_axi_mem.write_byte(AxiProgBase + a, image.prog[a]);
    end
  endfunction

  // Returns 0 on an option that does not parse
  function automatic bit external_options();
    string value;
    int unsigned first;
    int unsigned last;
    int unsigned pcs[4];
    if (bench_option("fetch_error", value)) begin
      if ($sscanf(value, "%h:%h", first, last) != 2) return 0;
      u_axi_mem.add_error_range(AxiProgBase + first, AxiProgBase + last, 2'b10);
      // every byte of a beat that answers with the error is tagged
      for (int unsigned b = first - first % BeatBytes; b <= last; b++) iss.mark_fetch_error(b);
      for (int unsigned b = last + 1; b % BeatBytes != 0; b++) iss.mark_fetch_error(b);
    end
    if (bench_option("same_cycles", value)) begin
      if ($sscanf(value, "%h:%h:%h:%h", pcs[0], pcs[1], pcs[2], pcs[3]) != 4) return 0;
      foreach (pcs[i]) block_pc[i] = 24'(pcs[i]);
      same_cycles_on = 1;
    end
    if (bench_option("ext_reload", value)) begin
      if ($sscanf(value, "%h:%h:%h:%h", first, reload_source, reload_dest, reload_length) != 4)
        return 0;
      reload_pc = 24'(first);
      reload_armed = 1;
    end
    if (bench_option("boot", value)) begin
      if ($sscanf(value, "%h", first) != 1) return 0;
      boot_addr = pc_t'(first);
      iss.set_pc(boot_addr);
    end
    if (bench_option("expect_words", value)) begin
      int start;
      start = 0;
      for (int i = 0; i <= value.len(); i++) begin
        if (i == value.len() || value[i] == ",") begin
          if ($sscanf(value.substr(start, i - 1), "%h:%h", first, last) != 2) return 0;
          expect_words[first] = 16'(last);
          start = i + 1;
        end
      end
    end
    if (bench_option("dma_traffic", value)) begin
      if ($sscanf(value, "%h:%h:%h:%h", traffic[0], traffic[1], traffic[2], traffic[3]) != 4)
        return 0;
      traffic_on = 1;
    end
    if (bench_option("itcm_ecc", value)) begin
      int start;
      start = 0;
      for (int i = 0; i <= value.len(); i++) begin
        if (i == value.len() || value[i] == ",") begin
          if ($sscanf(value.substr(start, i - 1), "%h", first) != 1) return 0;
          if (first >= ItcmBytes) return 0;
          itcm_ecc_words.push_back(first / 4);
          iss.mark_itcm_uncorrectable(first / 4);
          start = i + 1;
        end
      end
    end
    if (!u_xmem.options()) return 0;
    return 1;
  endfunction

  int unsigned itcm_ecc_words[$];  // ITCM words loaded with an uncorrectable code
  localparam int unsigned ErrCntItcmU = 1;  // CNT_ITCM_U among the error unit's counters

  // DTCM words and their values at the end, from the program's own specification
  logic [15:0] expect_words[int unsigned];
  int unsigned traffic[4];
  bit traffic_on = 0;
  bit traffic_done = 0;
  int unsigned traffic_reads = 0;
  int unsigned traffic_writes = 0;

  // Empty when every expected word holds its value after the final sweep
  function automatic string expect_verdict();
    foreach (expect_words[a]) begin
      if (!dtcm_seen.exists(a) || dtcm_seen[a] !== expect_words[a])
        return $sformatf("expect_words: [%04h] holds %04h, the program expects %04h", a,
                         dtcm_seen.exists(a) ? dtcm_seen[a] : 16'h0000, expect_words[a]);
    end
    if (expect_words.size() != 0)
      $display("expect_words: %0d words hold their values", expect_words.size());
    return "";
  endfunction

  // DMA reads and writes beside the program, 16 and 32 bits wide, checked by the slave reference
  task automatic run_traffic();
    logic [31:0] data;
    logic [1:0] resp;
    while (!finished) begin
      int unsigned word;
      if (u_dma.random_below(2) == 0 || traffic[3] == 0) begin
        word = traffic[0] + u_dma.random_below(traffic[1]);
        u_dma.read32(SlvDtcmBase + 32'(2 * (word & ~32'd1)), data, resp);
        traffic_reads++;
      end else begin
        word = traffic[2] + u_dma.random_below(traffic[3]);
        data = {16'(traffic_writes), 16'(word)};
        if (u_dma.random_below(2) == 0)
          u_dma.write32(SlvDtcmBase + 32'(2 * (word & ~32'd1)), data, 4'b1111, resp);
        else
          u_dma.write32(SlvDtcmBase + 32'(2 * (word & ~32'd1)), data, word[0] ? 4'b1100 : 4'b0011,
                        resp);
        traffic_writes++;
      end
    end
    traffic_done = 1;
  endtask

  function automatic void time_block(logic [23:0] pc);
    if (!same_cycles_on) return;
    for (int i = 0; i < 2; i++) begin
      if (pc == block_pc[2*i]) block_start[i] = cycle;
      if (pc == block_pc[2*i+1]) block_cycles[i] = longint'(cycle - block_start[i]);
    end
  endfunction

  function automatic void reload_external();
    logic [7:0] value;
    reload_armed = 0;
    for (int unsigned i = 0; i < reload_length; i++) begin
      value = iss.pbyte(24'(reload_source + i));
      u_axi_mem.write_byte(AxiProgBase + reload_dest + i, value);
      iss.load_byte(reload_dest + i, value);
    end
  endfunction

  // Empty when the external checks of a passing program hold
  function automatic string external_verdict();
    string window;
    window = u_xmem.verdict();
    if (window != "") return window;
    foreach (trigger_verdicts[k]) if (trigger_verdicts[k] != "") return trigger_verdicts[k];
    if (u_axi_mem.protocol_errors != 0)
      return $sformatf(
          "%0d AXI protocol errors seen by the memory model", u_axi_mem.protocol_errors
      );
    if (u_axi_mem.reads_accepted != 0)
      $display(
          "external memory: %0d reads, %0d beats with an error response",
          u_axi_mem.reads_accepted,
          u_axi_mem.read_errors
      );
    if (reload_armed) return $sformatf("ext_reload: no packet retired at %06h", reload_pc);
    if (u_cache_reset.verdict() != "") return u_cache_reset.verdict();
    if (!same_cycles_on) return "";
    $display("same_cycles: %06h to %06h took %0d cycles, %06h to %06h took %0d cycles",
             block_pc[0], block_pc[1], block_cycles[0], block_pc[2], block_pc[3], block_cycles[1]);
    if (block_cycles[0] < 0 || block_cycles[1] < 0) return "same_cycles: a block never ran";
    if (block_cycles[0] != block_cycles[1]) return "same_cycles: the blocks took different times";
    return "";
  endfunction

  // ---------------------------------------------------------------------------
  // MODEL AND DMA
  // ---------------------------------------------------------------------------
  // DMA writes change memory behind the model's back, and the bench keeps the model in step:
  // - A DMA write to the DTCM is pending from the cycle its W beat is accepted. The model takes
  //   it SettleCycles after its write response, long after any packet that read the word before
  //   the slave wrote it has retired.
  // - A packet retired while writes are pending is compared with the model without them. When
  //   it differs, it is compared again with the oldest pending beats applied, one beat more at a
  //   time, because the slave writes beats in order and a core read sees a prefix of them. The
  //   first prefix that matches is taken into the model for good. A core read of a word that
  //   DMA writes in that cycle is thereby accepted with the old or the new word and nothing else.
  // - DMA writes to the ITCM are taken at their write response. Programs run the new code only
  //   after a flag word that DMA writes later.
  // - A DMA read of a DTCM word accepts every value the model held for the word from ReadSlack
  //   cycles before the read request to the data, and the values of pending writes.
  // - DMA writes cut off by rst_ni stay pending as orphans until a DMA read of the word shows
  //   whether the slave wrote them.
  typedef struct {
    int unsigned     word;
    logic [15:0]     value;
    int unsigned     beat;      // entries of one beat go together
    int unsigned     write;     // write transaction number
    longint unsigned accepted;  // cycle of the W handshake
    longint unsigned settle;    // cycle at which the model takes it
    bit              answered;
    bit              orphan;
  } dtcm_pending_t;

  typedef struct {
    int unsigned byte_addr;
    logic [7:0]  value;
    int unsigned write;
  } itcm_pending_t;

  // MPU register half of a slave write, taken by the model at the write response
  typedef struct {
    logic [15:0] addr;
    logic [15:0] value;
    int unsigned write;
  } mpu_pending_t;

  // value changes of a DTCM word in the model
  typedef struct {
    longint unsigned first;  // earliest cycle the value can be in the SRAM
    longint unsigned last;   // cycle the model took it
    logic [15:0]     value;
  } word_change_t;

  // architectural state of the model that a packet changes, besides the DTCM
  typedef struct {
    logic [39:0] regs[64];
    logic [23:0] pc;
    bit rpt_active;
    bit level_active[2];
    bit entry_pending;
    int unsigned entry_slot;
    logic [23:0] entry_return;
    logic [15:0] mpu_words[MpuRegions*4];
  } model_state_t;

  localparam int unsigned HistoryDepth = 16;

  dtcm_pending_t dtcm_pending[$];
  itcm_pending_t itcm_pending[$];
  mpu_pending_t mpu_pending[$];
  word_change_t dtcm_history[int unsigned][$];
  logic [15:0] dtcm_floor[int unsigned];  // value before the oldest kept change
  logic [15:0] model_mem[int unsigned];  // DTCM words of the model that differ from the image
  bit dtcm_poisoned[int unsigned];  // words with an uncorrectable error in the SRAM model
  longint unsigned bus_cycle = 0;
  int unsigned race_new = 0;  // packets that saw a pending DMA write
  int unsigned nmi_requests = 0;
  int unsigned nmi_entries = 0;
  string dma_case = "";
  bit dma_case_done = 0;

  function automatic logic [15:0] model_word(int unsigned addr);
    if (model_mem.exists(addr)) return model_mem[addr];
    if (image.data.exists(addr)) return image.data[addr];
    return 16'h0000;
  endfunction

  function automatic void note_change(int unsigned addr, logic [15:0] value,
                                      longint unsigned first);
    word_change_t change;
    if (dtcm_history[addr].size() == HistoryDepth) begin
      dtcm_floor[addr] = dtcm_history[addr][0].value;
      void'(dtcm_history[addr].pop_front());
    end
    change.first = first;
    change.last  = bus_cycle;
    change.value = value;
    dtcm_history[addr].push_back(change);
    model_mem[addr] = value;
  endfunction

  // Values a DMA read of a DTCM word, requested at cycle from, may return
  function automatic void dtcm_read_values(input int unsigned addr, input longint unsigned from,
                                           output logic [15:0] values[$]);
    logic [15:0] earlier;
    values.delete();
    if (dtcm_floor.exists(addr)) earlier = dtcm_floor[addr];
    else earlier = image.data.exists(addr) ? image.data[addr] : 16'h0000;
    if (dtcm_history.exists(addr)) begin
      foreach (dtcm_history[addr][i]) begin
        if (dtcm_history[addr][i].last + ReadSlack < from) earlier = dtcm_history[addr][i].value;
        else values.push_back(dtcm_history[addr][i].value);
      end
    end
    values.push_back(earlier);
    foreach (dtcm_pending[i])
    if (dtcm_pending[i].word == addr) values.push_back(dtcm_pending[i].value);
  endfunction

  // DTCM words a retired packet wrote, in the model and its history
  function automatic void take_core_writes(hii_iss_rec rec);
    foreach (rec.mem_addr[i]) begin
      if (int'(rec.mem_addr[i]) < DtcmWords) begin
        note_change(int'(rec.mem_addr[i]), rec.mem_data[i], bus_cycle - 1);
        if (dtcm_poisoned.exists(int'(rec.mem_addr[i])))
          dtcm_poisoned.delete(int'(rec.mem_addr[i]));
      end
    end
  endfunction

  function automatic void take_entry(dtcm_pending_t entry);
    iss.load_word(entry.word, entry.value);
    note_change(entry.word, entry.value, entry.accepted);
    if (dtcm_poisoned.exists(entry.word)) dtcm_poisoned.delete(entry.word);
  endfunction

  // The first pending beats, taken into the model for good
  function automatic void take_pending(int unsigned beats);
    int unsigned entries;
    int unsigned seen;
    entries = 0;
    seen = 0;
    foreach (dtcm_pending[i]) begin
      if (i == 0 || dtcm_pending[i].beat != dtcm_pending[i-1].beat) seen++;
      if (seen > beats) break;
      entries++;
    end
    repeat (entries) take_entry(dtcm_pending.pop_front());
  endfunction

  function automatic int unsigned pending_beats();
    int unsigned count;
    count = 0;
    foreach (dtcm_pending[i]) begin
      if (i == 0 || dtcm_pending[i].beat != dtcm_pending[i-1].beat) count++;
    end
    return count;
  endfunction

  // Writes the first beats of the pending list into the model's array only
  function automatic void apply_pending(int unsigned beats);
    int unsigned applied;
    applied = 0;
    foreach (dtcm_pending[i]) begin
      if (i == 0 || dtcm_pending[i].beat != dtcm_pending[i-1].beat) applied++;
      if (applied > beats) break;
      iss.load_word(dtcm_pending[i].word, dtcm_pending[i].value);
    end
  endfunction

  function automatic void save_model(output model_state_t state);
    state.regs = iss.regs;
    state.pc = iss.pc;
    state.rpt_active = iss.rpt_active;
    state.level_active = iss.level_active;
    state.entry_pending = iss.entry_pending;
    state.entry_slot = iss.entry_slot;
    state.entry_return = iss.entry_return;
    state.mpu_words = iss.mpu_words;
  endfunction

  // Back to the saved state, with the words a try wrote or applied set to the model's values
  function automatic void restore_model(model_state_t state, hii_iss_rec tried);
    iss.regs = state.regs;
    iss.pc = state.pc;
    iss.rpt_active = state.rpt_active;
    iss.level_active = state.level_active;
    iss.entry_pending = state.entry_pending;
    iss.entry_slot = state.entry_slot;
    iss.entry_return = state.entry_return;
    iss.mpu_words = state.mpu_words;
    foreach (tried.mem_addr[i])
    if (int'(tried.mem_addr[i]) < DtcmWords)
      iss.load_word(int'(tried.mem_addr[i]), model_word(int'(tried.mem_addr[i])));
    foreach (dtcm_pending[i]) iss.load_word(dtcm_pending[i].word, model_word(dtcm_pending[i].word));
  endfunction

  // Differences between a retired packet and the model's record of it
  function automatic string packet_diffs(trace_t tr, hii_iss_rec rec);
    string diffs;
    int unsigned addrs[$];
    diffs = "";
    for (int i = 0; i < TraceMemWrites; i++)
    if (tr.mems[i].valid) addrs.push_back(int'(tr.mems[i].addr));
    foreach (rec.mem_addr[i]) addrs.push_back(int'(rec.mem_addr[i]));

    if (tr.pc !== rec.pc) diffs = {diffs, " pc;"};
    if (tr.entry !== rec.entry) diffs = {diffs, " entry;"};
    if (tr.fault !== rec.fault) diffs = {diffs, " fault;"};
    if ((rec.fault == FaultNone || rec.fault == FaultTrap) && tr.len !== 4'(rec.len))
      diffs = {diffs, " len;"};
    if (!rec.entry && tr.user !== rec.user) diffs = {diffs, " user;"};

    for (int n = 0; n < 64; n++) begin
      if (reg_exists(6'(n)) && shadow_regs[n] !== iss.get_reg(6'(n)))
        diffs = {
          diffs,
          $sformatf(
              " %s expected %010h seen %010h;", reg_name(6'(n)), iss.get_reg(6'(n)), shadow_regs[n]
          )
        };
    end
`ifndef TB_GATE
    // The event of an uncorrectable ITCM word is in the error unit by the faulting packet's
    // commit, so a handler finds it whatever it reads first
    if (itcm_ecc_words.size() != 0) begin
      logic [15:0] itcm_u_count;
      err_event_t capture;
      itcm_u_count = u_dut.gen_tile[0].u_tile.u_err_unit.count_q[ErrCntItcmU];
      capture = u_dut.gen_tile[0].u_tile.u_err_unit.fe_q;
      if (itcm_u_count !== iss.cnt_itcm_u)
        diffs = {
          diffs, $sformatf(" CNT_ITCM_U expected %0d seen %0d;", iss.cnt_itcm_u, itcm_u_count)
        };
      if (iss.fe_status[15] && (capture.valid !== 1'b1 ||
                                capture.addr !== {iss.fe_addr_hi[7:0], iss.fe_addr_lo}))
        diffs = {diffs, " first-error capture;"};
    end
`endif
    foreach (addrs[i]) begin
      if (addrs[i] < DtcmWords && shadow_word(addrs[i]) !== iss.get_mem(addrs[i]))
        diffs = {
          diffs,
          $sformatf(
              " [%04h] expected %04h seen %04h;",
              addrs[i],
              iss.get_mem(
                  addrs[i]
              ),
              shadow_word(
                  addrs[i]
              )
          )
        };
    end
    return diffs;
  endfunction

  // Further tries of a packet with the values that the shared reference allows for its reads
  function automatic bit try_shared(trace_t tr, model_state_t state, ref hii_iss_rec rec);
    while (share_env.next_choice()) begin
      restore_model(state, rec);
      if (!rec.entry) iss.ext.rollback();
      share_env.begin_try();
      rec = iss.step();
      if (packet_diffs(tr, rec) == "") return 1;
    end
    return 0;
  endfunction

  // One model step for a retired packet, trying the prefixes of the pending DMA writes
  function automatic hii_iss_rec step_model(trace_t tr, output string diffs);
    hii_iss_rec   first;
    hii_iss_rec   rec;
    model_state_t state;
    int unsigned  beats;
    if (share_env != null) begin
      share_env.begin_packet(0, bus_cycle);
      share_env.begin_try();
    end
    if (dtcm_pending.size() == 0 && share_env == null) begin
      rec   = iss.step();
      diffs = packet_diffs(tr, rec);
      take_core_writes(rec);
      return rec;
    end
    save_model(state);
    first = iss.step();
    diffs = packet_diffs(tr, first);
    if (diffs == "") begin
      take_core_writes(first);
      return first;
    end
    beats = pending_beats();
    rec   = first;
    for (int unsigned n = 1; n <= beats; n++) begin
      restore_model(state, rec);
      apply_pending(n);
      if (share_env != null) share_env.begin_try();
      rec = iss.step();
      if (packet_diffs(tr, rec) == "") begin
        take_pending(n);
        take_core_writes(rec);
        race_new++;
        diffs = "";
        return rec;
      end
    end
    if (share_env != null) begin
      restore_model(state, rec);
      if (!rec.entry) iss.ext.rollback();
      share_env.begin_try();
      rec = iss.step();
      if (try_shared(tr, state, rec)) begin
        take_core_writes(rec);
        diffs = "";
        return rec;
      end
    end
    restore_model(state, rec);
    if (share_env != null) share_env.begin_try();
    rec = iss.step();
    return first;
  endfunction

  // The error NMI is requested by the error unit, so the design decides when it is entered.
  // An entry through slot 1 is accepted once for every rise of err_nmi_o and given to the model.
  function automatic void take_nmi_entry(trace_t tr);
    logic [23:0] vector;
    vector = iss.get_reg(RegVbr) [23:0] + 24'(VectorSlotBytes * int'(FaultNmi));
    if (!tr.entry || iss.entry_pending || nmi_requests == 0 || tr.pc !== vector) return;
    nmi_requests--;
    nmi_entries++;
    iss.entry_pending = 1;
    iss.entry_slot = int'(FaultNmi);
    iss.entry_return = iss.pc;
  endfunction

  // rst_ni in the middle of a run: the model goes back to reset state and keeps its memories
  task automatic core_reset(input int unsigned low_cycles);
    logic [ 7:0] prog_kept[];
    logic [15:0] dmem_kept[];
    @(negedge clk);
    running = 0;
    rst_n   = 1'b0;
    repeat (low_cycles) @(negedge clk);
    prog_kept = iss.prog;
    dmem_kept = iss.dmem;
    iss.reset();
    iss.set_pc(boot_addr);
    iss.prog = prog_kept;
    iss.dmem = dmem_kept;
    foreach (shadow_regs[n]) shadow_regs[n] = iss.get_reg(6'(n));
    nmi_requests = 0;
    wake_at = 0;
    irq_line0 = 1'b0;
    u_irq_check.restart();
    rst_n = 1'b1;
    last_retire = cycle;
    finished = 0;
    running = 1;
  endtask

  // Compare one retired packet with the model
  task automatic check_packet(trace_t tr);
    hii_iss_rec rec;
    string diffs;
    string reserved;
    logic [5:0] idx;
    logic [63:0] named;  // indices already in this record

    packets++;
    if (show_trace) $display("%0d: %s", cycle, trace_text(tr));

    reserved = "";
    named = '0;
    for (int i = 0; i < TraceRegWrites; i++) begin
      if (tr.regs[i].valid) begin
        idx = tr.regs[i].idx;
        if (named[idx]) reserved = {reserved, $sformatf(" %s named twice;", reg_name(idx))};
        named[idx] = 1'b1;
        if (!reg_exists(idx))
          reserved = {reserved, $sformatf(" write to reserved index %02h;", idx)};
        else shadow_regs[idx] = tr.regs[i].value & reg_mask(idx);
      end
    end
    for (int i = 0; i < TraceMemWrites; i++) begin
      if (tr.mems[i].valid && int'(tr.mems[i].addr) < DtcmWords)
        shadow_mem[int'(tr.mems[i].addr)] = tr.mems[i].data;
    end

    take_nmi_entry(tr);
    reserved = {reserved, u_irq_check.take_entry(tr, iss, cycle)};
    rec = step_model(tr, diffs);
    if (share_env != null) begin
      if (diffs == "") share_env.accept(rec);
      share_env.retired(0, bus_cycle, tr.entry);
    end
    u_irq_check.retired(rec, iss, cycle);
    diffs = {diffs, u_xmem.retired(rec)};
    if (!rec.entry && rec.fault == FaultNone) begin
      time_block(rec.pc);
      if (reload_armed && rec.pc == reload_pc) reload_external();
    end
    diffs = {reserved, diffs};

    // idle: raise interrupt line 0 a while after it commits, drop it at the next packet
    irq_line0 <= 1'b0;
    if (!rec.entry && rec.fault == FaultNone && iss.pbyte(rec.pc) [6:0] == 7'(OpIdle))
      wake_at = cycle + WakeDelay;

    if (diffs != "") begin
      $display("MISMATCH program %s cycle %0d packet %0d pc %06h:%s", prog_path, cycle, packets,
               rec.pc, diffs);
      $display("  expected: %s", rec.sprint());
      $display("  seen:     %s", trace_text(tr));
      finish_test(0, "mismatch with the reference model");
    end else if (rec.halt) begin
      // stop checking packets; the design keeps branching to itself
      if (CORES > 1 && !peers_halted()) halt_wait = cycle;
      else end_program();
    end
  endtask

  task automatic end_program();
    finished = 1;
    if (dma_case == "") begin
      fork
        final_sweep();
      join_none
    end
  endtask

  // Core 0 halted first: the other cores are checked on for a while
  function automatic bit peers_halted();
    for (int k = 1; k < CORES; k++) if (!core_held[k] && !share_env.halted[k]) return 0;
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // SLAVE PORT REFERENCE
  // ---------------------------------------------------------------------------
  // Expected responses and data of the slave port, from the AXI4 slave section of the
  // interface specification. Responses are sets (one bit per code) where the specification
  // leaves the choice open.
  typedef enum logic [2:0] {
    TargetNone,
    TargetItcm,
    TargetDtcm,
    TargetMmr,
    TargetPeerItcm
  } slave_target_e;

  typedef struct {
    logic [3:0]      id;
    logic [31:0]     addr;
    logic [7:0]      len;
    logic [2:0]      size;
    logic [1:0]      burst;
    longint unsigned accepted;
    int unsigned     number;
    int unsigned     beats;      // beats handled
    longint unsigned last_beat;
    logic [3:0]      errors;     // error codes some beat may answer
    bit              all_okay;   // every beat may answer OKAY
  } slave_burst_t;

  typedef struct {
    logic [31:0] data;
    logic [3:0]  strb;
    bit          last;
  } slave_wbeat_t;

  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [3:0] AllowOkay = 4'b0001;
  localparam logic [3:0] AllowSlvErr = 4'b0100;
  localparam logic [3:0] AllowDecErr = 4'b1000;

  slave_burst_t slave_aw[$];
  slave_burst_t slave_b[$];
  slave_burst_t slave_ar[$];
  slave_wbeat_t slave_w[$];
  int unsigned write_count = 0;
  int unsigned beat_count = 0;
  int unsigned slave_beats_checked = 0;
  int unsigned slave_errors = 0;
  longint unsigned longest_response = 0;  // cycles from a write's last W beat to its response
  string slave_first_error;
  logic err_nmi_q = 1'b0;

  function automatic void slave_error(string text);
    if (slave_errors == 0) slave_first_error = text;
    slave_errors++;
    $display("SLAVE-MISMATCH cycle %0d: %s", bus_cycle, text);
  endfunction

  function automatic slave_target_e slave_target(logic [31:0] addr);
    if (addr - SlvItcmBase < ItcmBytes) return TargetItcm;
    if (addr >= SlvDtcmBase && addr - SlvDtcmBase < 2 * DtcmWords) return TargetDtcm;
    if (addr >= SlvMmrBase && addr - SlvMmrBase < SlvMmrBytes) return TargetMmr;
    if (CORES > 1 && addr >= SlvItcm1Base && addr - SlvItcm1Base < ItcmBytes) return TargetPeerItcm;
    return TargetNone;
  endfunction

  // Burst forms the slave serves; others answer SLVERR on every beat
  function automatic bit burst_served(slave_burst_t req);
    logic [31:0] bytes;
    if (req.size > 3'd2) return 0;
    bytes = 32'd1 << req.size;
    if (req.burst == BurstWrap) begin
      if (!(req.len inside {8'd1, 8'd3, 8'd7, 8'd15})) return 0;
      if ((req.addr & (bytes - 1)) != 0) return 0;
    end
    return 1;
  endfunction

  function automatic logic [31:0] beat_address(slave_burst_t req, int unsigned beat);
    logic [31:0] bytes;
    logic [31:0] total;
    logic [31:0] base;
    bytes = 32'd1 << req.size;
    case (req.burst)
      BurstFixed: return req.addr;
      BurstWrap: begin
        total = bytes * (32'(req.len) + 1);
        base  = req.addr & ~(total - 1);
        return base + ((req.addr + 32'(beat) * bytes) & (total - 1));
      end
      default: begin
        if (beat == 0) return req.addr;
        return (req.addr & ~(bytes - 1)) + 32'(beat) * bytes;
      end
    endcase
  endfunction

  // Byte lanes of a beat of the given size at the given address
  function automatic logic [3:0] beat_lanes(logic [31:0] addr, logic [2:0] size);
    case (size)
      3'd0: return 4'b0001 << addr[1:0];
      3'd1: return addr[1] ? 4'b1100 : 4'b0011;
      default: return 4'b1111;
    endcase
  endfunction

  function automatic int unsigned dtcm_pair(logic [31:0] addr);
    return int'((addr - SlvDtcmBase) >> 2) * 2;
  endfunction

  function automatic int unsigned mmr_pair(logic [31:0] addr);
    return int'(MmrBase) + int'((addr - SlvMmrBase) >> 2) * 2;
  endfunction

  // One W beat against the burst at the head of slave_aw
  function automatic void write_beat(slave_wbeat_t wbeat);
    logic [31:0] addr;
    slave_target_e target;
    logic [3:0] allowed;
    int unsigned word;
    logic [1:0] half_strb;
    addr = beat_address(slave_aw[0], slave_aw[0].beats);
    target = slave_target(addr);
    allowed = AllowOkay;
    if (!burst_served(slave_aw[0])) begin
      allowed = AllowSlvErr;
    end else if (target == TargetNone || target != slave_target(slave_aw[0].addr)) begin
      allowed = AllowDecErr;
    end else if (target == TargetDtcm) begin
      word = dtcm_pair(addr);
      for (int h = 0; h < 2; h++) begin
        half_strb = wbeat.strb[2*h+:2];
        if (half_strb == 2'b01 || half_strb == 2'b10) allowed = AllowSlvErr;
      end
      if (allowed == AllowOkay) begin
        for (int h = 0; h < 2; h++) begin
          dtcm_pending_t entry;
          if (wbeat.strb[2*h+:2] != 2'b11) continue;
          entry.word = word + h;
          entry.value = wbeat.data[16*h+:16];
          entry.beat = beat_count;
          entry.write = slave_aw[0].number;
          entry.accepted = bus_cycle;
          entry.settle = 0;
          entry.answered = 0;
          entry.orphan = 0;
          dtcm_pending.push_back(entry);
        end
        beat_count++;
      end
    end else if (target == TargetItcm) begin
      for (int i = 0; i < 4; i++) begin
        itcm_pending_t entry;
        if (!wbeat.strb[i]) continue;
        entry.byte_addr = int'(addr & ~32'd3) + i;
        entry.value = wbeat.data[8*i+:8];
        entry.write = slave_aw[0].number;
        itcm_pending.push_back(entry);
      end
    end else if (target == TargetPeerItcm) begin
      // the bench loads the other cores' ITCM before they start, and their models hold the image
    end else begin
      word = mmr_pair(addr);
      for (int h = 0; h < 2; h++) begin
        half_strb = wbeat.strb[2*h+:2];
        if (word + h < int'(MmrUnitBase)) begin
          if (half_strb != 2'b00) allowed = AllowSlvErr;
          else if (allowed == AllowOkay) allowed = AllowOkay | AllowSlvErr;
        end else if (half_strb == 2'b01 || half_strb == 2'b10) begin
          allowed = AllowSlvErr;
        end else if (half_strb == 2'b11 && hii_iss::mpu_window(16'(word + h))) begin
          mpu_pending.push_back('{16'(word + h), wbeat.data[16*h+:16], slave_aw[0].number});
        end
      end
    end
    slave_aw[0].errors = slave_aw[0].errors | (allowed & ~AllowOkay);
    if (!allowed[0]) slave_aw[0].all_okay = 0;
    slave_aw[0].beats++;
    if (wbeat.last != (slave_aw[0].beats == int'(slave_aw[0].len) + 1))
      slave_error(
          $sformatf(
          "WLAST %0b on beat %0d of write %0d", wbeat.last, slave_aw[0].beats, slave_aw[0].number));
    if (slave_aw[0].beats == int'(slave_aw[0].len) + 1) begin
      slave_aw[0].last_beat = bus_cycle;
      slave_b.push_back(slave_aw.pop_front());
    end
  endfunction

  function automatic void write_response(logic [3:0] id, logic [1:0] resp);
    slave_burst_t req;
    logic [3:0] allowed;
    if (slave_b.size() == 0) begin
      slave_error($sformatf("write response ID %0d with no finished write", id));
      return;
    end
    req = slave_b.pop_front();
    if (bus_cycle - req.last_beat > longest_response) longest_response = bus_cycle - req.last_beat;
    allowed = req.errors | (req.all_okay ? AllowOkay : 4'b0000);
    if (id != req.id)
      slave_error($sformatf("write %0d ID %0d answered with ID %0d", req.number, req.id, id));
    if (!allowed[resp])
      slave_error($sformatf(
                  "write %0d at %08h (len %0d size %0d burst %0d) answered %0d, allowed %04b",
                  req.number,
                  req.addr,
                  req.len,
                  req.size,
                  req.burst,
                  resp,
                  allowed
                  ));
    foreach (dtcm_pending[i]) begin
      if (dtcm_pending[i].write == req.number && !dtcm_pending[i].orphan) begin
        dtcm_pending[i].answered = 1;
        dtcm_pending[i].settle   = bus_cycle + SettleCycles;
        if (share_env != null)
          share_env.dma_write(dtcm_pending[i].word, dtcm_pending[i].value,
                              dtcm_pending[i].accepted, bus_cycle, 0, dtcm_pending[i].beat + 1);
      end
    end
    for (int i = 0; i < itcm_pending.size();) begin
      if (itcm_pending[i].write == req.number) begin
        iss.load_byte(itcm_pending[i].byte_addr, itcm_pending[i].value);
        itcm_pending.delete(i);
      end else begin
        i++;
      end
    end
    for (int i = 0; i < mpu_pending.size();) begin
      if (mpu_pending[i].write == req.number) begin
        iss.port_write(mpu_pending[i].addr, mpu_pending[i].value);
        mpu_pending.delete(i);
      end else begin
        i++;
      end
    end
  endfunction

  function automatic bit write_pending(int unsigned addr);
    foreach (dtcm_pending[i]) if (dtcm_pending[i].word == addr) return 1;
    return 0;
  endfunction

  // Orphans of a word that a DMA read has seen: the slave wrote the beats up to the one whose
  // value came back, or none from the word's first orphan on
  function automatic void resolve_orphans(int unsigned addr, logic [15:0] value);
    int last_hit;
    int first;
    last_hit = -1;
    first = -1;
    foreach (dtcm_pending[i]) begin
      if (!dtcm_pending[i].orphan || dtcm_pending[i].word != addr) continue;
      if (first < 0) first = i;
      if (dtcm_pending[i].value == value) last_hit = i;
    end
    if (first < 0) return;
    if (last_hit >= 0) begin
      for (int i = 0; i <= last_hit;) begin
        if (dtcm_pending[i].orphan) begin
          dtcm_pending_t entry;
          entry = dtcm_pending[i];
          dtcm_pending.delete(i);
          last_hit--;
          take_entry(entry);
        end else begin
          i++;
        end
      end
    end else if (value == model_word(addr)) begin
      for (int i = first; i < dtcm_pending.size();) begin
        if (dtcm_pending[i].orphan) dtcm_pending.delete(i);
        else i++;
      end
    end
  endfunction

  function automatic void read_beat(logic [3:0] id, logic [31:0] data, logic [1:0] resp, bit last);
    slave_burst_t req;
    logic [31:0] addr;
    slave_target_e target;
    logic [3:0] allowed;
    logic [3:0] lanes;
    int unsigned word;
    string where;
    if (slave_ar.size() == 0) begin
      slave_error($sformatf("read data ID %0d with no read", id));
      return;
    end
    req = slave_ar[0];
    addr = beat_address(req, req.beats);
    target = slave_target(addr);
    lanes = beat_lanes(addr, req.size);
    where = $sformatf("read %0d beat %0d at %08h", req.number, req.beats, addr);
    allowed = AllowOkay;
    slave_beats_checked++;
    if (id != req.id) slave_error($sformatf("%s: ID %0d answered with ID %0d", where, req.id, id));
    if (last != (req.beats == int'(req.len))) slave_error($sformatf("%s: RLAST %0b", where, last));

    if (!burst_served(req)) begin
      allowed = AllowSlvErr;
    end else if (target == TargetNone || target != slave_target(req.addr)) begin
      allowed = AllowDecErr;
    end else if (target == TargetDtcm) begin
      word = dtcm_pair(addr);
      // a word with an uncorrectable error answers SLVERR until a write repairs it; an error
      // in the other half of the row is left open
      for (int h = 0; h < 2; h++) begin
        if (!dtcm_poisoned.exists(word + h)) continue;
        if (lanes[2*h+:2] == 2'b00 || write_pending(word + h)) allowed = allowed | AllowSlvErr;
        else allowed = AllowSlvErr;
      end
      if (resp == RespOkay) begin
        for (int h = 0; h < 2; h++) begin
          logic [15:0] mask;
          logic [15:0] seen;
          logic [15:0] values[$];
          bit ok;
          if (lanes[2*h+:2] == 2'b00) continue;
          mask = {{8{lanes[2*h+1]}}, {8{lanes[2*h]}}};
          seen = data[16*h+:16];
          dtcm_read_values(word + h, req.accepted, values);
          ok = 0;
          foreach (values[v]) if (((values[v] ^ seen) & mask) == 16'h0000) ok = 1;
          if (!ok)
            slave_error($sformatf(
                        "%s: DTCM word %04h read %04h (lanes %04b), model %04h",
                        where,
                        word + h,
                        seen,
                        lanes,
                        model_word(
                            word + h
                        )
                        ));
          else if (mask == 16'hFFFF) resolve_orphans(word + h, seen);
        end
      end
    end else if (target == TargetItcm) begin
      word = int'(addr & ~32'd3);
      for (int i = 0; i < 4; i++) begin
        logic [7:0] expected;
        bit pending;
        if (!lanes[i]) continue;
        expected = iss.pbyte(24'(word + i));
        pending  = 0;
        foreach (itcm_pending[p])
        if (itcm_pending[p].byte_addr == word + i && itcm_pending[p].value == data[8*i+:8])
          pending = 1;
        if (resp == RespOkay && data[8*i+:8] !== expected && !pending)
          slave_error(
              $sformatf(
              "%s: ITCM byte %06h read %02h, model %02h", where, word + i, data[8*i+:8], expected));
      end
    end else if (target == TargetPeerItcm) begin
      // not read back by the cluster programs
    end else begin
      word = mmr_pair(addr);
      for (int h = 0; h < 2; h++) begin
        if (lanes[2*h+:2] == 2'b00) continue;
        if (word + h < int'(MmrUnitBase)) begin
          allowed = AllowSlvErr;
          if ((data[16*h+:16] & {{8{lanes[2*h+1]}}, {8{lanes[2*h]}}}) != 16'h0000)
            slave_error($sformatf(
                        "%s: core register window read %04h, not zero", where, data[16*h+:16]));
        end
      end
    end
    if (!allowed[resp])
      slave_error($sformatf(
                  "%s (len %0d size %0d burst %0d): response %0d, allowed %04b",
                  where,
                  req.len,
                  req.size,
                  req.burst,
                  resp,
                  allowed
                  ));
    slave_ar[0].beats++;
    if (slave_ar[0].beats == int'(req.len) + 1) void'(slave_ar.pop_front());
  endfunction

  // Everything in flight is forgotten by the slave at rst_ni
  function automatic void slave_reset();
    slave_aw.delete();
    slave_b.delete();
    slave_ar.delete();
    slave_w.delete();
    foreach (dtcm_pending[i]) if (!dtcm_pending[i].answered) dtcm_pending[i].orphan = 1;
    if (itcm_pending.size() != 0)
      slave_error(
          $sformatf(
          "%0d ITCM bytes written by DMA were cut off by reset, not followed", itcm_pending.size()
          ));
    itcm_pending.delete();
    mpu_pending.delete();
  endfunction

  // The model takes DMA writes whose responses came back long enough ago. Orphans stay, except
  // those of a word that a later write overwrites.
  function automatic void settle_pending(bit all);
    for (int i = 0; i < dtcm_pending.size();) begin
      dtcm_pending_t entry;
      if (dtcm_pending[i].orphan) begin
        i++;
        continue;
      end
      if (!dtcm_pending[i].answered || (!all && bus_cycle < dtcm_pending[i].settle)) break;
      entry = dtcm_pending[i];
      dtcm_pending.delete(i);
      for (int j = 0; j < i;) begin
        if (dtcm_pending[j].word == entry.word) begin
          dtcm_pending.delete(j);
          i--;
        end else begin
          j++;
        end
      end
      take_entry(entry);
    end
  endfunction

  // Handshakes are sampled one step after the falling edge, where they are stable
  initial begin
    forever begin
      @(negedge clk);
      #1;
      bus_cycle++;
      if (!rst_n) begin
        err_nmi_q = 1'b0;
        slave_reset();
        continue;
      end
      if (err_nmi && !err_nmi_q) nmi_requests++;
      err_nmi_q = err_nmi;
      if (s_axi_awvalid && s_axi_awready) begin
        slave_burst_t req;
        req.id = s_axi_awid;
        req.addr = s_axi_awaddr;
        req.len = s_axi_awlen;
        req.size = s_axi_awsize;
        req.burst = s_axi_awburst;
        req.accepted = bus_cycle;
        req.number = write_count++;
        req.beats = 0;
        req.last_beat = 0;
        req.errors = 4'b0000;
        req.all_okay = 1;
        slave_aw.push_back(req);
      end
      if (s_axi_wvalid && s_axi_wready) begin
        slave_wbeat_t wbeat;
        wbeat.data = s_axi_wdata;
        wbeat.strb = s_axi_wstrb;
        wbeat.last = s_axi_wlast;
        slave_w.push_back(wbeat);
      end
      while (slave_w.size() != 0 && slave_aw.size() != 0) write_beat(slave_w.pop_front());
      if (s_axi_bvalid && s_axi_bready) write_response(s_axi_bid, s_axi_bresp);
      if (s_axi_arvalid && s_axi_arready) begin
        slave_burst_t req;
        req.id = s_axi_arid;
        req.addr = s_axi_araddr;
        req.len = s_axi_arlen;
        req.size = s_axi_arsize;
        req.burst = s_axi_arburst;
        req.accepted = bus_cycle;
        req.number = 0;
        req.beats = 0;
        req.last_beat = 0;
        req.errors = 4'b0000;
        req.all_okay = 1;
        slave_ar.push_back(req);
      end
      if (s_axi_rvalid && s_axi_rready) read_beat(s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast);
      settle_pending(0);
      if (slave_errors != 0 && !finished)
        finish_test(0, $sformatf("slave port differs from the specification: %s", slave_first_error
                    ));
      if (dma_case != "" && !dma_case_done && bus_cycle >= max_cycles)
        finish_test(0, $sformatf("DMA case %s did not finish in %0d cycles", dma_case, max_cycles));
    end
  end

  // ---------------------------------------------------------------------------
  // MONITOR AND WATCHDOG
  // ---------------------------------------------------------------------------
  initial begin
    forever begin
      @(posedge clk);
      if (running && !finished) monitor_cycle();
    end
  end

  task automatic monitor_cycle();
    cycle++;
    peer_trace = core_trace;
    take_peer_writes();
    u_irq_check.sample(cycle);
    if (wake_at != 0 && cycle >= wake_at) begin
      irq_line0 <= 1'b1;
      wake_at = 0;
    end
    if (halt_wait != 0) begin
      if (peers_halted() || cycle - halt_wait > PeerHaltLimit) end_program();
    end else if (trace.valid) begin
      last_retire = cycle;
      check_packet(trace);
    end else if (cycle - last_retire > IdleLimit && !u_jtag_cases.hold_watchdog) begin
      finish_test(0, $sformatf(
                  "watchdog: no packet retired for %0d cycles at cycle %0d, model pc %06h",
                  IdleLimit,
                  cycle,
                  iss.pc
                  ));
    end
    if (!finished && u_irq_check.failure != "") finish_test(0, u_irq_check.failure);
    if (!finished && cycle >= max_cycles)
      finish_test(0, $sformatf("cycle limit %0d reached, model pc %06h", max_cycles, iss.pc));
    if (CORES > 1 && !finished) ->peer_tick;
  endtask

  // DTCM words that the other cores stored, taken into core 0's model
  function automatic void take_peer_writes();
    if (share_env == null) return;
    while (share_env.peer_addr[0].size() != 0) begin
      int unsigned addr;
      logic [15:0] value;
      addr  = share_env.peer_addr[0].pop_front();
      value = share_env.peer_value[0].pop_front();
      iss.load_word(addr, value);
      note_change(addr, value, bus_cycle - 2);
      if (dtcm_poisoned.exists(addr)) dtcm_poisoned.delete(addr);
    end
  endfunction

  // A DMA case runs beside the program; the DTCM is compared once both have ended and the
  // model has taken every DMA write
  task automatic run_dma_case();
    // traffic shape by seed: defaults, back to back, heavy backpressure, W after AW
    case (seed % 4)
      2: u_dma.configure(0, 0, 0, 1'b1);
      3: u_dma.configure(60, 8, 70, 1'b1);
      0: u_dma.configure(20, 2, 20, 1'b0);
      default: ;
    endcase
    if (dma_case == "adc") u_adc.run();
    else if (dma_case.substr(0, 4) == "jtag_") u_jtag_cases.run(dma_case);
    else u_cases.run(dma_case);
    wait (finished);
    u_dma.wait_idle();
    repeat (DrainCycles) @(negedge clk);
    settle_pending(1);
    if (dtcm_pending.size() != 0)
      slave_error($sformatf(
                  "%0d DMA writes cut off by reset were never read back", dtcm_pending.size()));
    dma_case_done = 1;
    if (slave_errors != 0)
      finish_test(0, $sformatf("slave port differs from the specification: %s", slave_first_error));
    $display("DMA case %s: %0d writes, %0d read beats checked, %0d packets saw a DMA write %s",
             dma_case, write_count, slave_beats_checked, race_new,
             $sformatf("in flight, %0d error NMI entries, longest write response %0d cycles",
                       nmi_entries, longest_response));
    final_sweep();
  endtask

  // +dma=NAME selects a DMA case; a program named dma_NAME.s selects its own
  function automatic string case_from_path(string path);
    int start;
    int stop;
    string name;
    start = 0;
    stop  = path.len();
    for (int i = 0; i < path.len(); i++) begin
      if (path[i] == "/") start = i + 1;
    end
    for (int i = path.len() - 1; i > start; i--) begin
      if (path[i] == ".") begin
        stop = i;
        break;
      end
    end
    name = path.substr(start, stop - 1);
    if (name.len() > 4 && name.substr(0, 3) == "dma_") return name;
    if (name.len() > 5 && name.substr(0, 4) == "jtag_") return name;
    return "";
  endfunction

  // The other cores' ITCMs get the program through the slave port before any core starts
  task automatic load_peer_itcm();
    bit [31:0] words[int unsigned];
    int unsigned tags[$];
    foreach (image.prog[a]) if (a < ItcmBytes) words[a>>2] = 32'h0;
    foreach (words[w]) begin
      for (int i = 0; i < 4; i++)
        words[w][8*i+:8] = image.prog.exists(4 * w + i) ? image.prog[4*w+i] : 8'h00;
    end
    for (int k = 1; k < CORES; k++) begin
      if (core_held[k]) continue;
      foreach (words[w]) begin
        logic [31:0] data[$];
        logic [3:0] strb[$];
        data.push_back(words[w]);
        strb.push_back(4'hF);
        tags.push_back(u_dma.start_write(0, SlvItcm1Base + 32'(4 * w), 3'd2, 2'b01, data, strb));
      end
    end
    foreach (tags[i]) u_dma.wait_tag(tags[i]);
    repeat (4) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // TEST SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    logic [ImemCheckWidth+31:0] icode;
    logic [DmemCheckWidth+15:0] dcode;
    logic [31:0] word;
    bit [31:0] itcm_words[int unsigned];

    // +params prints the parameters of the build, which the runners read, and ends
    if ($test$plusargs("params")) begin
      $display("PARAMS ITCM_KB=%0d DTCM_KB=%0d DTCM_BANKS=%0d ICACHE_KB=%0d IRQ_LINES=%0d", ItcmKb,
               DtcmKb, DtcmBanks, IcacheKb, IrqLines);
      $finish;
    end

    // The design starts from random state, so its assertions wait for the reset
    $assertoff;
    fetch_en = 1'b0;
    // rst_ni falls after time zero, so that every asynchronous reset sees its edge before the
    // first clock edge and no flop of random state drives an SRAM write
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    irq_line0 = 1'b0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    show_trace = $test$plusargs("trace");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    process::self().srandom(seed);
    u_dma.set_seed(seed);

    image = new();
    if ($value$plusargs("random=%d", random_packets)) begin
      generator = new(ItcmBytes, DtcmWords);
      generator.make(random_packets, image);
      if ($test$plusargs("irq_random")) boot_addr = u_irq_check.random_setup(image);
      prog_path = $sformatf("random seed %0d", seed);
      if ($value$plusargs("dump=%s", dump_path)) write_image(dump_path);
    end else if (!$value$plusargs("prog=%s", prog_path)) begin
      $display("FAIL: no +prog=<image file> or +random=<packets>");
      $display("0 passed, 1 failed");
      $fatal(1, "no program");
    end else if (!image.read(prog_path)) begin
      foreach (image.errors[i]) $display("%s", image.errors[i]);
      prog_path = prog_path;
      $display("FAIL %s: image not read", prog_path);
      $display("0 passed, 1 failed");
      $fatal(1, "bad image");
    end
    if (!$value$plusargs("dma=%s", dma_case) && !$value$plusargs("random=%d", random_packets))
      dma_case = case_from_path(prog_path);

    // reference model
    iss = new(ItcmBytes, DtcmWords);
    u_xmem.install(iss);
    iss.set_pc(boot_addr);
    foreach (image.prog[a]) begin
      if (a >= ItcmBytes && a < ExtProgBase)
        $display("note: program byte at %06h is outside every program region", a);
      iss.load_byte(a, image.prog[a]);
    end
    foreach (image.data[a]) iss.load_word(a, image.data[a]);
    foreach (shadow_regs[n]) shadow_regs[n] = iss.get_reg(6'(n));

    // shared DTCM reference: always in the cluster build, on request (+share_check) with one core
    if (CORES > 1 || $test$plusargs("share_check")) begin
      tb_share_port port;
      share_env = new(CORES, DtcmWords);
      share_env.show = $test$plusargs("share_trace");
      foreach (image.data[a]) if (a < DtcmWords) share_env.image_word[a] = image.data[a];
      port = new(share_env, 0, iss);
      iss.share = port;
      if ($test$plusargs("hold_core1")) core_held = '1;
      core_held[0] = 1'b0;
      void'($value$plusargs("boot1=%h", peer_boot_addr));
    end

    // external program and its bench options
    configure_memory();
    load_external();
    if (!$value$plusargs("random=%d", random_packets)) read_source_options(prog_path);
    if (!external_options()) begin
      $display("FAIL %s: a bench option does not parse", prog_path);
      $display("0 passed, 1 failed");
      $fatal(1, "bad option");
    end

    // ITCM: zeros, then the program words
    encode_itcm(32'h0, icode);
`ifndef TB_GATE
    u_dut.gen_tile[0].u_tile.u_itcm.u_sram.fill(icode);
`else
    u_gate_tcm.itcm_fill(icode);
`endif
    foreach (image.prog[a]) begin
      if (a < ItcmBytes) itcm_words[a>>2] = 32'h0;
    end
    foreach (itcm_words[w]) begin
      for (int i = 0; i < 4; i++) begin
        word[8*i+:8] = image.prog.exists(4 * w + i) ? image.prog[4*w+i] : 8'h00;
      end
      encode_itcm(word, icode);
`ifndef TB_GATE
      u_dut.gen_tile[0].u_tile.u_itcm.u_sram.poke($clog2(ItcmWords)'(w), icode);
`else
      u_gate_tcm.itcm_poke(w, icode);
`endif
    end
    foreach (itcm_ecc_words[i]) begin
      for (int b = 0; b < 4; b++) begin
        word[8*b+:8] = image.prog.exists(4 * itcm_ecc_words[i] + b) ?
            image.prog[4*itcm_ecc_words[i]+b] : 8'h00;
      end
      encode_itcm(word, icode);
      icode[1:0] = ~icode[1:0];
`ifndef TB_GATE
      u_dut.gen_tile[0].u_tile.u_itcm.u_sram.poke($clog2(ItcmWords)'(itcm_ecc_words[i]), icode);
`else
      u_gate_tcm.itcm_poke(itcm_ecc_words[i], icode);
`endif
    end

    // DTCM: zeros, then the data words, bank by bank
    encode_dtcm(16'h0, dtcm_zero);
    foreach (image.data[a]) begin
      if (a < DtcmWords) begin
        logic [BankBits-1:0] bank;
        int unsigned row;
        encode_dtcm(image.data[a], dcode);
        dtcm_place(AddrBits'(a), bank, row);
        bank_code[bank][row] = dcode;
      end else begin
        $display("note: data word at %04h is outside the DTCM, not loaded", a);
      end
    end
    load_go = 1'b1;
    wait (banks_loaded == DtcmBanks);

    // reset and start at address 0
    repeat (5) @(negedge clk);
    // +rtl_asserts_off keeps the design's assertions off, to see what the bench's own checks
    // say after an assertion has failed; a run with it proves nothing
    if (!$test$plusargs("rtl_asserts_off")) $asserton;
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (CORES > 1) load_peer_itcm();
    fetch_en = 1'b1;
    running  = 1;
    if (traffic_on && dma_case == "") begin
      fork
        run_traffic();
      join_none
    end

    if (dma_case != "") run_dma_case();
  end

endmodule
