// Bring-up bench of hii_core with its memories: straight-line code, idle and interrupt entries.
`timescale 1ns / 1ps

module tb_core;

  import hii_pkg::*;

  localparam int unsigned ItcmWords = 8192;
  localparam int unsigned DtcmWords = 32768;
  localparam int unsigned Banks = 16;
  localparam int unsigned IrqSlot = 16;
  localparam pc_t VectorBase = 24'h000100;
  localparam pc_t HandlerPc = VectorBase + 24'(8 * IrqSlot);
  localparam int unsigned CycleLimit = 2000;

  // Program, as the assembler gives it:
  //   000000  ld #0x7e00, ssp
  //   000004  ld #0x0100, vbr
  //   000008  ld #0x7f00, sp
  //   00000c  ei
  //   00000d  idle
  //   00000e  loop: add #1, t0
  //   000012  b loop
  //   000150  add #1, t2      (slot 10, register parity)
  //   000154  reti
  //   000180  add #1, t1      (slot 16, interrupt line 0)
  //   000184  reti
  localparam logic [7:0] Code[21] = '{
      8'h30,
      8'h12,
      8'h00,
      8'h7e,
      8'h30,
      8'h29,
      8'h00,
      8'h01,
      8'h30,
      8'h11,
      8'h00,
      8'h7f,
      8'h06,
      8'h03,
      8'h32,
      8'h08,
      8'h01,
      8'h00,
      8'h20,
      8'hfc,
      8'hff
  };
  localparam pc_t LoopPc = 24'h00000e;
  localparam pc_t BranchPc = 24'h000012;
  localparam pc_t ParityPc = VectorBase + 24'(8 * FaultParity);
  localparam logic [7:0] ParityHandler[5] = '{8'h32, 8'h0a, 8'h01, 8'h00, 8'h02};
  localparam logic [7:0] Handler[5] = '{8'h32, 8'h09, 8'h01, 8'h00, 8'h02};

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   fetch_en = 1'b0;
  logic   irq_valid = 1'b0;
  logic   irq_ack;
  logic   core_idle;
  trace_t trace;

  always #5 clk = ~clk;

  ifetch_req_t itcm_req;
  logic itcm_gnt;
  ifetch_rsp_t itcm_rsp;
  ifetch_req_t icache_req;
  ifetch_rsp_t icache_rsp;
  dm_read_t rd_b, rd_c, rd_d;
  logic ac1_valid, ac1_advance, ac2_advance, r_advance, dm_flush, ac1_hold, w_hold;
  dm_rdata_t rdata_b, rdata_c, rdata_d;
  dm_write_t wr_e, wr_f;
  mmr_req_t mmr_req;
  mmr_rsp_t mmr_rsp;
  logic scrub_en;
  logic itcm_ready, dmem_ready;
  tcm_rsp_t itcm_ext_rsp, dmem_ext_rsp;
  err_event_t itcm_err, dmem_err;

  always_ff @(posedge clk) begin
    icache_rsp.valid <= icache_req.valid;
    icache_rsp.data  <= '0;
    icache_rsp.err   <= FetchAccess;
  end

  hii_core #(
      .ITCM_WORDS(ItcmWords),
      .DTCM_WORDS(DtcmWords)
  ) u_core (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .fetch_en_i      (fetch_en),
      .boot_addr_i     (24'h000000),
      .itcm_req_o      (itcm_req),
      .itcm_gnt_i      (itcm_gnt),
      .itcm_rsp_i      (itcm_rsp),
      .icache_req_o    (icache_req),
      .icache_gnt_i    (1'b1),
      .icache_rsp_i    (icache_rsp),
      .dm_rd_b_o       (rd_b),
      .dm_rd_c_o       (rd_c),
      .dm_rd_d_o       (rd_d),
      .dm_ac1_valid_o  (ac1_valid),
      .dm_ac1_advance_o(ac1_advance),
      .dm_ac2_advance_o(ac2_advance),
      .dm_r_advance_o  (r_advance),
      .dm_flush_o      (dm_flush),
      .dm_ac1_hold_i   (ac1_hold),
      .dm_rdata_b_i    (rdata_b),
      .dm_rdata_c_i    (rdata_c),
      .dm_rdata_d_i    (rdata_d),
      .dm_wr_e_o       (wr_e),
      .dm_wr_f_o       (wr_f),
      .dm_w_hold_i     (w_hold),
      .mmr_req_o       (mmr_req),
      .mmr_rsp_i       (mmr_rsp),
      .irq_valid_i     (irq_valid),
      .irq_slot_i      (8'(IrqSlot)),
      .irq_level_i     (3'd1),
      .irq_ack_o       (irq_ack),
      .core_idle_o     (core_idle),
      .trace_o         (trace)
  );

  hii_itcm #(
      .ITCM_WORDS(ItcmWords)
  ) u_itcm (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .fetch_req_i(itcm_req),
      .fetch_gnt_o(itcm_gnt),
      .fetch_rsp_o(itcm_rsp),
      .ext_req_i  ('0),
      .ext_ready_o(itcm_ready),
      .ext_rsp_o  (itcm_ext_rsp),
      .scrub_en_i (scrub_en),
      .err_event_o(itcm_err)
  );

  hii_dmem #(
      .DTCM_WORDS(DtcmWords),
      .BANKS     (Banks)
  ) u_dmem (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rd_b_i         (rd_b),
      .rd_c_i         (rd_c),
      .rd_d_i         (rd_d),
      .ac1_valid_i    (ac1_valid),
      .ac1_advance_i  (ac1_advance),
      .ac1_hold_o     (ac1_hold),
      .ac2_advance_i  (ac2_advance),
      .r_advance_i    (r_advance),
      .flush_i        (dm_flush),
      .rdata_b_o      (rdata_b),
      .rdata_c_o      (rdata_c),
      .rdata_d_o      (rdata_d),
      .wr_e_i         (wr_e),
      .wr_f_i         (wr_f),
      .w_hold_o       (w_hold),
      .ext_req_i      ('0),
      .ext_ready_o    (dmem_ready),
      .ext_rsp_o      (dmem_ext_rsp),
      .mmr_req_i      (mmr_req),
      .mmr_rsp_o      (mmr_rsp),
      .itcm_scrub_en_o(scrub_en),
      .err_event_o    (dmem_err)
  );

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  function automatic bit has_reg(input trace_t tr, input reg_idx_e idx, input acc_t value);
    for (int i = 0; i < TraceRegWrites; i++) begin
      if (tr.regs[i].valid && tr.regs[i].idx == idx && tr.regs[i].value == value) return 1;
    end
    return 0;
  endfunction

  function automatic bit has_mem(input trace_t tr, input daddr_t addr, input word_t data);
    for (int i = 0; i < TraceMemWrites; i++) begin
      if (tr.mems[i].valid && tr.mems[i].addr == addr && tr.mems[i].data == data) return 1;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  // Level request held until its entry commits
  logic [38:0] code_word;
  logic [31:0] data_word;

  hii_secded_enc #(
      .DATA_WIDTH(32)
  ) u_enc (
      .data_i(data_word),
      .code_o(code_word)
  );

  task automatic load_word(input int unsigned addr, input logic [31:0] value);
    data_word = value;
    #1ps;
    u_itcm.u_sram.poke(13'(addr), code_word);
  endtask

  trace_t records[$];
  int unsigned cycle = 0;
  int unsigned entries = 0;
  int unsigned acks = 0;
  int unsigned faults = 0;
  int unsigned index = 0;
  int unsigned parity_record = 0;

  int unsigned raise_cycle[$];
  int unsigned handler_cycle[$];

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (trace.valid) records.push_back(trace);
      if (trace.valid && !trace.entry && trace.pc == HandlerPc) handler_cycle.push_back(cycle);
      if (irq_ack) acks++;
    end
  end

  task automatic raise_irq();
    int unsigned seen;
    seen = acks;
    @(negedge clk);
    irq_valid = 1'b1;
    raise_cycle.push_back(cycle + 1);
    while (acks == seen && cycle < CycleLimit) @(negedge clk);
    irq_valid = 1'b0;
  endtask

  // An entry, the handler packet, reti and the packet it returns to. A return
  // address of zero accepts either packet of the loop.
  task automatic check_entry(input int unsigned index, input pc_t expected_return);
    trace_t entry;
    pc_t return_pc;
    entry = records[index];
    return_pc = '0;
    foreach (entry.regs[i]) begin
      if (entry.regs[i].valid && entry.regs[i].idx == RegReta) return_pc = 24'(entry.regs[i].value);
    end
    check(entry.pc == HandlerPc && entry.len == 4'd0 && !entry.user, "entry record");
    check(
        expected_return != '0 ? return_pc == expected_return :
          return_pc == LoopPc || return_pc == BranchPc,
        "entry return address");
    check(has_reg(entry, RegSsp, 40'h7dfc) && has_reg(entry, RegSt1, 40'h4000), "entry ssp, st1");
    check(has_mem(entry, 16'h7dfc, 16'h0000) && has_mem(entry, 16'h7dfd, 16'h0000) && has_mem(
          entry, 16'h7dfe, 16'h0000) && has_mem(entry, 16'h7dff, 16'h0000), "entry frame");
    if (index + 3 < records.size()) begin
      check(records[index+1].pc == HandlerPc && records[index+1].regs[0].idx == RegT1,
            "handler packet");
      check(records[index+2].pc == HandlerPc + 4 && has_reg(records[index+2], RegSsp, 40'h7e00
            ) && has_reg(records[index+2], RegSt1, 40'h0000), "reti");
      check(records[index+3].pc == return_pc, "resumed at the return address");
    end else begin
      check(1'b0, "handler ran");
    end
  endtask

  initial begin
    logic [31:0] word;
    logic [ 7:0] image[int unsigned];

    // The design starts from random state, so its assertions wait for the reset
    $assertoff;
    foreach (Code[i]) image[i] = Code[i];
    foreach (Handler[i]) image[int'(HandlerPc)+i] = Handler[i];
    foreach (ParityHandler[i]) image[int'(ParityPc)+i] = ParityHandler[i];
    data_word = '0;
    #1ps;
    u_itcm.u_sram.fill(code_word);
    foreach (image[a]) begin
      word = '0;
      for (int b = 0; b < 4; b++) begin
        if (image.exists((a & ~3) + b)) word[8*b+:8] = image[(a&~3)+b];
      end
      load_word(a >> 2, word);
    end

    repeat (4) @(negedge clk);
    $asserton;
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    fetch_en = 1'b1;

    // idle until the first interrupt, then a second one while the loop runs
    while (!core_idle && cycle < CycleLimit) @(negedge clk);
    @(negedge clk);
    check(core_idle && records.size() == 5, "idle drains and stops");
    repeat (20) @(negedge clk);
    check(records.size() == 5, "nothing retires while idle");
    raise_irq();
    wait (records.size() >= 40 || cycle >= CycleLimit);
    raise_irq();
    wait (records.size() >= 60 || cycle >= CycleLimit);

    // an upset in the parity of the speculative st1 faults the next packet
    parity_record = records.size();
    u_core.u_pfu.flip_parity(RegSt1, 1'b0);
    repeat (60) @(negedge clk);

    // STRAIGHT LINE
    check(records.size() > 40, "packets retired");
    check(records[0].pc == 24'h000000 && has_reg(records[0], RegSsp, 40'h7e00), "ld ssp");
    check(records[1].pc == 24'h000004 && has_reg(records[1], RegVbr, 40'h0100), "ld vbr");
    check(records[2].pc == 24'h000008 && has_reg(records[2], RegSp, 40'h7f00), "ld sp");
    check(records[3].pc == 24'h00000c && has_reg(records[3], RegSt1, 40'h0000), "ei");
    check(records[4].pc == 24'h00000d && records[4].len == 4'd1, "idle");

    // ENTRIES
    entries = 0;
    foreach (records[i]) begin
      if (records[i].entry && records[i].pc == HandlerPc) begin
        entries++;
        check_entry(i, entries == 1 ? LoopPc : 24'h000000);
      end
    end
    check(entries == 2, $sformatf("two entries, seen %0d", entries));

    // The handler's first packet is traced seven cycles after it was in D. The
    // request here comes after synchronization and priority, so the line-to-D
    // budget of 14 cycles leaves 10 from the request.
    foreach (handler_cycle[i]) begin
      if (i < raise_cycle.size()) begin
        $display("interrupt %0d: request to handler packet in D in %0d cycles", i,
                 handler_cycle[i] - raise_cycle[i] - 7);
        check(handler_cycle[i] - raise_cycle[i] - 7 <= 10, "interrupt latency");
      end
    end
    check(acks == 2, $sformatf("two acknowledges, seen %0d", acks));
    check(records[5].entry, "wake-up enters at once");
    check(records[8].pc == LoopPc && has_reg(records[8], RegT0, 40'h0001), "continues after idle");
    check(records[9].pc == BranchPc && records[10].pc == LoopPc && has_reg(
          records[10], RegT0, 40'h0002), "loop");

    // REGISTER PARITY
    faults = 0;
    foreach (records[i]) begin
      if (records[i].fault != FaultNone) begin
        faults++;
        index = i;
      end
    end
    check(faults == 1 && index >= parity_record, $sformatf("one parity fault, seen %0d", faults));
    if (faults == 1 && index + 4 < records.size()) begin
      check(records[index].fault == FaultParity && !(|records[index].regs), "faulting packet");
      check(records[index+1].entry && records[index+1].pc == ParityPc && has_reg(
            records[index+1], RegReta, 40'(records[index].pc)), "parity entry");
      check(records[index+2].pc == ParityPc && has_reg(records[index+2], RegT2, 40'h0001),
            "parity handler");
      check(records[index+4].pc == records[index].pc && records[index+4].fault == FaultNone,
            "faulting packet runs again");
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(CycleLimit * 20);
    $display("FAIL time limit");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
