// Interrupt latency behind external loads and a full write buffer, on hii_dsp_top with slow AXI memory.
module tb_irq_xmem;

  import hii_pkg::*;
  import hii_core_pkg::*;

  localparam int unsigned IrqLines = 8;
  localparam int unsigned LatencyLimit = 14;
  localparam int unsigned CycleLimit = 200000;
  localparam int unsigned BusLatencyMin = 20;
  localparam int unsigned BusLatencyMax = 60;
  localparam logic [3:0] LoadId = 4'd1;

  // Program, as the assembler gives it:
  //   000000          ld #0x7e00, ssp
  //   000004          ld #0x0400, vbr
  //   000008          ld #0x7f00, sp
  //   00000c          st #0x0013, *(#0x8100)      line 0: enable, edge, priority 1
  //   000012          ld #0, t3
  //   000016          ld #0, t2
  //   00001a          ldl #0, a1
  //   000020          ldl #0, a3
  //   000026          lda r1, #0xc000             16-bit loads
  //   000029          lda r3, #0xc400             32-bit loads
  //   00002c          lda r2, #0xd000             stores, 8 words a pass
  //   00002f          lda r6, #96
  //   000032          ei
  //   000033  again:  ld *r1+, a0
  //   000036          add a0, a1
  //   000038          ldl *r3+, a2
  //   00003b          add a2, a3
  //   00003d          st a1, *r2+                 seven stores, four buffer entries
  //   000040          st a0, *r2+
  //   000043          st r6, *r2+
  //   000046          st a3, *r2+
  //   000049          stl a2, *r2+
  //   00004c          st a1, *r2+
  //   00004f          st r6, *r2+                 some of these get an error response
  //   000052          add #-1, r6
  //   000056          bcc.nz r6, again
  //   00005a  halt:   b halt
  //   000408          st #0x0004, *(#0x8243)      slot 1, error NMI: clear the store error
  //   00040e          add #1, t2
  //   000412          reti
  //   000480          add #1, t3                  slot 16, line 0
  //   000484          reti
  localparam string Image[8] = '{
      "@000000 30 12 00 7e 30 29 00 04 30 11 00 7f 51 b0 00 81",
      "@000010 13 00 30 07 00 00 30 06 00 00 50 01 00 00 00 00",
      "@000020 50 03 00 00 00 00 29 00 c0 2b 00 c4 2a 00 d0 2e",
      "@000030 60 00 06 10 00 12 08 01 13 02 16 08 0b 11 01 14",
      "@000040 11 00 14 11 0e 14 11 03 14 14 02 14 11 01 14 11",
      "@000050 0e 14 32 06 ff ff 34 71 dd ff 20 00 00",
      "@000408 51 b0 43 82 04 00 32 0a 01 00 02",
      "@000480 32 0b 01 00 02"
  };
  localparam pc_t HandlerPc = 24'h000480;
  localparam pc_t RetiPc = 24'h000484;
  localparam pc_t NmiPc = 24'h000408;
  localparam pc_t NmiRetiPc = 24'h000412;
  localparam pc_t HaltPc = 24'h00005a;
  localparam pc_t EiPc = 24'h000032;
  localparam pc_t LoopPc = 24'h000033;
  localparam int unsigned Passes = 96;
  localparam int unsigned StoreWords = 8;
  localparam daddr_t NarrowBase = 16'hC000;
  localparam daddr_t WideBase = 16'hC400;
  localparam daddr_t StoreBase = 16'hD000;
  localparam int unsigned ErrorWord = 7;  // the last store of a pass
  localparam int unsigned ErrorPasses[4] = '{10, 33, 58, 81};
  localparam logic [31:0] AxiBase = 32'h4000_0000;

  // ---------------------------------------------------------------------------
  // DUT AND MEMORY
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
      .s_axi_awid_i   ('0),
      .s_axi_awaddr_i ('0),
      .s_axi_awlen_i  ('0),
      .s_axi_awsize_i ('0),
      .s_axi_awburst_i('0),
      .s_axi_awcache_i('0),
      .s_axi_awprot_i ('0),
      .s_axi_awvalid_i(1'b0),
      .s_axi_awready_o(),
      .s_axi_wdata_i  ('0),
      .s_axi_wstrb_i  ('0),
      .s_axi_wlast_i  (1'b0),
      .s_axi_wvalid_i (1'b0),
      .s_axi_wready_o (),
      .s_axi_bid_o    (),
      .s_axi_bresp_o  (),
      .s_axi_bvalid_o (),
      .s_axi_bready_i (1'b0),
      .s_axi_arid_i   ('0),
      .s_axi_araddr_i ('0),
      .s_axi_arlen_i  ('0),
      .s_axi_arsize_i ('0),
      .s_axi_arburst_i('0),
      .s_axi_arcache_i('0),
      .s_axi_arprot_i ('0),
      .s_axi_arvalid_i(1'b0),
      .s_axi_arready_o(),
      .s_axi_rid_o    (),
      .s_axi_rdata_o  (),
      .s_axi_rresp_o  (),
      .s_axi_rlast_o  (),
      .s_axi_rvalid_o (),
      .s_axi_rready_i (1'b0),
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
  // CODE AND DATA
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

  // AXI byte address of a word of the external window, XPAGE 0
  function automatic logic [31:0] axi_addr(input daddr_t addr);
    return AxiBase + 32'(addr - 16'hC000) * 2;
  endfunction

  // Values below bit 15 and bit 31, so that the loads extend them the same in every mode
  logic [15:0] narrow_value[Passes];
  logic [31:0] wide_value  [Passes];

  task automatic fill_data();
    for (int unsigned pass = 0; pass < Passes; pass++) begin
      narrow_value[pass] = 16'($urandom) & 16'h7FFF;
      wide_value[pass]   = $urandom & 32'h7FFF_FFFF;
      u_axi_mem.write_byte(axi_addr(NarrowBase + daddr_t'(pass)), narrow_value[pass][7:0]);
      u_axi_mem.write_byte(axi_addr(NarrowBase + daddr_t'(pass)) + 1, narrow_value[pass][15:8]);
      u_axi_mem.write_word(axi_addr(WideBase + daddr_t'(2 * pass)), wide_value[pass]);
    end
    foreach (ErrorPasses[index]) begin
      logic [31:0] addr;
      addr = axi_addr(error_word(ErrorPasses[index]));
      u_axi_mem.add_error_range(addr, addr + 1, 2'b10);
    end
  endtask

  function automatic daddr_t error_word(input int unsigned pass);
    return StoreBase + daddr_t'(StoreWords * pass + ErrorWord);
  endfunction

  function automatic logic is_error_word(input daddr_t addr);
    foreach (ErrorPasses[index]) begin
      if (addr == error_word(ErrorPasses[index])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic acc_t pointer(input daddr_t base, input int unsigned words);
    daddr_t value;
    value = base + daddr_t'(words);
    return acc_t'(value);
  endfunction

  function automatic logic read_once(input daddr_t addr);
    logic [31:0] byte_addr;
    byte_addr = axi_addr(addr);
    return load_reads.exists(byte_addr) && load_reads[byte_addr] == 1;
  endfunction

  function automatic logic [15:0] initial_half(input daddr_t addr);
    return {u_axi_mem.initial_byte(axi_addr(addr) + 1), u_axi_mem.initial_byte(axi_addr(addr))};
  endfunction

  function automatic logic [15:0] stored_half(input daddr_t addr);
    return {u_axi_mem.read_byte(axi_addr(addr) + 1), u_axi_mem.read_byte(axi_addr(addr))};
  endfunction

  // ---------------------------------------------------------------------------
  // MONITORS
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    TakeNone,
    TakeLoadOnBus,    // R waits for the answer of its issued load
    TakeLoadAnswer,   // the answer reaches R in the cycle of the take
    TakeLoadToIssue,  // R waits for the buffered stores before it may issue
    TakeStoreSpace,   // W waits for write-buffer space
    TakeNear,         // AD and AC1 flushed, nothing waiting
    TakeKinds
  } take_e;

  localparam string TakeName[TakeKinds] = '{
      "none",
      "load on the bus",
      "load answer arriving",
      "load waiting to issue",
      "store waiting for buffer space",
      "AD and AC1 only"
  };

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycle = 0;
  int unsigned raise_edge = 0;
  logic waiting = 1'b0;  // a raised line has not reached its handler yet
  int unsigned pulses = 0;
  int unsigned handlers = 0;
  take_e take_kind = TakeNone;
  pc_t take_pc = '0;
  int unsigned take_count[TakeKinds] = '{default: 0};
  int unsigned worst[TakeKinds] = '{default: 0};
  pc_t worst_pc[TakeKinds] = '{default: '0};
  int unsigned worst_all = 0;
  take_e worst_kind = TakeNone;
  int unsigned retakes = 0;
  int unsigned nmi_takes = 0;
  int unsigned nmi_keeps = 0;
  int unsigned nmi_handlers = 0;
  logic nmi_busy = 1'b0;  // from the NMI's take to its reti
  logic behind_nmi = 1'b0;  // the line waited for the NMI's handler
  int unsigned unmeasured = 0;
  int unsigned kept_answers = 0;
  int unsigned load_reads[logic [31:0]];
  int unsigned load_reads_total = 0;
  acc_t last_value[reg_idx_e];
  logic halt_seen = 1'b0;
  logic ei_seen = 1'b0;
  int unsigned returns = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic acc_t final_value(input reg_idx_e idx);
    return last_value.exists(idx) ? last_value[idx] : '0;
  endfunction

  function automatic int unsigned passes_left();
    return last_value.exists(RegR6) ? int'(last_value[RegR6]) : Passes;
  endfunction

  function automatic take_e wait_kind();
    if (u_dut.gen_tile[0].u_tile.u_core.u_xload.wait_in_w) return TakeStoreSpace;
    if (u_dut.gen_tile[0].u_tile.u_xmem.rsp_q.valid) return TakeLoadAnswer;
    if (u_dut.gen_tile[0].u_tile.u_xmem.ld_busy_q && !u_dut.gen_tile[0].u_tile.u_xmem.ld_orphan_q)
      return TakeLoadOnBus;
    return TakeLoadToIssue;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // the take, and what it flushed
      if (u_dut.gen_tile[0].u_tile.u_core.irq_offer_i.nmi &&
          (u_dut.gen_tile[0].u_tile.u_core.entry_wait_flush || u_dut.gen_tile[0].u_tile.u_core.preempt)) begin
        nmi_takes++;
        nmi_busy = 1'b1;
      end else if (u_dut.gen_tile[0].u_tile.u_core.entry_wait_flush) begin
        if (take_kind != TakeNone && waiting) retakes++;
        take_kind = wait_kind();
        take_pc   = u_dut.gen_tile[0].u_tile.u_core.wait_pc;
        take_count[take_kind]++;
      end else if (u_dut.gen_tile[0].u_tile.u_core.preempt) begin
        take_kind = TakeNear;
        take_pc   = u_dut.gen_tile[0].u_tile.u_core.u_pfu.take_pc;
        take_count[take_kind]++;
      end

      // a line raised while the NMI is in flight or running waits for its reti
      if (waiting && nmi_busy) behind_nmi = 1'b1;

      // an answer kept for the error NMI's level
      if (u_dut.gen_tile[0].u_tile.u_core.xld_keep_o && u_dut.gen_tile[0].u_tile.u_core.xld_keep_level_o == kept_level_t'(NmiLevel) &&
          (u_dut.gen_tile[0].u_tile.u_xmem.ld_busy_q && !u_dut.gen_tile[0].u_tile.u_xmem.ld_orphan_q || u_dut.gen_tile[0].u_tile.u_xmem.rsp_q.valid)) begin
        nmi_keeps++;
      end

      if (u_dut.gen_tile[0].u_tile.u_xmem.kept_take) kept_answers++;

      // external reads as the memory sees them
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == LoadId) begin
        if (!load_reads.exists(m_axi_araddr)) load_reads[m_axi_araddr] = 0;
        load_reads[m_axi_araddr]++;
        load_reads_total++;
      end

      // the handler's first packet leaves D, which an NMI entry can flush and dispatch again
      if (u_dut.gen_tile[0].u_tile.u_core.d_dispatch && u_dut.gen_tile[0].u_tile.u_core.d_pkt.pc == HandlerPc &&
          u_dut.gen_tile[0].u_tile.u_core.d_side.entry == EntryNone) begin
        if (waiting && behind_nmi) begin
          waiting = 1'b0;
          behind_nmi = 1'b0;
          unmeasured++;
        end else if (waiting) begin
          int unsigned latency;
          latency = cycle - raise_edge;
          waiting = 1'b0;
          check(latency <= LatencyLimit, $sformatf(
                "latency %0d cycles, take %s at %06h", latency, TakeName[take_kind], take_pc));
          if (latency > worst[take_kind]) begin
            worst[take_kind] = latency;
            worst_pc[take_kind] = take_pc;
          end
          if (latency > worst_all) begin
            worst_all  = latency;
            worst_kind = take_kind;
          end
        end
        take_kind = TakeNone;
      end

      if (trace.valid) begin
        for (int index = 0; index < TraceRegWrites; index++) begin
          if (trace.regs[index].valid) last_value[trace.regs[index].idx] = trace.regs[index].value;
        end
        if (trace.entry && trace.pc == HandlerPc) handlers++;
        if (trace.entry && trace.pc == NmiPc) nmi_handlers++;
        if (!trace.entry && trace.pc == EiPc) ei_seen = 1'b1;
        if (!trace.entry && trace.pc == HaltPc) halt_seen = 1'b1;
        if (!trace.entry && trace.pc == RetiPc) returns++;
        if (!trace.entry && trace.pc == NmiRetiPc) nmi_busy = 1'b0;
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

  // Waits up to a limit for a state of the external data unit, then pulses. In mode 4 the
  // bus answers a load after a fixed latency, and the pulse lands near the cycle in which the
  // answer reaches R. In mode 5 the take meets the 16-bit load on its way to R, so that the
  // entry is often flushed and taken again when the load starts to wait.
  localparam int unsigned AnswerLatency = 40;
  localparam int unsigned OfferDelay = 5;  // line edge to the take

  task automatic pulse_when(input int unsigned mode);
    int unsigned spent;
    spent = 0;
    if (mode == 4) begin
      u_axi_mem.latency_min = AnswerLatency;
      u_axi_mem.latency_max = AnswerLatency;
      u_axi_mem.r_valid_pct = 100;
    end
    while (spent < 400 && cycle < CycleLimit) begin
      if (mode == 1 && u_dut.gen_tile[0].u_tile.u_xmem.bus_req_q.valid) break;
      if (mode == 2 && u_dut.gen_tile[0].u_tile.u_core.w_space_wait) break;
      if (mode == 3 && u_dut.gen_tile[0].u_tile.u_core.r_ext_wait && !u_dut.gen_tile[0].u_tile.u_xmem.idle_o)
        break;
      if (mode == 4 && m_axi_arvalid && m_axi_arready && m_axi_arid == LoadId) break;
      if (mode == 5 && u_dut.gen_tile[0].u_tile.u_core.d_dispatch && u_dut.gen_tile[0].u_tile.u_core.d_pkt.pc == LoopPc)
        break;
      if (mode == 0) break;
      @(negedge clk);
      spent++;
    end
    if (mode == 4) begin
      repeat (AnswerLatency - OfferDelay + $urandom_range(3, 0)) @(negedge clk);
    end else if (mode == 5) begin
      repeat ($urandom_range(2, 0)) @(negedge clk);
    end else begin
      repeat ($urandom_range(mode == 0 ? 40 : 6, 0)) @(negedge clk);
    end
    pulse_line();
    u_axi_mem.latency_min = BusLatencyMin;
    u_axi_mem.latency_max = BusLatencyMax;
    u_axi_mem.r_valid_pct = 80;
  endtask

  initial begin
    $assertoff;
    load_image();
    u_axi_mem.set_seed(64'd7);
    u_axi_mem.latency_min = BusLatencyMin;
    u_axi_mem.latency_max = BusLatencyMax;
    fill_data();
    repeat (4) @(negedge clk);
    $asserton;
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    fetch_en = 1'b1;

    // pulses while the loop runs, each after the last handler, none in the last passes
    while (!ei_seen && cycle < CycleLimit) @(negedge clk);
    // Each pulse comes after the last handler's reti, because a line of the running level
    // is not offered before it.
    while (passes_left() > 2 && cycle < CycleLimit) begin
      repeat ($urandom_range(12, 0)) @(negedge clk);
      pulse_when($urandom_range(5, 0));
      while ((waiting || returns != pulses) && cycle < CycleLimit) @(negedge clk);
    end
    while (!halt_seen && cycle < CycleLimit) @(negedge clk);
    while (!u_dut.gen_tile[0].u_tile.u_xmem.idle_o && cycle < CycleLimit) @(negedge clk);
    repeat (20) @(negedge clk);

    begin
      acc_t sum_narrow;
      acc_t sum_wide;
      int unsigned bad_words;
      int unsigned bad_reads;
      sum_narrow = '0;
      sum_wide   = '0;
      bad_words  = 0;
      bad_reads  = 0;
      for (int unsigned pass = 0; pass < Passes; pass++) begin
        logic [15:0] expect_words[StoreWords];
        daddr_t base;
        sum_narrow += acc_t'(narrow_value[pass]);
        sum_wide += acc_t'(wide_value[pass]);
        expect_words = '{
            sum_narrow[15:0],
            narrow_value[pass],
            16'(Passes - pass),
            sum_wide[15:0],
            wide_value[pass][15:0],
            wide_value[pass][31:16],
            sum_narrow[15:0],
            16'(Passes - pass)
        };
        base = StoreBase + daddr_t'(StoreWords * pass);
        for (int unsigned word = 0; word < StoreWords; word++) begin
          daddr_t addr;
          logic [15:0] value;
          addr  = base + daddr_t'(word);
          value = stored_half(addr);
          if (is_error_word(addr)) expect_words[word] = initial_half(addr);
          if (value !== expect_words[word]) begin
            bad_words++;
            if (bad_words <= 8) begin
              $display("store %04h: %04h, expected %04h", addr, value, expect_words[word]);
            end
          end
        end
        if (!read_once(NarrowBase + daddr_t'(pass))) bad_reads++;
        if (!read_once(WideBase + daddr_t'(2 * pass))) bad_reads++;
      end

      check(halt_seen, "program reached halt");
      check(!waiting, "every pulse reached its handler");
      check(handlers == pulses, $sformatf("%0d entries for %0d pulses", handlers, pulses));
      check(returns == pulses, $sformatf("%0d returns for %0d pulses", returns, pulses));
      check(final_value(RegT3) == acc_t'(pulses), $sformatf(
            "t3 %0d, expected %0d", final_value(RegT3), pulses));
      check(final_value(RegA1) == sum_narrow, $sformatf(
            "a1 %010h, expected %010h", final_value(RegA1), sum_narrow));
      check(final_value(RegA3) == sum_wide, $sformatf(
            "a3 %010h, expected %010h", final_value(RegA3), sum_wide));
      check(final_value(RegR6) == '0, $sformatf("r6 %0d", final_value(RegR6)));
      check(final_value(RegR1) == pointer(NarrowBase, Passes), $sformatf(
            "r1 %04h", final_value(RegR1)));
      check(final_value(RegR3) == pointer(WideBase, 2 * Passes), $sformatf(
            "r3 %04h", final_value(RegR3)));
      check(final_value(RegR2) == pointer(StoreBase, StoreWords * Passes), $sformatf(
            "r2 %04h", final_value(RegR2)));
      check(bad_words == 0, $sformatf("%0d stored words differ", bad_words));
      check(bad_reads == 0, $sformatf("%0d load addresses not read exactly once", bad_reads));
      check(load_reads_total == 2 * Passes, $sformatf(
            "%0d external reads for %0d loads", load_reads_total, 2 * Passes));
      for (int level = 0; level < KeptLevels; level++) begin
        check(!u_dut.gen_tile[0].u_tile.u_xmem.kept_q[level].valid, $sformatf(
              "kept answer left at level %0d", level));
      end
      check(u_axi_mem.protocol_errors == 0, "AXI protocol errors in the memory model");
      check(take_count[TakeLoadOnBus] > 0, "no take with a load on the bus");
      check(take_count[TakeLoadToIssue] > 0, "no take with a load waiting to issue");
      check(take_count[TakeStoreSpace] > 0, "no take with a store waiting for space");
      check(nmi_handlers == $size(ErrorPasses), $sformatf(
            "%0d NMI entries for %0d store errors", nmi_handlers, $size(ErrorPasses)));
      check(final_value(RegT2) == acc_t'($size(ErrorPasses)), "t2 counts every NMI entry");
      check(nmi_keeps > 0, "no load answer kept at the NMI level");
      check(take_count[TakeLoadAnswer] > 0, "no take as a load answer arrived");
      check(kept_answers > 0, "no load answered from a kept entry");
      check(retakes > 0, "no entry flushed and taken again behind a waiting packet");
    end

    $display("interrupts %0d over %0d cycles, bus latency %0d to %0d cycles", pulses, cycle,
             BusLatencyMin, BusLatencyMax);
    for (int kind = 1; kind < TakeKinds; kind++) begin
      if (worst[kind] != 0) begin
        $display("take at %-32s %4d, worst latency %2d cycles, return address %06h",
                 TakeName[kind], take_count[kind], worst[kind], worst_pc[kind]);
      end else begin
        $display("take at %-32s %4d, each taken again later", TakeName[kind], take_count[kind]);
      end
    end
    $display("error NMI takes %0d, load answers kept at its level %0d, line pulses behind it %0d",
             nmi_takes, nmi_keeps, unmeasured);
    $display("retakes of an entry flushed behind a waiting packet %0d, kept answers %0d", retakes,
             kept_answers);
    $display("latency: worst %0d cycles (limit %0d), take %s", worst_all, LatencyLimit,
             TakeName[worst_kind]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_irq_xmem failed");
    $finish;
  end

endmodule
