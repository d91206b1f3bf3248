// Interrupt latency, resume, idle wake-up and nesting on hii_dsp_top under random edge interrupts.
module tb_irq_top;

  import hii_pkg::*;
  import hii_core_pkg::*;

  localparam int unsigned IrqLines = 8;
  localparam int unsigned ItcmWords = 8192;  // ITCM_KB 32
  localparam int unsigned LatencyLimit = 14;
  localparam int unsigned CycleLimit = 60000;
  localparam int unsigned SleepBeforeWake = 40;

  // Program, as the assembler gives it:
  //   000000          ld #0x7e00, ssp
  //   000004          ld #VECTORS, vbr            (0x0400)
  //   000008          ld #0x7f00, sp
  //   00000c          st #0x0013, *(#ICFG0)       line 0: enable, edge, priority 1
  //   000012          ld #0, t3
  //   000016          lda r6, #20
  //   000019          ei
  //   00001a  again:  rptb 9, o_end
  //   00001d          add #1, t0
  //   000021          st t0, *(#0x0200)
  //   000026          ld *(#0x0200), t2           load after store of one word
  //   00002b          rptb 4, i_end
  //   00002e          add #1, t1
  //   000032          ld *(#SCRUB_RATE), a2       register window, serializing
  //   000037          rpt 5
  //   000039  i_end:  add #1, a0                  last packet of both bodies, repeated
  //   00003d  o_end:  add #1, a1
  //   000041          add #1, r5
  //   000045          add #-1, r6
  //   000049          bcc.nz r6, again
  //   00004d          idle                        an interrupt meets it in the pipeline
  //   00004e          add #1, r5
  //   000052          idle                        sleeps until a line wakes it
  //   000053          add #1, r5
  //   000057          ldl #0, a3
  //   00005d          lda r7, #0
  //   000060          st #0x0023, *(#0x8102)      line 2: enable, edge, priority 2
  //   000066          st #0x0053, *(#0x8101)      line 1: enable, edge, priority 5
  //   00006c  mspin:  bcc.z r7, mspin
  //   000070          ld *(#0x8144), a2           IRUN after every return
  //   000075  halt:   b halt
  //   000480          add #1, t3                  slot 16, line 0
  //   000484          reti
  //   000488          ld *(#0x8144), a3           slot 17, line 1: IRUN nested
  //   00048d          reti
  //   000490          ei                          slot 18, line 2
  //   000491          b h2
  //   000600  h2:     bcc.z a3, h2                waits for line 1 to nest
  //   000604          ld *(#0x8144), t2           IRUN after the nested return
  //   000609          lda r7, #1
  //   00060c          reti
  localparam string Image[12] = '{
      "@000000 30 12 00 7e 30 29 00 04 30 11 00 7f 51 b0 00 81",
      "@000010 13 00 30 07 00 00 2e 14 00 06 22 09 20 32 08 01",
      "@000020 00 41 04 b0 00 02 40 06 b0 00 02 22 04 0b 32 09",
      "@000030 01 00 40 02 b0 21 83 0f 05 31 00 01 00 31 04 01",
      "@000040 00 32 05 01 00 32 06 ff ff 34 71 d1 ff 03 32 05",
      "@000050 01 00 03 32 05 01 00 50 03 00 00 00 00 2f 00 00",
      "@000060 51 b0 02 81 23 00 51 b0 01 81 53 00 34 78 00 00",
      "@000070 40 02 b0 44 81 20 00 00",
      "@000480 32 0b 01 00 02",
      "@000488 40 03 b0 44 81 02",
      "@000490 06 20 6f 01",
      "@000600 34 18 00 00 40 06 b0 44 81 2f 01 00 02"
  };
  localparam pc_t HandlerPc = 24'h000480;
  localparam pc_t RptPc = 24'h000039;
  localparam pc_t IdlePc = 24'h00004d;
  localparam pc_t SleepPc = 24'h000052;
  localparam acc_t AfterIdle = acc_t'(24'h00004e);
  localparam pc_t HaltPc = 24'h000075;
  localparam pc_t ConfigPc = 24'h000066;  // last ICFG write of the nesting part
  localparam pc_t Line1Pc = 24'h000488;
  localparam pc_t Line2Pc = 24'h000490;
  localparam pc_t Line2WaitPc = 24'h000600;
  localparam acc_t NestedRun = acc_t'(16'h0024);  // IRUN levels 5 and 2
  localparam acc_t OuterRun = acc_t'(16'h0004);
  localparam pc_t EiPc = 24'h000019;

  // Expected from the program alone: 20 passes of 10 outer passes of 5 inner passes
  localparam int unsigned Passes = 20 * 10;
  localparam acc_t ExpectT0 = acc_t'(Passes);
  localparam acc_t ExpectT1 = acc_t'(Passes * 5);
  localparam acc_t ExpectA0 = acc_t'(Passes * 5 * 6);
  localparam acc_t ExpectA1 = acc_t'(Passes);
  localparam acc_t ExpectA2 = acc_t'(16'h0100);  // SCRUB_RATE after reset
  localparam acc_t ExpectR5 = acc_t'(22);

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  // JTAG stays in reset; it must fall after time zero to reset the TAP with TCK still
  logic trst_n = 1'b1;
  initial #1 trst_n = 1'b0;
  logic fetch_en = 1'b0;
  logic [IrqLines-1:0] irq = '0;
  logic core_idle;
  logic halted;
  logic err_nmi;
  logic reset_req;
  logic tdo;
  logic tdo_oe;
  trace_t trace;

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

  always #5 clk = ~clk;

  hii_dsp_top #(
      .IRQ_LINES(IrqLines)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fetch_en_i     (fetch_en),
      .boot_addr_i    ('0),
      .test_en_i      (1'b0),
      .irq_i          (irq),
      .m_axi_awid_o   (),
      .m_axi_awaddr_o (),
      .m_axi_awlen_o  (),
      .m_axi_awsize_o (),
      .m_axi_awburst_o(),
      .m_axi_awcache_o(),
      .m_axi_awprot_o (),
      .m_axi_awvalid_o(),
      .m_axi_awready_i(1'b0),
      .m_axi_wdata_o  (),
      .m_axi_wstrb_o  (),
      .m_axi_wlast_o  (),
      .m_axi_wvalid_o (),
      .m_axi_wready_i (1'b0),
      .m_axi_bid_i    ('0),
      .m_axi_bresp_i  ('0),
      .m_axi_bvalid_i (1'b0),
      .m_axi_bready_o (),
      .m_axi_arid_o   (),
      .m_axi_araddr_o (),
      .m_axi_arlen_o  (),
      .m_axi_arsize_o (),
      .m_axi_arburst_o(),
      .m_axi_arcache_o(),
      .m_axi_arprot_o (),
      .m_axi_arvalid_o(),
      .m_axi_arready_i(1'b0),
      .m_axi_rid_i    ('0),
      .m_axi_rdata_i  ('0),
      .m_axi_rresp_i  ('0),
      .m_axi_rlast_i  (1'b0),
      .m_axi_rvalid_i (1'b0),
      .m_axi_rready_o (),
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
      .tck_i          (1'b0),
      .tms_i          (1'b0),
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
  // DMA HOST ON THE SLAVE PORT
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

  // ---------------------------------------------------------------------------
  // CODE
  // ---------------------------------------------------------------------------
  logic [38:0] code_word;
  logic [31:0] data_word;

  hii_secded_enc #(
      .DATA_WIDTH(32)
  ) u_enc (
      .data_i(data_word),
      .code_o(code_word)
  );

  task automatic load_image();
    logic [31:0] words[int unsigned];
    string lines[$];
    pc_t addr;
    foreach (Image[i]) lines.push_back(Image[i]);
    foreach (lines[i]) begin
      void'($sscanf(lines[i].substr(1, 6), "%h", addr));
      for (int b = 0; 8 + 3 * b < lines[i].len(); b++) begin
        int unsigned at;
        at = int'(addr) + b;
        if (!words.exists(at >> 2)) words[at>>2] = '0;
        words[at>>2][8*(at%4)+:8] = 8'(lines[i].substr(8 + 3 * b, 9 + 3 * b).atohex());
      end
    end
    data_word = '0;
    #1;
    u_dut.gen_tile[0].u_tile.u_itcm.u_sram.fill(code_word);
    foreach (words[w]) begin
      data_word = words[w];
      #1;
      u_dut.gen_tile[0].u_tile.u_itcm.u_sram.poke(13'(w), code_word);
    end
  endtask

  // ---------------------------------------------------------------------------
  // MONITORS
  // ---------------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycle = 0;
  int unsigned raise_edge = 0;
  logic waiting = 1'b0;  // a raised line has not reached its handler yet
  int unsigned pulses = 0;
  int unsigned handlers = 0;
  int unsigned worst = 0;
  pc_t worst_take = '0;
  string worst_where = "";
  pc_t take_pc = '0;
  string take_where = "";
  int unsigned rpt_takes = 0;
  int unsigned rpt_worst = 0;
  int unsigned flushed_takes = 0;
  int unsigned kept_takes = 0;
  int unsigned dropped_takes = 0;  // AC1 flushed after its DTCM read started
  acc_t last_value[reg_idx_e];
  logic halt_seen = 1'b0;
  logic idle_seen = 1'b0;
  logic ei_seen = 1'b0;
  logic sleep_seen = 1'b0;
  logic config_seen = 1'b0;
  acc_t phase_value[reg_idx_e];  // register values when the sleeping idle commits
  int unsigned line1_runs = 0;
  int unsigned line2_runs = 0;
  int unsigned line2_waits = 0;
  acc_t entry_reta = '0;
  int unsigned asleep_cycles = 0;
  int unsigned asleep_core_edges = 0;
  int unsigned idle_latency = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic string stage_text();
    string text;
    text = "";
    if (u_dut.gen_tile[0].u_tile.u_core.pkt_q[StAc1].valid) begin
      text = $sformatf(" AC1 %06h", u_dut.gen_tile[0].u_tile.u_core.pkt_q[StAc1].pc);
      if (u_dut.gen_tile[0].u_tile.u_core.ac1_keep) text = {text, " kept"};
    end
    if (u_dut.gen_tile[0].u_tile.u_core.pkt_q[StAd].valid) begin
      text = {text, $sformatf(" AD %06h", u_dut.gen_tile[0].u_tile.u_core.pkt_q[StAd].pc)};
    end
    if (u_dut.gen_tile[0].u_tile.u_core.u_pfu.spec.rpt_active) begin
      text = {text, $sformatf(" rptc %0d", u_dut.gen_tile[0].u_tile.u_core.u_pfu.spec.rptc)};
    end
    text = {
      text,
      $sformatf(
          " levels %0d%0d", u_dut.gen_tile[0].u_tile.u_core.u_pfu.spec.level[1].active,
          u_dut.gen_tile[0].u_tile.u_core.u_pfu.spec.level[0].active
      )
    };
    return text;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // the take of the interrupt, to report where it happened
      if (u_dut.gen_tile[0].u_tile.u_core.preempt) begin
        take_pc = u_dut.gen_tile[0].u_tile.u_core.u_pfu.take_pc;
        take_where = stage_text();
        if (u_dut.gen_tile[0].u_tile.u_core.pkt_q[StAc1].valid || u_dut.gen_tile[0].u_tile.u_core.pkt_q[StAd].valid) flushed_takes++;
        if (u_dut.gen_tile[0].u_tile.u_core.pkt_q[StAc1].valid && u_dut.gen_tile[0].u_tile.u_core.ac1_keep) kept_takes++;
        if (u_dut.gen_tile[0].u_tile.u_core.ac1_started && !u_dut.gen_tile[0].u_tile.u_core.ac1_keep) dropped_takes++;
      end

      // the handler's first packet leaves D
      if (u_dut.gen_tile[0].u_tile.u_core.d_dispatch && u_dut.gen_tile[0].u_tile.u_core.d_pkt.pc == HandlerPc &&
          !u_dut.gen_tile[0].u_tile.u_core.d_side.entry[1] && !u_dut.gen_tile[0].u_tile.u_core.d_side.entry[0]) begin
        handlers++;
        if (waiting) begin
          int unsigned latency;
          latency = cycle - raise_edge;
          waiting = 1'b0;
          check(latency <= LatencyLimit, $sformatf("latency %0d cycles", latency));
          if (sleep_seen && idle_latency == 0) idle_latency = latency;
          if (latency > worst) begin
            worst = latency;
            worst_take = take_pc;
            worst_where = take_where;
          end
          if (take_pc == RptPc) begin
            rpt_takes++;
            if (latency > rpt_worst) rpt_worst = latency;
          end
        end
      end

      // handlers of the nesting part
      if (u_dut.gen_tile[0].u_tile.u_core.d_dispatch && u_dut.gen_tile[0].u_tile.u_core.d_side.entry == EntryNone) begin
        if (u_dut.gen_tile[0].u_tile.u_core.d_pkt.pc == Line1Pc) line1_runs++;
        if (u_dut.gen_tile[0].u_tile.u_core.d_pkt.pc == Line2Pc) line2_runs++;
        if (u_dut.gen_tile[0].u_tile.u_core.d_pkt.pc == Line2WaitPc) line2_waits++;
      end

      // sleep: the core's clock stands still until the wake opens the gate
      if (u_dut.gen_tile[0].u_tile.core_asleep && !u_dut.gen_tile[0].u_tile.irq_wake) begin
        asleep_cycles++;
        if (u_dut.gen_tile[0].u_tile.core_clk) asleep_core_edges++;
      end

      if (trace.valid) begin
        for (int index = 0; index < TraceRegWrites; index++) begin
          if (trace.regs[index].valid) last_value[trace.regs[index].idx] = trace.regs[index].value;
          if (trace.entry && trace.regs[index].valid && trace.regs[index].idx == RegReta) begin
            entry_reta = trace.regs[index].value;
          end
        end
        if (!trace.entry && trace.pc == IdlePc) idle_seen = 1'b1;
        if (!trace.entry && trace.pc == SleepPc) begin
          sleep_seen  = 1'b1;
          phase_value = last_value;
        end
        if (!trace.entry && trace.pc == ConfigPc) config_seen = 1'b1;
        if (!trace.entry && trace.pc == EiPc) ei_seen = 1'b1;
        if (!trace.entry && trace.pc == HaltPc) halt_seen = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic pulse_line();
    @(negedge clk);
    irq[0] = 1'b1;
    raise_edge = cycle + 1;
    waiting = 1'b1;
    pulses++;
    @(negedge clk);
    irq[0] = 1'b0;
  endtask

  task automatic pulse_other(input int unsigned line);
    @(negedge clk);
    irq[line] = 1'b1;
    @(negedge clk);
    irq[line] = 1'b0;
  endtask

  function automatic acc_t phase_final(input reg_idx_e idx);
    return phase_value.exists(idx) ? phase_value[idx] : '0;
  endfunction

  function automatic acc_t final_value(input reg_idx_e idx);
    return last_value.exists(idx) ? last_value[idx] : '0;
  endfunction

  // REGISTERS OVER THE SLAVE PORT
  // A clear written to IPEND acts once, so an edge pulsed after it stays pending through the
  // idle register bus cycles that follow.
  localparam int unsigned SlaveLine = 5;
  localparam int unsigned IdleCycles = 24;

  function automatic logic [31:0] mmr_byte(input daddr_t register);
    return SlvMmrBase + 2 * (32'(register) - 32'(MmrBase));
  endfunction

  task automatic slave_write(input daddr_t register, input logic [15:0] value);
    logic [31:0] addr;
    logic [1:0] resp;
    addr = mmr_byte(register);
    u_dma.write32(addr & ~32'd3, addr[1] ? {value, 16'h0000} : {16'h0000, value},
                  addr[1] ? 4'b1100 : 4'b0011, resp);
    check(resp == 2'b00, $sformatf("slave write of %04h answered %0d", register, resp));
  endtask

  task automatic slave_read(input daddr_t register, output logic [15:0] value);
    logic [31:0] addr;
    logic [31:0] data;
    logic [1:0] resp;
    addr = mmr_byte(register);
    u_dma.read32(addr & ~32'd3, data, resp);
    check(resp == 2'b00, $sformatf("slave read of %04h answered %0d", register, resp));
    value = addr[1] ? data[31:16] : data[15:0];
  endtask

  task automatic slave_pending_case();
    logic [15:0] value;
    slave_write(MmrIntcBase + daddr_t'(SlaveLine), 16'h0002);  // edge, disabled
    slave_read(MmrIntcBase + daddr_t'(SlaveLine), value);
    check(value == 16'h0002, $sformatf("ICFG%0d %04h, expected 0002", SlaveLine, value));
    slave_write(MmrIntcBase + 16'h0040, 16'(1 << SlaveLine));
    pulse_other(SlaveLine);
    repeat (IdleCycles) @(negedge clk);
    slave_read(MmrIntcBase + 16'h0040, value);
    check(value[SlaveLine], $sformatf("IPEND0 %04h after idle bus cycles, line %0d cleared again",
                                      value, SlaveLine));
    slave_write(MmrIntcBase + 16'h0040, 16'(1 << SlaveLine));
    slave_read(MmrIntcBase + 16'h0040, value);
    check(!value[SlaveLine], $sformatf("IPEND0 %04h after its clear", value));
  endtask

  initial begin
    $assertoff;
    load_image();
    repeat (4) @(negedge clk);
    $asserton;
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    fetch_en = 1'b1;

    // random pulses while the loops run, each after the last handler, and none
    // in the last pass, so that the idle below is reached without a pending line
    while (!ei_seen && cycle < CycleLimit) @(negedge clk);
    while (final_value(RegR5) < ExpectR5 - 3 && cycle < CycleLimit) begin
      repeat ($urandom_range(48, 12)) @(negedge clk);
      pulse_line();
      while (waiting && cycle < CycleLimit) @(negedge clk);
    end

    // a line raised as the first idle leaves D is taken while that idle is in
    // AC2 to W: it is entered after the idle, which does not sleep
    while (!(u_dut.gen_tile[0].u_tile.u_core.d_dispatch && u_dut.gen_tile[0].u_tile.u_core.d_pkt.pc == IdlePc) && cycle < CycleLimit) begin
      @(negedge clk);
    end
    pulse_line();
    while (waiting && cycle < CycleLimit) @(negedge clk);
    repeat (4) @(negedge clk);
    check(idle_seen, "first idle committed");
    check(entry_reta == AfterIdle, $sformatf(
          "entry after the first idle returns to %06h", entry_reta));
    check(asleep_cycles == 0, "no sleep at the first idle");

    // sleep at the second idle, then wake by the line
    while (!core_idle && cycle < CycleLimit) @(negedge clk);
    repeat (SleepBeforeWake) @(negedge clk);
    check(core_idle, "core asleep after idle");
    pulse_line();

    // nesting: line 1 (priority 5) enters the handler of line 2 (priority 2),
    // and a second edge of line 2 waits for the first handler's return
    while (!config_seen && cycle < CycleLimit) @(negedge clk);
    pulse_other(2);
    while (line2_waits == 0 && cycle < CycleLimit) @(negedge clk);
    pulse_other(1);
    while (line1_runs == 0 && cycle < CycleLimit) @(negedge clk);
    pulse_other(2);
    while (!halt_seen && cycle < CycleLimit) @(negedge clk);
    repeat (60) @(negedge clk);

    check(halt_seen, "program reached halt");
    check(!waiting, "every pulse reached its handler");
    check(handlers == pulses, $sformatf("%0d handlers for %0d pulses", handlers, pulses));
    check(final_value(RegT3) == acc_t'(pulses), $sformatf(
          "t3 %0d, expected %0d", final_value(RegT3), pulses));
    check(phase_final(RegT0) == ExpectT0, $sformatf("t0 %0d", phase_final(RegT0)));
    check(phase_final(RegT1) == ExpectT1, $sformatf("t1 %0d", phase_final(RegT1)));
    check(phase_final(RegT2) == ExpectT0, $sformatf("t2 %0d", phase_final(RegT2)));
    check(phase_final(RegA0) == ExpectA0, $sformatf("a0 %0d", phase_final(RegA0)));
    check(phase_final(RegA1) == ExpectA1, $sformatf("a1 %0d", phase_final(RegA1)));
    check(phase_final(RegA2) == ExpectA2, $sformatf("a2 %0h", phase_final(RegA2)));
    check(final_value(RegR5) == ExpectR5, $sformatf("r5 %0d", final_value(RegR5)));
    check(line1_runs == 1 && line2_runs == 2, $sformatf(
          "handlers of line 1: %0d, line 2: %0d", line1_runs, line2_runs));
    check(final_value(RegA3) == NestedRun, $sformatf("nested IRUN %04h", final_value(RegA3)));
    check(final_value(RegT2) == OuterRun, $sformatf("IRUN after the nested return %04h",
                                                     final_value(RegT2)));
    check(final_value(RegA2) == '0, $sformatf("IRUN after every return %04h",
                                              final_value(RegA2)));
    check(u_dut.gen_tile[0].u_tile.u_intc.run_q == '0, "no running level left");
    check(asleep_cycles >= SleepBeforeWake, $sformatf("asleep %0d cycles", asleep_cycles));
    check(asleep_core_edges == 0, $sformatf("%0d core clock edges asleep", asleep_core_edges));
    check(rpt_takes > 0, "no interrupt taken on the repeated last packet");
    check(dropped_takes > 0, "no take flushed an AC1 packet whose DTCM read had started");
    check(idle_latency != 0, "wake from idle not measured");
    slave_pending_case();

    $display("interrupts %0d, taken with AD or AC1 flushed %0d, AC1 kept %0d, AC1 read dropped %0d",
             pulses, flushed_takes, kept_takes, dropped_takes);
    $display("latency: worst %0d cycles (limit %0d), return address %06h,%s", worst,
             LatencyLimit, worst_take, worst_where);
    $display("latency: worst %0d cycles over %0d takes at the repeated last packet %06h",
             rpt_worst, rpt_takes, RptPc);
    $display("latency: %0d cycles from the wake of idle (asleep %0d cycles)", idle_latency,
             asleep_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_irq_top failed");
    $finish;
  end

endmodule
