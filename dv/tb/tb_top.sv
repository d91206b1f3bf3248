module tb_top;

  import hii_pkg::*;
  import hii_iss_pkg::*;
  import tb_image_pkg::*;
  import tb_random_pkg::*;

  // ---------------------------------------------------------------------------
  // CONFIGURATION (default parameters of the top)
  // ---------------------------------------------------------------------------
  localparam int unsigned ItcmKb = 32;
  localparam int unsigned DtcmKb = 64;
  localparam int unsigned DtcmBanks = 16;
  localparam int unsigned IrqLines = 32;
  localparam int unsigned ItcmBytes = ItcmKb * 1024;
  localparam int unsigned ItcmWords = ItcmBytes / 4;
  localparam int unsigned DtcmWords = DtcmKb * 512;
  localparam int unsigned BankWords = DtcmWords / DtcmBanks;
  localparam int unsigned AddrBits = $clog2(DtcmWords);
  localparam int unsigned PairBits = $clog2(2 * BankWords);
  localparam int unsigned RowBits = $clog2(BankWords);
  localparam int unsigned BankBits = $clog2(DtcmBanks);
  localparam longint unsigned IdleLimit = 200;
  localparam longint unsigned WakeDelay = 20;  // idle to interrupt line 0
  localparam int unsigned DrainCycles = 20;  // end of the program to the DTCM sweep

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND IDLE INPUTS
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  logic   fetch_en;
  logic   irq_line0;
  trace_t trace;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // AXI master, slave, JTAG and status outputs, not used by these tests
  /* verilator lint_off UNUSEDSIGNAL */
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
  /* verilator lint_on UNUSEDSIGNAL */

  hii_dsp_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fetch_en_i     (fetch_en),
      .boot_addr_i    (24'h000000),
      .test_en_i      (1'b0),
      .irq_i          ({{(IrqLines - 1) {1'b0}}, irq_line0}),
      .m_axi_awid_o   (m_axi_awid),
      .m_axi_awaddr_o (m_axi_awaddr),
      .m_axi_awlen_o  (m_axi_awlen),
      .m_axi_awsize_o (m_axi_awsize),
      .m_axi_awburst_o(m_axi_awburst),
      .m_axi_awcache_o(m_axi_awcache),
      .m_axi_awprot_o (m_axi_awprot),
      .m_axi_awvalid_o(m_axi_awvalid),
      .m_axi_awready_i(1'b0),
      .m_axi_wdata_o  (m_axi_wdata),
      .m_axi_wstrb_o  (m_axi_wstrb),
      .m_axi_wlast_o  (m_axi_wlast),
      .m_axi_wvalid_o (m_axi_wvalid),
      .m_axi_wready_i (1'b0),
      .m_axi_bid_i    (4'h0),
      .m_axi_bresp_i  (2'b00),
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
      .m_axi_arready_i(1'b0),
      .m_axi_rid_i    (4'h0),
      .m_axi_rdata_i  (64'h0),
      .m_axi_rresp_i  (2'b00),
      .m_axi_rlast_i  (1'b0),
      .m_axi_rvalid_i (1'b0),
      .m_axi_rready_o (m_axi_rready),
      .s_axi_awid_i   (4'h0),
      .s_axi_awaddr_i (32'h0),
      .s_axi_awlen_i  (8'h0),
      .s_axi_awsize_i (3'h0),
      .s_axi_awburst_i(2'b00),
      .s_axi_awcache_i(4'h0),
      .s_axi_awprot_i (3'h0),
      .s_axi_awvalid_i(1'b0),
      .s_axi_awready_o(s_axi_awready),
      .s_axi_wdata_i  (32'h0),
      .s_axi_wstrb_i  (4'h0),
      .s_axi_wlast_i  (1'b0),
      .s_axi_wvalid_i (1'b0),
      .s_axi_wready_o (s_axi_wready),
      .s_axi_bid_o    (s_axi_bid),
      .s_axi_bresp_o  (s_axi_bresp),
      .s_axi_bvalid_o (s_axi_bvalid),
      .s_axi_bready_i (1'b0),
      .s_axi_arid_i   (4'h0),
      .s_axi_araddr_i (32'h0),
      .s_axi_arlen_i  (8'h0),
      .s_axi_arsize_i (3'h0),
      .s_axi_arburst_i(2'b00),
      .s_axi_arcache_i(4'h0),
      .s_axi_arprot_i (3'h0),
      .s_axi_arvalid_i(1'b0),
      .s_axi_arready_o(s_axi_arready),
      .s_axi_rid_o    (s_axi_rid),
      .s_axi_rdata_o  (s_axi_rdata),
      .s_axi_rresp_o  (s_axi_rresp),
      .s_axi_rlast_o  (s_axi_rlast),
      .s_axi_rvalid_o (s_axi_rvalid),
      .s_axi_rready_i (1'b0),
      .tck_i          (1'b0),
      .tms_i          (1'b1),
      .tdi_i          (1'b0),
      .trst_ni        (1'b0),
      .tdo_o          (tdo),
      .tdo_oe_o       (tdo_oe),
      .core_idle_o    (core_idle),
      .halted_o       (halted),
      .err_nmi_o      (err_nmi),
      .reset_req_o    (reset_req),
      .trace_o        (trace)
  );

  // ---------------------------------------------------------------------------
  // UPSET INJECTION
  // ---------------------------------------------------------------------------
  tb_upset u_upset ();

  // ---------------------------------------------------------------------------
  // FUNCTIONAL COVERAGE
  // ---------------------------------------------------------------------------
  tb_cover u_cover ();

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

  function automatic void dtcm_place(input logic [AddrBits-1:0] addr,
                                     output logic [BankBits-1:0] bank, output int unsigned row);
    bank = {addr[AddrBits-1:PairBits], addr[0]};
    row  = int'(addr[PairBits-1:1]);
  endfunction

  for (genvar b = 0; b < DtcmBanks; b++) begin : gen_bank_load
    initial begin
      wait (load_go);
      u_dut.u_dmem.gen_bank[b].u_sram.fill(dtcm_zero);
      foreach (bank_code[b][row])
      u_dut.u_dmem.gen_bank[b].u_sram.poke(RowBits'(row), bank_code[b][row]);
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
        code = u_dut.u_dmem.gen_bank[b].u_sram.peek(RowBits'(row));
        dtcm_seen[int'(addr)] = code[15:0];
        if (code[15:0] !== iss.get_mem(int'(addr))) begin
          if (sweep_errors == 0)
            sweep_first = $sformatf(
                "[%04h] expected %04h seen %04h", addr, iss.get_mem(int'(addr)), code[15:0]
            );
          sweep_errors++;
        end
      end
      banks_swept++;
    end
  end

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

  // After the final packet: let buffered stores drain, then compare the whole DTCM
  task automatic final_sweep();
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
    finished = 1;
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

  // Compare one retired packet with the model
  task automatic check_packet(trace_t tr);
    hii_iss_rec rec;
    string diffs;
    int unsigned addrs[$];
    int unsigned addr;
    logic [5:0] idx;

    rec = iss.step();
    packets++;
    diffs = "";
    if (show_trace) $display("%0d: %s", cycle, trace_text(tr));

    for (int i = 0; i < TraceRegWrites; i++) begin
      if (tr.regs[i].valid) begin
        idx = tr.regs[i].idx;
        if (!reg_exists(idx)) diffs = {diffs, $sformatf(" write to reserved index %02h;", idx)};
        else shadow_regs[idx] = tr.regs[i].value & reg_mask(idx);
      end
    end
    for (int i = 0; i < TraceMemWrites; i++) begin
      if (tr.mems[i].valid) begin
        addr = int'(tr.mems[i].addr);
        addrs.push_back(addr);
        if (addr < DtcmWords) shadow_mem[addr] = tr.mems[i].data;
      end
    end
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

    // idle: raise interrupt line 0 a while after it commits, drop it at the next packet
    irq_line0 <= 1'b0;
    if (!rec.entry && rec.fault == FaultNone && iss.prog[rec.pc][6:0] == 7'(OpIdle))
      wake_at = cycle + WakeDelay;

    if (diffs != "") begin
      $display("MISMATCH program %s cycle %0d packet %0d pc %06h:%s", prog_path, cycle, packets,
               rec.pc, diffs);
      $display("  expected: %s", rec.sprint());
      $display("  seen:     %s", trace_text(tr));
      finish_test(0, "mismatch with the reference model");
    end else if (rec.halt) begin
      // stop checking packets; the design keeps branching to itself
      finished = 1;
      fork
        final_sweep();
      join_none
    end
  endtask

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
    if (wake_at != 0 && cycle >= wake_at) begin
      irq_line0 <= 1'b1;
      wake_at = 0;
    end
    if (trace.valid) begin
      last_retire = cycle;
      check_packet(trace);
    end else if (cycle - last_retire > IdleLimit) begin
      finish_test(0, $sformatf(
                  "watchdog: no packet retired for %0d cycles at cycle %0d, model pc %06h",
                  IdleLimit,
                  cycle,
                  iss.pc
                  ));
    end
    if (!finished && cycle >= max_cycles)
      finish_test(0, $sformatf("cycle limit %0d reached, model pc %06h", max_cycles, iss.pc));
  endtask

  // ---------------------------------------------------------------------------
  // TEST SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    logic [ImemCheckWidth+31:0] icode;
    logic [DmemCheckWidth+15:0] dcode;
    logic [31:0] word;
    bit [31:0] itcm_words[int unsigned];

    // The design starts from random state, so its assertions wait for the reset
    $assertoff;
    rst_n = 1'b0;
    fetch_en = 1'b0;
    irq_line0 = 1'b0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    show_trace = $test$plusargs("trace");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    void'($urandom(seed));

    image = new();
    if ($value$plusargs("random=%d", random_packets)) begin
      generator = new();
      generator.make(random_packets, image);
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

    // reference model
    iss = new(ItcmBytes, DtcmWords);
    foreach (image.prog[a]) begin
      if (a >= ItcmBytes) $display("note: program byte at %06h is outside the ITCM", a);
      iss.load_byte(a, image.prog[a]);
    end
    foreach (image.data[a]) iss.load_word(a, image.data[a]);
    foreach (shadow_regs[n]) shadow_regs[n] = iss.get_reg(6'(n));

    // ITCM: zeros, then the program words
    encode_itcm(32'h0, icode);
    u_dut.u_itcm.u_sram.fill(icode);
    foreach (image.prog[a]) begin
      if (a < ItcmBytes) itcm_words[a>>2] = 32'h0;
    end
    foreach (itcm_words[w]) begin
      for (int i = 0; i < 4; i++) begin
        word[8*i+:8] = image.prog.exists(4 * w + i) ? image.prog[4*w+i] : 8'h00;
      end
      encode_itcm(word, icode);
      u_dut.u_itcm.u_sram.poke($clog2(ItcmWords)'(w), icode);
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
    $asserton;
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    fetch_en = 1'b1;
    running  = 1;
  end

endmodule
