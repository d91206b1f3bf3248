// Start from unknown flops and SRAM words: reset, cache sweep and a short program, checked for X.
module tb_xstart;

  import hii_pkg::*;
  import tb_image_pkg::*;
  import xstart_pkg::*;

  localparam int unsigned LoadWords = 256;  // the first KB of the ITCM; the rest stays unknown
  localparam int unsigned HalfWords = 4096;  // ITCM words on each check-bit macro
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned MaxCycles = 4000;  // covers the sweep of 256 cycles and the program
  localparam int unsigned IdleCycles = 50;  // run on after the core idles
  localparam int unsigned SweepCycles = 400;  // the cache sweep of 8 KB takes 256

  // ---------------------------------------------------------------------------
  // CLOCKS AND PINS
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic tck = 1'b0;
  logic rst_n = 1'b0;
  logic trst_n = 1'b0;
  logic fetch_en = 1'b0;

  always #5 clk = ~clk;
  always #50 tck = ~tck;

  logic m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready;
  logic [3:0] m_axi_awid, m_axi_arid;
  logic [31:0] m_axi_awaddr, m_axi_araddr;
  logic [7:0] m_axi_awlen, m_axi_arlen;
  logic [2:0] m_axi_awsize, m_axi_arsize, m_axi_awprot, m_axi_arprot;
  logic [1:0] m_axi_awburst, m_axi_arburst;
  logic [3:0] m_axi_awcache, m_axi_arcache;
  logic [63:0] m_axi_wdata;
  logic [7:0] m_axi_wstrb;
  logic m_axi_wlast;

  logic s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid, s_axi_rlast;
  logic [3:0] s_axi_bid, s_axi_rid;
  logic [1:0] s_axi_bresp, s_axi_rresp;
  logic [31:0] s_axi_rdata;

  logic tdo, tdo_oe, core_idle, halted, err_nmi, reset_req;
  trace_t trace;

  // The program runs from the ITCM, so the master port sees no request, and the slave port
  // and the interrupt lines stay idle
  hii_dsp_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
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
      .m_axi_awready_i(1'b1),
      .m_axi_wdata_o  (m_axi_wdata),
      .m_axi_wstrb_o  (m_axi_wstrb),
      .m_axi_wlast_o  (m_axi_wlast),
      .m_axi_wvalid_o (m_axi_wvalid),
      .m_axi_wready_i (1'b1),
      .m_axi_bid_i    ('0),
      .m_axi_bresp_i  ('0),
      .m_axi_bvalid_i (1'b0),
      .m_axi_bready_o (m_axi_bready),
      .m_axi_arid_o   (m_axi_arid),
      .m_axi_araddr_o (m_axi_araddr),
      .m_axi_arlen_o  (m_axi_arlen),
      .m_axi_arsize_o (m_axi_arsize),
      .m_axi_arburst_o(m_axi_arburst),
      .m_axi_arcache_o(m_axi_arcache),
      .m_axi_arprot_o (m_axi_arprot),
      .m_axi_arvalid_o(m_axi_arvalid),
      .m_axi_arready_i(1'b1),
      .m_axi_rid_i    ('0),
      .m_axi_rdata_i  ('0),
      .m_axi_rresp_i  ('0),
      .m_axi_rlast_i  (1'b0),
      .m_axi_rvalid_i (1'b0),
      .m_axi_rready_o (m_axi_rready),
      .s_axi_awid_i   ('0),
      .s_axi_awaddr_i ('0),
      .s_axi_awlen_i  ('0),
      .s_axi_awsize_i ('0),
      .s_axi_awburst_i('0),
      .s_axi_awcache_i('0),
      .s_axi_awprot_i ('0),
      .s_axi_awvalid_i(1'b0),
      .s_axi_awready_o(s_axi_awready),
      .s_axi_wdata_i  ('0),
      .s_axi_wstrb_i  ('0),
      .s_axi_wlast_i  (1'b0),
      .s_axi_wvalid_i (1'b0),
      .s_axi_wready_o (s_axi_wready),
      .s_axi_bid_o    (s_axi_bid),
      .s_axi_bresp_o  (s_axi_bresp),
      .s_axi_bvalid_o (s_axi_bvalid),
      .s_axi_bready_i (1'b1),
      .s_axi_arid_i   ('0),
      .s_axi_araddr_i ('0),
      .s_axi_arlen_i  ('0),
      .s_axi_arsize_i ('0),
      .s_axi_arburst_i('0),
      .s_axi_arcache_i('0),
      .s_axi_arprot_i ('0),
      .s_axi_arvalid_i(1'b0),
      .s_axi_arready_o(s_axi_arready),
      .s_axi_rid_o    (s_axi_rid),
      .s_axi_rdata_o  (s_axi_rdata),
      .s_axi_rresp_o  (s_axi_rresp),
      .s_axi_rlast_o  (s_axi_rlast),
      .s_axi_rvalid_o (s_axi_rvalid),
      .s_axi_rready_i (1'b1),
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
  // CHECKS BOUND INTO THE MACROS AND FLOPS
  // ---------------------------------------------------------------------------
  bind RM_IHPSG13_1P_1024x64_c2_bm_bist xstart_macro_check #(
      .ADDR_BITS(10),
      .DATA_BITS(64)
  ) u_xstart_check (
      .A_CLK (A_CLK),
      .A_MEN (A_MEN),
      .A_WEN (A_WEN),
      .A_REN (A_REN),
      .A_ADDR(A_ADDR),
      .A_BM  (A_BM)
  );

  bind RM_IHPSG13_1P_256x48_c2_bm_bist xstart_macro_check #(
      .ADDR_BITS(8),
      .DATA_BITS(48)
  ) u_xstart_check (
      .A_CLK (A_CLK),
      .A_MEN (A_MEN),
      .A_WEN (A_WEN),
      .A_REN (A_REN),
      .A_ADDR(A_ADDR),
      .A_BM  (A_BM)
  );

  bind RM_IHPSG13_1P_4096x8_c3_bm_bist xstart_macro_check #(
      .ADDR_BITS(12),
      .DATA_BITS(8)
  ) u_xstart_check (
      .A_CLK (A_CLK),
      .A_MEN (A_MEN),
      .A_WEN (A_WEN),
      .A_REN (A_REN),
      .A_ADDR(A_ADDR),
      .A_BM  (A_BM)
  );

  // This macro has no bit mask
  bind RM_IHPSG13_1P_8192x32_c4 xstart_macro_check #(
      .ADDR_BITS(13),
      .DATA_BITS(1)
  ) u_xstart_check (
      .A_CLK (A_CLK),
      .A_MEN (A_MEN),
      .A_WEN (A_WEN),
      .A_REN (A_REN),
      .A_ADDR(A_ADDR),
      .A_BM  (1'b1)
  );

`ifndef TB_GATE
  bind hii_clock_gate xstart_gate_check u_xstart_check (
      .CLK (clk_i),
      .GATE(en_i | test_en_i)
  );
`else
  bind sg13g2_lgcp_1 xstart_gate_check u_xstart_check (
      .CLK (CLK),
      .GATE(GATE)
  );

  bind sg13g2_dfrbpq_1 xstart_flop_check u_xstart_check (
      .CLK    (CLK),
      .RESET_B(RESET_B),
      .Q      (Q)
  );

  bind sg13g2_dfrbpq_2 xstart_flop_check u_xstart_check (
      .CLK    (CLK),
      .RESET_B(RESET_B),
      .Q      (Q)
  );
`endif

  // ---------------------------------------------------------------------------
  // PORTS
  // ---------------------------------------------------------------------------
  // Every control output is known after reset, and every payload while its valid is set
  always @(negedge clk) begin
    if (checking) begin
      if ($isunknown({m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready}))
        report("m_axi", "valid or ready unknown");
      if (m_axi_awvalid === 1'b1 && $isunknown({m_axi_awid, m_axi_awaddr, m_axi_awlen,
                                                 m_axi_awsize, m_axi_awburst, m_axi_awcache,
                                                 m_axi_awprot}))
        report("m_axi", "write address unknown");
      if (m_axi_wvalid === 1'b1 && $isunknown({m_axi_wdata, m_axi_wstrb, m_axi_wlast}))
        report("m_axi", "write data unknown");
      if (m_axi_arvalid === 1'b1 && $isunknown({m_axi_arid, m_axi_araddr, m_axi_arlen,
                                                 m_axi_arsize, m_axi_arburst, m_axi_arcache,
                                                 m_axi_arprot}))
        report("m_axi", "read address unknown");
      if ($isunknown({s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid}))
        report("s_axi", "valid or ready unknown");
      if (s_axi_bvalid === 1'b1 && $isunknown({s_axi_bid, s_axi_bresp}))
        report("s_axi", "write response unknown");
      if (s_axi_rvalid === 1'b1 && $isunknown({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}))
        report("s_axi", "read data unknown");
      if ($isunknown({core_idle, halted, err_nmi, reset_req}))
        report("status", "core_idle_o, halted_o, err_nmi_o or reset_req_o unknown");
      if ($isunknown(trace.valid)) report("trace_o", "valid unknown");
      else if (trace.valid && $isunknown(trace)) report("trace_o", "packet unknown");
    end
  end

  always @(negedge tck) begin
    if (checking) begin
      if ($isunknown(tdo_oe)) report("tdo_oe_o", "unknown");
      else if (tdo_oe && $isunknown(tdo)) report("tdo_o", "unknown while driven");
    end
  end

  // ---------------------------------------------------------------------------
  // PROGRAM
  // ---------------------------------------------------------------------------
  logic [31:0] itcm_data;
  logic [ImemCheckWidth+31:0] itcm_code;

  hii_secded_enc #(
      .DATA_WIDTH(32)
  ) u_enc_itcm (
      .data_i(itcm_data),
      .code_o(itcm_code)
  );

  // The ITCM keeps its data bits on one 8192x32 macro and its check bits on two 4096x8
  // macros, the lower half of the words on the first. The names are those of the RTL's
  // macro build and of the flat netlist.
  task automatic itcm_poke(int unsigned word, logic [31:0] data);
    logic [7:0] high;
    itcm_data = data;
    #1ps;
    high = 8'(itcm_code[ImemCheckWidth+31:32]);
`ifndef TB_GATE
    u_dut.gen_tile[0].u_tile.u_itcm.u_sram.gen_split.gen_banks[0].u_low.gen_8192x32.u_macro.i_SRAM_1P_behavioral.memory[word] = data;
    if (word < HalfWords)
      u_dut.gen_tile[0].u_tile.u_itcm.u_sram.gen_split.gen_banks[0].gen_high[0].u_high.gen_4096x8.u_macro.i_SRAM_1P_behavioral_bm_bist.memory[word] = high;
    else
      u_dut.gen_tile[0].u_tile.u_itcm.u_sram.gen_split.gen_banks[0].gen_high[1].u_high.gen_4096x8.u_macro.i_SRAM_1P_behavioral_bm_bist.memory[word-HalfWords] = high;
`else
    u_dut.\gen_tile[0].u_tile.u_itcm.u_sram.gen_split.gen_banks[0].u_low.gen_8192x32.u_macro .i_SRAM_1P_behavioral.memory[word] = data;
    if (word < HalfWords)
      u_dut.\gen_tile[0].u_tile.u_itcm.u_sram.gen_split.gen_banks[0].gen_high[0].u_high.gen_4096x8.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[word] = high;
    else
      u_dut.\gen_tile[0].u_tile.u_itcm.u_sram.gen_split.gen_banks[0].gen_high[1].u_high.gen_4096x8.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[word-HalfWords] = high;
`endif
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  tb_image image;
  string prog_path;
  string list_path;
  int unsigned packets = 0;
  int unsigned cycles = 0;

  always @(posedge clk) begin
    if (checking) cycles++;
    if (checking && trace.valid === 1'b1) packets++;
  end

  initial begin
    logic [31:0] word;

    // assertions of the RTL wait for the reset, as in the top-level bench
    $assertoff;
    void'($value$plusargs("xstart_show=%d", shown_findings));
    if ($value$plusargs("data_registers=%s", list_path)) read_data_registers(list_path);
    image = new();
    if (!$value$plusargs("prog=%s", prog_path) || !image.read(prog_path)) begin
      $display("FAIL: no program image (+prog=FILE)");
      $fatal(1, "no program");
    end
    for (int unsigned index = 0; index < LoadWords; index++) begin
      for (int byte_index = 0; byte_index < 4; byte_index++) begin
        word[8*byte_index+:8] = image.prog.exists(4 * index + byte_index) ?
            image.prog[4*index+byte_index] : 8'h00;
      end
      itcm_poke(index, word);
    end

    // both resets with both clocks running, then release
    repeat (ResetCycles) @(negedge clk);
    @(negedge tck);
    trst_n = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;
    $asserton;
    repeat (2) @(negedge clk);
    fetch_en = 1'b1;

    // the sweep, then the program, which ends in idle
    while (core_idle !== 1'b1 && cycles < MaxCycles) @(negedge clk);
    repeat (IdleCycles) @(negedge clk);
    while (cycles < SweepCycles) @(negedge clk);
    ->tally;
    #1;

    $display("%0d cycles after reset, %0d packets retired, core_idle_o %b", cycles, packets,
             core_idle);
`ifdef TB_GATE
    $display("%0d reset flops of listed data registers unknown", data_unknown);
    $display("%0d unreset flops unknown at the end (data, not checked)", unreset_unknown);
`endif
    if (core_idle !== 1'b1 || packets == 0) begin
      $display("FAIL: the program did not reach idle in %0d cycles", MaxCycles);
      $fatal(1, "no idle");
    end else if (findings != 0) begin
      $display("FAIL: %0d unknown values after reset", findings);
      $fatal(1, "unknown values");
    end
`ifdef TB_GATE
    $display("PASS: ports, macro control pins, clock gate enables and reset flops known");
`else
    $display("PASS: ports, macro control pins and clock gate enables known");
`endif
    $finish;
  end

endmodule
