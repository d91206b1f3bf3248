// rst_ni asserted just before clk_i edges while the ITCM, the DTCM and the cache are written.
module tb_reset_race;

  timeunit 1ns; timeprecision 10ps;

  import hii_pkg::*;
  import tb_image_pkg::*;

  localparam realtime ClockHalf = 5.0;
  localparam int unsigned ResetCycles = 20;
  localparam int unsigned ItcmTrafficFirst = 32'h0000_4000;  // ITCM bytes written by DMA
  localparam int unsigned ItcmTrafficWords = 4096;
  localparam int unsigned DtcmTrafficFirst = 32'h6000;  // DTCM words written by DMA
  localparam int unsigned DtcmTrafficWords = 4096;
  localparam int unsigned DmaWorkers = 2;
  localparam logic [31:0] ExternalBase = 32'h8000_0000;
  localparam int unsigned ExternalFirst = 32'h10_0000;
  localparam int unsigned MinCutWrites = 8;  // per memory, or the run shows nothing

  // ---------------------------------------------------------------------------
  // CLOCKS AND PINS
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic tck = 1'b0;
  logic rst_n = 1'b1;
  logic trst_n = 1'b0;
  logic fetch_en = 1'b0;

  always #(ClockHalf) clk = ~clk;
  always #50 tck = ~tck;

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

  logic [3:0] s_axi_awid, s_axi_arid, s_axi_bid, s_axi_rid;
  logic [31:0] s_axi_awaddr, s_axi_araddr, s_axi_wdata, s_axi_rdata;
  logic [7:0] s_axi_awlen, s_axi_arlen;
  logic [2:0] s_axi_awsize, s_axi_arsize, s_axi_awprot, s_axi_arprot;
  logic [1:0] s_axi_awburst, s_axi_arburst, s_axi_bresp, s_axi_rresp;
  logic [3:0] s_axi_awcache, s_axi_arcache, s_axi_wstrb;
  logic s_axi_awvalid, s_axi_awready, s_axi_wlast, s_axi_wvalid, s_axi_wready;
  logic s_axi_bvalid, s_axi_bready, s_axi_arvalid, s_axi_arready;
  logic s_axi_rlast, s_axi_rvalid, s_axi_rready;

  /* verilator lint_off UNUSEDSIGNAL */
  logic tdo, tdo_oe, core_idle, halted, err_nmi, reset_req;
  trace_t trace;
  /* verilator lint_on UNUSEDSIGNAL */

  // +reset_at_edge hands rst_ni to the design at the next rising edge only, a control run that
  // shows what the memories see when the whole design takes its reset on a clock edge
  logic dut_rst_n;
  bit   reset_at_edge;

  initial reset_at_edge = $test$plusargs("reset_at_edge");

  always @(rst_n) if (!reset_at_edge) dut_rst_n = rst_n;

  always @(posedge clk) if (reset_at_edge) dut_rst_n <= rst_n;

  hii_dsp_top u_dut (
      .clk_i          (clk),
      .rst_ni         (dut_rst_n),
      .fetch_en_i     (fetch_en),
      .boot_addr_i    ('0),
      .test_en_i      (1'b0),
      .irq_i          ('0),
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
      .tms_i          (1'b1),
      .tdi_i          (1'b0),
      .trst_ni        (trst_n),
      .tdo_o          (tdo),
      .tdo_oe_o       (tdo_oe),
      .core_idle_o    (core_idle),
      .halted_o       (halted),
      .err_nmi_o      (err_nmi),
      .reset_req_o    (reset_req),
      .trace_o        (trace)
  );

  // ---------------------------------------------------------------------------
  // OUTSIDE MODELS
  // ---------------------------------------------------------------------------
  axi_mem_model u_mem (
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

  // ---------------------------------------------------------------------------
  // PORTS WHILE RST_NI IS LOW
  // ---------------------------------------------------------------------------
  // The slave holds its ready signals low and the master drives no valid from the fall of
  // rst_ni on, so they are checked between the fall and the next clock edge as well
  int unsigned port_failures = 0;
  int unsigned port_checks = 0;

  task automatic check_ports(string when);
    port_checks++;
    if (s_axi_awready !== 1'b0 || s_axi_wready !== 1'b0 || s_axi_arready !== 1'b0) begin
      port_failures++;
      if (port_failures <= 10)
        $display("FAIL cycle %0d: slave ready %b%b%b (aw, w, ar) %s", sram_macro_pkg::cycle,
                 s_axi_awready, s_axi_wready, s_axi_arready, when);
    end
    if (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 || m_axi_arvalid !== 1'b0) begin
      port_failures++;
      if (port_failures <= 10)
        $display("FAIL cycle %0d: master valid %b%b%b (aw, w, ar) %s", sram_macro_pkg::cycle,
                 m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, when);
    end
  endtask

  always @(posedge clk or negedge clk) begin
    if (!rst_n && trst_n) begin
      #0.01;
      if (!rst_n) check_ports("in reset");
    end
  end

  always @(negedge clk) sram_macro_pkg::cycle++;

  // ---------------------------------------------------------------------------
  // DMA TRAFFIC
  // ---------------------------------------------------------------------------
  bit traffic = 1'b0;
  int unsigned dma_writes = 0;
  int unsigned dma_cut = 0;

  task automatic dma_worker(int unsigned worker);
    logic [31:0] data[$];
    logic [3:0] strb[$];
    logic [31:0] addr;
    logic [1:0] resp;
    int unsigned beats;
    bit aborted;
    forever begin
      wait (traffic && rst_n);
      data.delete();
      strb.delete();
      beats = 1 + $urandom_range(7);
      for (int unsigned beat = 0; beat < beats; beat++) begin
        data.push_back($urandom());
        strb.push_back(4'b1111);
      end
      if ($urandom_range(1) == 0)
        addr = ItcmTrafficFirst + 4 * $urandom_range(ItcmTrafficWords - 8);
      else addr = 32'h0010_0000 + 2 * (DtcmTrafficFirst + 2 * $urandom_range(DtcmTrafficWords / 2 - 8));
      u_dma.write_burst(4'(worker), addr, 3'd2, 2'b01, data, strb, resp, aborted);
      if (aborted) dma_cut++;
      else dma_writes++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // COMPARE
  // ---------------------------------------------------------------------------
  task automatic compare_all();
    sram_macro_pkg::compared = 0;
    ->sram_macro_pkg::compare;
    wait (sram_macro_pkg::compared == sram_macro_pkg::macros);
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  tb_image image;
  string prog_path;
  int unsigned resets = 200;
  int unsigned delay_ps = 3000;
  int unsigned lead_ps = 0;  // a fixed lead in place of the random one, for a control run
  int unsigned cut_resets = 0;
  int unsigned failed_resets = 0;
  int unsigned passed_resets = 0;

  initial begin
    logic [31:0] word;
    logic [1:0] resp;
    int unsigned failures_before;
    int unsigned writes_before;
    int unsigned run_cycles;
    int unsigned low_cycles;
    realtime lead;

    // The design starts from random state, so its assertions wait for the reset. rst_ni falls
    // after time zero, so that every asynchronous reset sees its edge.
    $assertoff;
    #1 rst_n = 1'b0;

    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("enable_delay_ps=%d", delay_ps));
    void'($value$plusargs("reset_lead_ps=%d", lead_ps));
    if (lead_ps > 4900) $fatal(1, "+reset_lead_ps must be below half a clock period");
    if (delay_ps < 200 || delay_ps > 4800) $fatal(1, "+enable_delay_ps must be 200 to 4800");
    sram_macro_pkg::enable_delay = real'(delay_ps) / 1000.0;
    u_mem.latency_min = 1;
    u_mem.latency_max = 8;
    image = new();
    if (!$value$plusargs("prog=%s", prog_path) || !image.read(prog_path)) begin
      $display("FAIL: no program image (+prog=FILE)");
      $fatal(1, "no program");
    end

    // both resets with both clocks running, then the program through DMA
    repeat (ResetCycles) @(negedge clk);
    @(negedge tck);
    trst_n = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    $asserton;
    foreach (image.prog[addr]) begin
      if (addr >= ExternalFirst) u_mem.write_byte(ExternalBase + addr, image.prog[addr]);
    end
    for (int unsigned addr = 0; addr < ExternalFirst; addr += 4) begin
      automatic bit used = 1'b0;
      for (int unsigned index = 0; index < 4; index++) begin
        used |= image.prog.exists(addr + index);
        word[8*index+:8] = image.prog.exists(addr + index) ? image.prog[addr+index] : 8'h00;
      end
      if (!used) continue;
      u_dma.write32(addr, word, 4'b1111, resp);
      if (resp != 2'b00) $fatal(1, "program load at 0x%0h answered %0d", addr, resp);
    end
    u_dma.write32(32'h0010_0000 + 2 * 32'h7f00, 32'h0, 4'b1111, resp);
    compare_all();
    fetch_en = 1'b1;
    traffic  = 1'b1;
    for (int unsigned worker = 0; worker < DmaWorkers; worker++) begin
      fork
        automatic int unsigned id = worker;
        dma_worker(id);
      join_none
    end

    // rst_ni falls lead ns before a rising edge, lead below the enable delay
    for (int unsigned n = 0; n < resets; n++) begin
      run_cycles = (n % 4 == 0) ? 10 + $urandom_range(300) : 300 + $urandom_range(700);
      repeat (run_cycles) @(negedge clk);
      lead = real'(10 + $urandom_range(delay_ps / 10 - 20)) / 100.0;
      if (lead_ps != 0) lead = real'(lead_ps) / 1000.0;
      writes_before = 0;
      foreach (sram_macro_pkg::cut_writes[kind]) writes_before += sram_macro_pkg::cut_writes[kind];
      /* verilator lint_off ZERODLY */
      #(ClockHalf - lead);
      sram_macro_pkg::watch_cycle = sram_macro_pkg::cycle;
      rst_n = 1'b0;
      #(lead / 2);
      /* verilator lint_on ZERODLY */
      check_ports("between the fall of rst_ni and the next edge");
      low_cycles = 1 + $urandom_range(4);
      repeat (low_cycles) @(negedge clk);

      failures_before = sram_macro_pkg::failures;
      compare_all();
      foreach (sram_macro_pkg::cut_writes[kind]) writes_before -= sram_macro_pkg::cut_writes[kind];
      if (writes_before != 0) cut_resets++;
      if (sram_macro_pkg::failures != failures_before) begin
        failed_resets++;
        $display("reset %0d at cycle %0d, %0.2f ns before the edge: %0d rows changed", n,
                 sram_macro_pkg::watch_cycle, lead, sram_macro_pkg::failures - failures_before);
      end else begin
        passed_resets++;
      end
      rst_n = 1'b1;
    end

    // the last run, then one more compare
    repeat (500) @(negedge clk);
    traffic = 1'b0;
    repeat (200) @(negedge clk);
    failures_before = sram_macro_pkg::failures;
    compare_all();
    if (sram_macro_pkg::failures != failures_before) failed_resets++;

    $display("reset_race: %0d resets, enable delay %0d ps, %0d cut a presented write", resets,
             delay_ps, cut_resets);
    foreach (sram_macro_pkg::cut_writes[kind]) begin
      $display("reset_race: %s writes presented at a reset edge %0d, with pins moving %0d", kind,
               sram_macro_pkg::cut_writes[kind], sram_macro_pkg::moved_writes.exists(kind) ?
               sram_macro_pkg::moved_writes[kind] : 0);
    end
    $display("reset_race: %0d macros, %0d macro writes, %0d lost at a reset edge, %0d rows changed",
             sram_macro_pkg::macros, sram_macro_pkg::writes, sram_macro_pkg::lost_writes,
             sram_macro_pkg::failures);
    $display("reset_race: %0d macro edges with pins moving within the enable delay",
             sram_macro_pkg::moved_edges);
    $display("reset_race: %0d DMA writes answered, %0d cut; %0d port checks in reset, %0d failed",
             dma_writes, dma_cut, port_checks, port_failures);
    if (u_mem.protocol_errors != 0) begin
      $display("FAIL: %0d protocol errors at the memory model", u_mem.protocol_errors);
      failed_resets++;
    end
    if (port_failures != 0) failed_resets++;
    for (int index = 0; index < 3; index++) begin
      string kind;
      kind = index == 0 ? "DTCM" : index == 1 ? "ITCM" : "cache";
      if (!sram_macro_pkg::cut_writes.exists(kind) ||
          sram_macro_pkg::cut_writes[kind] < MinCutWrites) begin
        $display("FAIL: fewer than %0d %s writes were presented at a reset edge", MinCutWrites,
                 kind);
        failed_resets++;
      end
    end
    $display("%0d passed, %0d failed", passed_resets, failed_resets);
    $finish;
  end

endmodule
