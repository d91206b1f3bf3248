// Core run control through the JTAG port of hii_dsp_top, checked against the instruction-set model.
module tb_run_top;
  import hii_pkg::*;
  import hii_iss_pkg::*;
  import tb_image_pkg::*;

  // Values of the specification
  localparam int unsigned ItcmBytes = 32 * 1024;
  localparam int unsigned DtcmWords = 64 * 512;
  localparam int unsigned IrqLines = 32;
  localparam logic [4:0] IrDebugCode = 5'h08;
  localparam int unsigned DrBits = 41;
  localparam logic [2:0] OpNop = 3'd0;
  localparam logic [2:0] OpHalt = 3'd1;
  localparam logic [2:0] OpResume = 3'd2;
  localparam logic [2:0] OpStep = 3'd3;
  localparam logic [2:0] OpRegRead = 3'd4;
  localparam logic [2:0] OpRegWrite = 3'd5;
  localparam logic [2:0] OpMemRead = 3'd6;
  localparam logic [2:0] OpMemWrite = 3'd7;
  localparam logic [2:0] StDone = 3'd0;
  localparam logic [2:0] StBusy = 3'd1;
  localparam logic [2:0] StError = 3'd2;
  localparam logic [2:0] StReset = 3'd3;
  localparam logic [2:0] StNotHalted = 3'd4;
  localparam logic [5:0] IdxDbgCtrl = 6'h39;
  localparam logic [5:0] IdxBp0 = 6'h3A;
  localparam logic [5:0] IdxWp0 = 6'h3E;
  localparam int unsigned ProgBit = 21;

  // 15.625 ns core clock against a 97 ns TCK, in picoseconds
  localparam int unsigned ClkLow = 7812;
  localparam int unsigned ClkHigh = 7813;
  localparam int unsigned TckHalf = 48500;
  localparam int unsigned PollLimit = 400;
  localparam int unsigned RunLimit = 20000;  // core cycles to wait for a halt

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic fetch_en = 1'b0;
  logic [IrqLines-1:0] irq = '0;
  logic tck = 1'b0;
  logic trst_n = 1'b1;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic tdo;
  logic core_idle;
  logic halted;
  trace_t trace;

  // Outputs of the top that these tests leave alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic tdo_oe, err_nmi, reset_req;
  logic [3:0] m_awid, m_arid, m_awcache, m_arcache, s_bid, s_rid;
  logic [31:0] m_awaddr, m_araddr, s_rdata;
  logic [7:0] m_awlen, m_arlen, m_wstrb;
  logic [2:0] m_awsize, m_arsize, m_awprot, m_arprot;
  logic [1:0] m_awburst, m_arburst, s_bresp, s_rresp;
  logic [63:0] m_wdata;
  logic m_awvalid, m_wlast, m_wvalid, m_bready, m_arvalid, m_rready;
  logic s_awready, s_wready, s_bvalid, s_arready, s_rlast, s_rvalid;
  /* verilator lint_on UNUSEDSIGNAL */

  int unsigned passed = 0;
  int unsigned failed = 0;

  always begin
    #(ClkLow) clk = 1'b1;
    #(ClkHigh) clk = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  // The AXI ports stay idle: the program runs from the ITCM and the DTCM
  hii_dsp_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fetch_en_i     (fetch_en),
      .boot_addr_i    (24'h000000),
      .test_en_i      (1'b0),
      .irq_i          (irq),
      .m_axi_awid_o   (m_awid),
      .m_axi_awaddr_o (m_awaddr),
      .m_axi_awlen_o  (m_awlen),
      .m_axi_awsize_o (m_awsize),
      .m_axi_awburst_o(m_awburst),
      .m_axi_awcache_o(m_awcache),
      .m_axi_awprot_o (m_awprot),
      .m_axi_awvalid_o(m_awvalid),
      .m_axi_awready_i(1'b0),
      .m_axi_wdata_o  (m_wdata),
      .m_axi_wstrb_o  (m_wstrb),
      .m_axi_wlast_o  (m_wlast),
      .m_axi_wvalid_o (m_wvalid),
      .m_axi_wready_i (1'b0),
      .m_axi_bid_i    (4'h0),
      .m_axi_bresp_i  (2'b00),
      .m_axi_bvalid_i (1'b0),
      .m_axi_bready_o (m_bready),
      .m_axi_arid_o   (m_arid),
      .m_axi_araddr_o (m_araddr),
      .m_axi_arlen_o  (m_arlen),
      .m_axi_arsize_o (m_arsize),
      .m_axi_arburst_o(m_arburst),
      .m_axi_arcache_o(m_arcache),
      .m_axi_arprot_o (m_arprot),
      .m_axi_arvalid_o(m_arvalid),
      .m_axi_arready_i(1'b0),
      .m_axi_rid_i    (4'h0),
      .m_axi_rdata_i  (64'h0),
      .m_axi_rresp_i  (2'b00),
      .m_axi_rlast_i  (1'b0),
      .m_axi_rvalid_i (1'b0),
      .m_axi_rready_o (m_rready),
      .s_axi_awid_i   (4'h0),
      .s_axi_awaddr_i (32'h0),
      .s_axi_awlen_i  (8'h0),
      .s_axi_awsize_i (3'h0),
      .s_axi_awburst_i(2'h0),
      .s_axi_awcache_i(4'h0),
      .s_axi_awprot_i (3'h0),
      .s_axi_awvalid_i(1'b0),
      .s_axi_awready_o(s_awready),
      .s_axi_wdata_i  (32'h0),
      .s_axi_wstrb_i  (4'h0),
      .s_axi_wlast_i  (1'b0),
      .s_axi_wvalid_i (1'b0),
      .s_axi_wready_o (s_wready),
      .s_axi_bid_o    (s_bid),
      .s_axi_bresp_o  (s_bresp),
      .s_axi_bvalid_o (s_bvalid),
      .s_axi_bready_i (1'b1),
      .s_axi_arid_i   (4'h0),
      .s_axi_araddr_i (32'h0),
      .s_axi_arlen_i  (8'h0),
      .s_axi_arsize_i (3'h0),
      .s_axi_arburst_i(2'h0),
      .s_axi_arcache_i(4'h0),
      .s_axi_arprot_i (3'h0),
      .s_axi_arvalid_i(1'b0),
      .s_axi_arready_o(s_arready),
      .s_axi_rid_o    (s_rid),
      .s_axi_rdata_o  (s_rdata),
      .s_axi_rresp_o  (s_rresp),
      .s_axi_rlast_o  (s_rlast),
      .s_axi_rvalid_o (s_rvalid),
      .s_axi_rready_i (1'b1),
      .tck_i          (tck),
      .tms_i          (tms),
      .tdi_i          (tdi),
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
  // CHECKS
  // ---------------------------------------------------------------------------
  // The test stops at the tenth failure, because on a broken core every later command waits
  // out its poll limit and the run would go on for many minutes
  localparam int unsigned FailLimit = 10;

  task automatic expect_true(logic condition, string what);
    if (condition === 1'b1) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR: %0t: %s", $time, what);
      if (failed >= FailLimit) begin
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1, "run control test stopped at %0d failures", failed);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  // The model takes one packet for every retirement record of the core, so it stands where
  // the core stands whenever the core halts.
  hii_iss iss;
  int unsigned retired = 0;
  int unsigned trace_errors = 0;
  logic [23:0] last_pc;

  always @(posedge clk) begin
    if (rst_n && trace.valid && iss != null) begin
      hii_iss_rec rec;
      rec = iss.step();
      retired++;
      last_pc = trace.pc;
      if (rec.pc !== trace.pc || rec.fault !== trace.fault || rec.entry !== trace.entry) begin
        trace_errors++;
        if (trace_errors <= 10) begin
          $display("ERROR: %0t: retired pc %06h fault %0d, model pc %06h fault %0d", $time,
                   trace.pc, trace.fault, rec.pc, rec.fault);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // JTAG HOST
  // ---------------------------------------------------------------------------
  task automatic tck_cycle(input logic tms_value, input logic tdi_value, output logic tdo_value);
    tms = tms_value;
    tdi = tdi_value;
    #(TckHalf);
    tdo_value = tdo;
    tck = 1'b1;
    #(TckHalf);
    tck = 1'b0;
  endtask

  task automatic tck_step(input logic tms_value);
    logic unused;
    tck_cycle(tms_value, 1'b0, unused);
  endtask

  // From anywhere to Run-Test/Idle with DEBUG in the instruction register
  task automatic tap_init();
    logic unused;
    repeat (5) tck_step(1'b1);
    tck_step(1'b0);
    tck_step(1'b1);
    tck_step(1'b1);
    tck_step(1'b0);
    tck_step(1'b0);
    for (int unsigned bit_index = 0; bit_index < 5; bit_index++) begin
      tck_cycle(bit_index == 4, IrDebugCode[bit_index], unused);
    end
    tck_step(1'b1);
    tck_step(1'b0);
  endtask

  task automatic dr_scan(input logic [DrBits-1:0] data_in, output logic [DrBits-1:0] data_out);
    tck_step(1'b1);
    tck_step(1'b0);
    tck_step(1'b0);
    for (int unsigned bit_index = 0; bit_index < DrBits; bit_index++) begin
      logic out;
      tck_cycle(bit_index == DrBits - 1, data_in[bit_index], out);
      data_out[bit_index] = out;
    end
    tck_step(1'b1);
    tck_step(1'b0);
  endtask

  // One command, then nops until it is no longer busy
  task automatic command(input logic [2:0] op, input logic [21:0] addr, input logic [15:0] data,
                         output logic [2:0] status, output logic [15:0] rdata);
    logic [DrBits-1:0] out;
    int unsigned polls = 0;
    dr_scan({op, addr, data}, out);
    do begin
      tck_step(1'b0);
      tck_step(1'b0);
      dr_scan({OpNop, 22'h0, 16'h0}, out);
      polls++;
    end while (out[40:38] == StBusy && polls < PollLimit);
    if (polls >= PollLimit) begin
      expect_true(1'b0, $sformatf("command %0d at %06h finishes", op, addr));
    end
    status = out[40:38];
    rdata  = out[15:0];
  endtask

  task automatic expect_command(input logic [2:0] op, input logic [21:0] addr,
                                input logic [15:0] data, input logic [2:0] expected,
                                input string what);
    logic [ 2:0] status;
    logic [15:0] rdata;
    command(op, addr, data, status, rdata);
    expect_true(status == expected, $sformatf("%s: status %0d, expected %0d", what, status, expected
                ));
  endtask

  function automatic logic [21:0] reg_addr(logic [5:0] index, int unsigned part);
    return 22'({2'(part), index});
  endfunction

  task automatic write_reg(input logic [5:0] index, input int unsigned part,
                           input logic [15:0] value, input string what);
    expect_command(OpRegWrite, reg_addr(index, part), value, StDone, what);
  endtask

  task automatic read_reg(input logic [5:0] index, input int unsigned part,
                          output logic [2:0] status, output logic [15:0] value);
    command(OpRegRead, reg_addr(index, part), 16'h0, status, value);
  endtask

  // ---------------------------------------------------------------------------
  // COMPARISONS WITH THE MODEL
  // ---------------------------------------------------------------------------
  // Every register the index map names, each 16-bit part that it holds
  task automatic compare_registers(input string where);
    logic [ 2:0] status;
    logic [15:0] value;
    logic [39:0] expected;
    int          parts;
    int          wrong;
    wrong = 0;
    for (int unsigned index = 0; index < 6'h39; index++) begin
      if (!reg_exists(6'(index))) continue;
      parts = (reg_width(6'(index)) + 15) / 16;
      expected = iss.get_reg(6'(index)) & reg_mask(6'(index));
      for (int part = 0; part < parts; part++) begin
        read_reg(6'(index), part, status, value);
        if (status != StDone || value != 16'(expected >> (16 * part))) begin
          wrong++;
          if (wrong <= 4) begin
            $display("ERROR: %0t: %s: %s part %0d reads %04h status %0d, model %04h", $time, where,
                     reg_name(6'(index)), part, value, status, 16'(expected >> (16 * part)));
          end
        end
      end
    end
    expect_true(wrong == 0, $sformatf("%s: %0d register parts differ from the model", where, wrong
                ));
  endtask

  task automatic compare_memory(input int unsigned first, input int unsigned count,
                                input string where);
    logic [ 2:0] status;
    logic [15:0] value;
    int          wrong;
    wrong = 0;
    for (int unsigned addr = first; addr < first + count; addr++) begin
      command(OpMemRead, 22'(addr), 16'h0, status, value);
      if (status != StDone || value != iss.get_mem(addr)) begin
        wrong++;
        $display("ERROR: %0t: %s: word %04h reads %04h, model %04h", $time, where, addr, value,
                 iss.get_mem(addr));
      end
    end
    expect_true(wrong == 0, $sformatf("%s: %0d data words differ from the model", where, wrong));
  endtask

  task automatic wait_halted(input string what);
    int unsigned cycles = 0;
    while (halted !== 1'b1 && cycles < RunLimit) begin
      @(posedge clk);
      cycles++;
    end
    expect_true(halted === 1'b1, $sformatf("%s: the core halts", what));
  endtask

  // Step once: exactly one packet retires, and the registers match the model
  task automatic step_and_compare(input string what);
    int unsigned start_count;
    start_count = retired;
    expect_command(OpStep, 22'h0, 16'h0, StDone, $sformatf("%s: step", what));
    expect_true(halted === 1'b1, $sformatf("%s: halted after the step", what));
    expect_true(retired == start_count + 1, $sformatf(
                "%s: the step retires %0d packets, expected 1", what, retired - start_count));
    compare_registers(what);
  endtask

  // ---------------------------------------------------------------------------
  // PROGRAM
  // ---------------------------------------------------------------------------
  tb_image image;
  logic [23:0] label_i_end;
  logic [23:0] label_dmac;
  logic [23:0] label_loop;
  logic [23:0] label_idle;
  logic [23:0] label_halt;
  localparam logic [15:0] WatchRead = 16'h0901;  // second operand of the first dual MAC
  localparam logic [15:0] WatchStore = 16'h3702;  // the second stl of the store loop
  localparam logic [15:0] StoreBase = 16'h3700;
  localparam logic [15:0] CycLo = 16'h8280;
  localparam logic [15:0] StallLo = 16'h8282;

  task automatic load_program();
    string path;
    logic [15:0] half;
    if (!$value$plusargs("run_image=%s", path)) begin
      expect_true(1'b0, "+run_image names the assembled program");
      return;
    end
    image = new();
    if (!image.read(path)) begin
      foreach (image.errors[i]) $display("ERROR: %s", image.errors[i]);
      expect_true(1'b0, "the program image reads");
      return;
    end
    foreach (image.prog[addr]) iss.load_byte(addr, image.prog[addr]);
    foreach (image.data[addr]) iss.load_word(addr, image.data[addr]);
    // Program halves over the debug port, little-endian bytes
    foreach (image.prog[addr]) begin
      if (addr % 2 == 1 && image.prog.exists(addr - 1)) continue;
      half = {iss.pbyte(24'(addr | 1)), iss.pbyte(24'(addr & ~1))};
      expect_command(OpMemWrite, 22'((1 << ProgBit) | (addr & ~1)), half, StDone, $sformatf(
                     "program write at %06h", addr & ~1));
    end
    foreach (image.data[addr]) begin
      expect_command(OpMemWrite, 22'(addr), image.data[addr], StDone, $sformatf(
                     "data write at %04h", addr));
    end
  endtask

  // Labels of dv/tests/cases/dbg/run_prog.s, found from the code bytes of the model
  function automatic logic [23:0] find_code(logic [7:0] first, logic [7:0] second,
                                            logic [7:0] third, int unsigned after);
    for (int unsigned addr = after; addr < 24'h200; addr++) begin
      if (iss.pbyte(
              24'(addr)
          ) == first && iss.pbyte(
              24'(addr + 1)
          ) == second && iss.pbyte(
              24'(addr + 2)
          ) == third) begin
        return 24'(addr);
      end
    end
    return 24'hFFFFFF;
  endfunction

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic reset_core();
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n = 1'b1;
  endtask

  // Commands answer "core in reset" until the reset report has crossed
  task automatic wait_reset_report();
    logic [2:0] status;
    logic [15:0] value;
    int unsigned tries = 0;
    do begin
      command(OpNop, 22'h0, 16'h0, status, value);
      command(OpMemRead, 22'h0, 16'h0, status, value);
      tries++;
    end while (status == StReset && tries < 20);
    expect_true(status == StDone, "the debug port leaves the core reset");
  endtask

  task automatic test_halt_on_reset();
    int unsigned start_count;
    // A register command needs the halted core, also for the debug registers
    expect_command(OpRegWrite, reg_addr(IdxDbgCtrl, 0), 16'h0001, StNotHalted,
                   "DBG_CTRL write while running");
    expect_command(OpHalt, 22'h0, 16'h0, StDone, "halt start_count fetch");
    expect_true(halted === 1'b1, "halted_o after the halt");
    write_reg(IdxDbgCtrl, 0, 16'h0001, "halt-on-reset set");
    load_program();

    reset_core();
    wait_reset_report();
    start_count = retired;
    fetch_en = 1'b1;
    repeat (200) @(posedge clk);
    expect_true(halted === 1'b1, "halt-on-reset: halted_o after reset");
    expect_true(retired == start_count, "halt-on-reset: no packet retires");
    compare_registers("halt-on-reset");
    expect_command(OpHalt, 22'h0, 16'h0, StDone, "halt while halted");

    // A breakpoint on the boot packet stops the core before that packet after a reset
    write_reg(IdxBp0, 0, 16'h0000, "BP0 low at the boot address");
    write_reg(IdxBp0, 1, 16'h0000, "BP0 high at the boot address");
    write_reg(IdxDbgCtrl, 0, 16'h0002, "BP0 enable, halt-on-reset clear");
    reset_core();
    wait_reset_report();
    start_count = retired;
    repeat (200) @(posedge clk);
    expect_true(halted === 1'b1, "boot breakpoint: halted_o after reset");
    expect_true(retired == start_count, "boot breakpoint: no packet retires");
    compare_registers("boot breakpoint");
  endtask

  task automatic test_steps();
    // Through the nested block repeats and every run of the rpt
    for (int step = 0; step < 16; step++) begin
      step_and_compare($sformatf("step %0d at %06h", step, last_pc));
    end
  endtask

  task automatic test_breakpoint();
    int unsigned start_count;
    // BP0 on the last packet of the inner block-repeat body
    write_reg(IdxBp0, 0, label_i_end[15:0], "BP0 low");
    write_reg(IdxBp0, 1, 16'(label_i_end[23:16]), "BP0 high");
    write_reg(IdxDbgCtrl, 0, 16'h0003, "BP0 enable");
    for (int round = 0; round < 3; round++) begin
      start_count = retired;
      expect_command(OpResume, 22'h0, 16'h0, StDone, "resume to BP0");
      wait_halted("BP0");
      expect_true(iss.pc == label_i_end, $sformatf(
                  "BP0 round %0d: the model's next packet is %06h, expected %06h",
                  round,
                  iss.pc,
                  label_i_end
                  ));
      expect_true(retired > start_count, "BP0: the resume runs the breakpoint packet first");
      compare_registers($sformatf("BP0 round %0d", round));
    end
    step_and_compare("step from BP0");
    step_and_compare("step after BP0");
    write_reg(IdxDbgCtrl, 0, 16'h0001, "BP0 disable");
  endtask

  task automatic test_register_writes();
    logic [2:0] status;
    logic [15:0] value;
    logic [39:0] merged;
    // Accumulator guard bits, a t register that the MAC reads and the pointer it steps
    logic [5:0] write_index[10] = '{
        RegA0,
        RegA0,
        RegT2,
        RegR1,
        RegR5,
        RegSt0,
        RegBrc1,
        RegVbr,
        RegBk3,
        RegReta
    };
    int unsigned write_part[10] = '{2, 0, 0, 0, 0, 0, 0, 0, 0, 1};
    logic [15:0] write_value[10] = '{
        16'h00A5,
        16'h1357,
        16'h0005,
        16'h3602,
        16'hBEEF,
        16'hFFFF,
        16'h0009,
        16'h400F,
        16'h0011,
        16'h0012
    };
    for (int i = 0; i < 10; i++) begin
      write_reg(write_index[i], write_part[i], write_value[i], $sformatf(
                "write %s part %0d", reg_name(write_index[i]), write_part[i]));
      merged = iss.get_reg(write_index[i]);
      merged[16*write_part[i]+:16] = write_value[i];
      iss.regs[write_index[i]] = merged & reg_mask(write_index[i]);
    end
    compare_registers("after register writes");

    // Refused registers and parts
    expect_command(OpRegWrite, reg_addr(RegRptc, 0), 16'h0001, StError, "rptc write");
    expect_command(OpRegRead, reg_addr(6'h2B, 0), 16'h0, StError, "read of index 0x2B");
    expect_command(OpRegWrite, reg_addr(6'h2F, 0), 16'h0, StError, "write of index 0x2F");
    expect_command(OpRegRead, reg_addr(RegT0, 3), 16'h0, StError, "part 3");
    read_reg(RegRptc, 0, status, value);
    expect_true(status == StDone && value == 16'(iss.get_reg(RegRptc)), "rptc read");
    step_and_compare("step after register writes");
    step_and_compare("second step after register writes");
  endtask

  task automatic test_watchpoints();
    int unsigned start_count;
    // WP0 on the second operand of the first dual MAC
    write_reg(IdxWp0, 0, WatchRead, "WP0 address");
    write_reg(IdxWp0, 1, 16'h0000, "WP0 mask");
    write_reg(IdxDbgCtrl, 0, 16'h0021, "WP0 enable");
    start_count = retired;
    expect_command(OpResume, 22'h0, 16'h0, StDone, "resume to WP0");
    wait_halted("WP0");
    expect_true(iss.pc == label_dmac, $sformatf(
                "WP0: the model's next packet is %06h, expected %06h", iss.pc, label_dmac));
    expect_true(retired > start_count, "WP0: packets retire start_count the watched one");
    compare_registers("WP0");
    step_and_compare("step over the watched dual MAC");

    // WP1 on the pair that the second stl of the loop writes, masked to the even word
    write_reg(IdxWp0 + 6'd1, 0, WatchStore | 16'h0001, "WP1 address");
    write_reg(IdxWp0 + 6'd1, 1, 16'h0001, "WP1 mask");
    write_reg(IdxDbgCtrl, 0, 16'h0041, "WP1 enable");
    expect_command(OpResume, 22'h0, 16'h0, StDone, "resume to WP1");
    wait_halted("WP1");
    expect_true(iss.pc == label_loop, $sformatf(
                "WP1: the model's next packet is %06h, expected %06h", iss.pc, label_loop));
    compare_registers("WP1");
    compare_memory(StoreBase, 4, "WP1, the watched store not written");

    // Through the rest of the loop, its taken and untaken branch, the call and the return
    for (int step = 0; step < 12; step++) begin
      step_and_compare($sformatf("loop step %0d after %06h", step, last_pc));
    end
    write_reg(IdxDbgCtrl, 0, 16'h0001, "WP1 disable");
    expect_command(OpResume, 22'h0, 16'h0, StDone, "resume from WP1");
  endtask

  task automatic test_idle();
    // The resume from WP1 runs into idle. The core is halted asleep and sleeps again on resume.
    repeat (2000) @(posedge clk);
    expect_true(core_idle === 1'b1, "the core sleeps in idle");
    expect_true(iss.pc == label_idle + 24'd1, "idle is the last retired packet");
    expect_command(OpHalt, 22'h0, 16'h0, StDone, "halt while asleep");
    expect_true(halted === 1'b1, "halted while asleep");
    compare_registers("halted in idle");
    expect_command(OpStep, 22'h0, 16'h0, StError, "step while asleep");
    expect_command(OpResume, 22'h0, 16'h0, StDone, "resume into idle");
    repeat (200) @(posedge clk);
    expect_true(halted === 1'b0 && core_idle === 1'b1, "the core sleeps again after the resume");

    // BP1 on the final loop, then the wake
    write_reg_running_bp();
    irq[0] = 1'b1;
    wait_halted("BP1 at halt");
    irq[0] = 1'b0;
    expect_true(iss.pc == label_halt, "BP1: the model's next packet is the final loop");
    compare_registers("BP1");
    compare_memory(StoreBase, 8, "stores of the program");
    step_and_compare("step of the final loop");
  endtask

  // Breakpoint registers need the halted core: halt, set BP1 on the final loop, resume
  task automatic write_reg_running_bp();
    expect_command(OpHalt, 22'h0, 16'h0, StDone, "halt to set BP1");
    write_reg(IdxBp0 + 6'd1, 0, label_halt[15:0], "BP1 low");
    write_reg(IdxBp0 + 6'd1, 1, 16'(label_halt[23:16]), "BP1 high");
    write_reg(IdxDbgCtrl, 0, 16'h0005, "BP1 enable");
    expect_command(OpResume, 22'h0, 16'h0, StDone, "resume with BP1");
  endtask

  task automatic test_free_halt();
    int unsigned start_count;
    logic [2:0] status;
    logic [15:0] first;
    logic [15:0] second;
    write_reg(IdxDbgCtrl, 0, 16'h0001, "BP1 disable");
    expect_command(OpResume, 22'h0, 16'h0, StDone, "resume into the final loop");
    expect_command(OpResume, 22'h0, 16'h0, StDone, "resume while running");
    expect_command(OpStep, 22'h0, 16'h0, StError, "step while running");
    expect_command(OpRegRead, reg_addr(RegT0, 0), 16'h0, StNotHalted,
                   "register read while running");
    start_count = retired;
    expect_command(OpHalt, 22'h0, 16'h0, StDone, "halt of the running core");
    expect_true(halted === 1'b1 && retired > start_count, "the core ran and halted");
    compare_registers("free halt");

    // The debug counters stand while the core is halted, and STALL has counted the drains
    command(OpMemRead, 22'(CycLo), 16'h0, status, first);
    command(OpMemRead, 22'(CycLo), 16'h0, status, second);
    expect_true(status == StDone && first == second, $sformatf(
                "CYC_LO stands while halted: %04h then %04h", first, second));
    command(OpMemRead, 22'(StallLo), 16'h0, status, first);
    expect_true(status == StDone && first != 16'h0000, "STALL_LO has counted held packets");
  endtask

  // A request that is never answered ends the test instead of running into the time-out
  localparam longint unsigned TestLimit = 64'd400_000_000_000;  // 400 ms

  initial begin
    #(TestLimit);
    $display("ERROR: the test did not finish within %0d ms", TestLimit / 64'd1_000_000_000);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "run control test timed out");
  end

  initial begin
    // The design starts from random state, so its assertions wait for the reset
    $assertoff;
    iss = new(ItcmBytes, DtcmWords);
    // trst_ni falls after time zero, because with TCK still only that edge resets the TAP
    #1;
    trst_n = 1'b0;
    rst_n  = 1'b0;
    repeat (4) @(posedge clk);
    $asserton;
    repeat (16) @(posedge clk);
    trst_n = 1'b1;
    rst_n  = 1'b1;
    repeat (20) @(posedge clk);
    tap_init();
    wait_reset_report();

    test_halt_on_reset();
    label_i_end = find_code(8'h32, 8'h03, 8'h01, 0);  // add #1, r3
    label_dmac  = find_code(8'h38, 8'h59, 8'h68, 0);  // mpy2
    label_loop  = find_code(8'h14, 8'h02, 8'h18, 0);  // stl a2, *r4+
    label_idle  = find_code(8'h03, 8'h32, 8'h07, 0);  // idle, add #1, r7
    label_halt  = find_code(8'h20, 8'h00, 8'h00, 0);  // b halt
    test_steps();
    test_breakpoint();
    test_register_writes();
    test_watchpoints();
    test_idle();
    test_free_halt();
    expect_true(trace_errors == 0, $sformatf(
                "%0d retired packets differ from the model", trace_errors));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "run control test failed");
    end
    $finish;
  end

endmodule
