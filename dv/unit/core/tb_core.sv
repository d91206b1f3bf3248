// Bring-up bench of hii_core with its memories: straight-line code, idle, interrupt and NMI
// entries, register parity faults and their error events.
`timescale 1ns / 1ps

module tb_core #(
    parameter bit CLUSTER = 1'b0
);

  import hii_pkg::*;
  import hii_core_pkg::*;

  localparam int unsigned ItcmWords = 8192;
  localparam int unsigned DtcmWords = 32768;
  localparam int unsigned Banks = 16;
  localparam int unsigned IrqSlot = 16;
  localparam pc_t VectorBase = 24'h000100;
  localparam pc_t HandlerPc = VectorBase + 24'(8 * IrqSlot);
  localparam int unsigned CycleLimit = 2000;
  localparam int unsigned Phase2Limit = 6000;
  localparam int unsigned Phase3Limit = 400;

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

  // Second program, as the assembler gives it. Each section writes its number
  // to trn0, waits in a repeated nop while the bench upsets a register, then
  // runs the packet that reads it. Vectors are at 0x1400.
  //   001000              ld #0x7e00, ssp
  //   001004              ld #0x1400, vbr
  //   001008              ld #0x7f00, sp
  //   00100c              ld #3, t0
  //   001010              ld #0x0200, r2
  //   001014              ld #0x0300, r3
  //   001018              ld #1, a0
  //   00101c              ld #0x0020, a2
  //   001020              ld #0x0010, bk3
  //   001024              ld #5, brc0
  //   001028              ld #1, st0
  //   00102c              ld #0, r6
  //   001030              st #0x1111, *(#0x0200)
  //   001036              st #0x3333, *(#0x0300)
  //   00103c  s1:         ld #1, trn0
  //   001040              rpt #31
  //   001042              nop
  //   001043              ld *r2+t0, t1
  //   001046  s2:         ld #2, trn0
  //   00104a              rpt #31
  //   00104c              nop
  //   00104d              ld *r3+, t1
  //   001050  s3:         ld #3, trn0
  //   001054              rpt #31
  //   001056              nop
  //   001057              ld *(#0x8000), t1
  //   00105c  s4:         ld #4, trn0
  //   001060              rpt #31
  //   001062              nop
  //   001063  s4_bcc:     bcc.nz a0, s5
  //   001067              ld #0xbad, t3
  //   00106b  s5:         ld #5, trn0
  //   00106f              rpt #31
  //   001071              nop
  //   001072  s5_bcc:     bcc tc1, s6
  //   001076              ld #0xbad, t3
  //   00107a  s6:         ld #6, trn0
  //   00107e              rpt #31
  //   001080              nop
  //   001081              mov a2, t1
  //   001084  s7:         ld #7, trn0
  //   001088              rpt #31
  //   00108a              nop
  //   00108b              mov bk3, t1
  //   00108e  s8:         ld #8, trn0
  //   001092              rpt #31
  //   001094              nop
  //   001095              mov vbr, t1
  //   001098  s9:         ld #9, trn0
  //   00109c              rpt #31
  //   00109e              nop
  //   00109f              mov brc0, t1
  //   0010a2  s10:        ld #1, t3
  //   0010a6              ld #10, trn0
  //   0010aa              rpt #31
  //   0010ac              nop
  //   0010ad  s10_trap:   trap
  //   0010ae              ld #0xbad, t3
  //   0010b2  after_reta: ld #0, t3
  //   0010b6              ld #11, trn0
  //   0010ba              rpt #31
  //   0010bc              nop
  //   0010bd  s11_trap:   trap
  //   0010be              ld #0xbad, t3
  //   0010c2  after_ssp:  ld #20, trn0
  //   0010c6  n1_spin:    bcc.z r6, n1_spin
  //   0010ca              ld #0, r6
  //   0010ce              ei
  //   0010cf              ld #21, trn0
  //   0010d3  n2_spin:    bcc.z r6, n2_spin
  //   0010d7              ld #0, r6
  //   0010db              ld #22, trn0
  //   0010df              rpt #15
  //   0010e1              nop
  //   0010e2  n4_trap:    trap
  //   0010e3  n4_spin:    bcc.z r6, n4_spin
  //   0010e7              ld #23, trn0
  //   0010eb  halt:       b halt
  //   0010ee  fallback:   bcc.nz t3, after_reta
  //   0010f2              b after_ssp
  //   001408              add #1, r6           (slot 1, error NMI)
  //   00140c              reti
  //   001450              add #1, r5           (slot 10, register parity)
  //   001454              reti
  //   001458              reti                 (slot 11, trap)
  //   001470              ld #0x7e00, ssp      (slot 14, entry fault)
  //   001474              b fallback
  //   001480              add #1, r4           (slot 16, interrupt line 0)
  //   001484              reti
  localparam string Phase2Image[21] = '{
      "@001000 30 12 00 7e 30 29 00 14 30 11 00 7f 30 04 03 00",
      "@001010 30 0a 00 02 30 0b 00 03 30 00 01 00 30 02 20 00",
      "@001020 30 23 10 00 30 1a 05 00 30 15 01 00 30 0e 00 00",
      "@001030 51 b0 00 02 11 11 51 b0 00 03 33 33 30 13 01 00",
      "@001040 0f 1f 00 10 05 34 30 13 02 00 0f 1f 00 10 05 16",
      "@001050 30 13 03 00 0f 1f 00 40 05 b0 00 80 30 13 04 00",
      "@001060 0f 1f 00 34 01 08 00 30 07 ad 0b 30 13 05 00 0f",
      "@001070 1f 00 34 80 08 00 30 07 ad 0b 30 13 06 00 0f 1f",
      "@001080 00 1c 02 05 30 13 07 00 0f 1f 00 1c 23 05 30 13",
      "@001090 08 00 0f 1f 00 1c 29 05 30 13 09 00 0f 1f 00 1c",
      "@0010a0 1a 05 30 07 01 00 30 13 0a 00 0f 1f 00 04 30 07",
      "@0010b0 ad 0b 30 07 00 00 30 13 0b 00 0f 1f 00 04 30 07",
      "@0010c0 ad 0b 30 13 14 00 34 70 00 00 30 0e 00 00 06 30",
      "@0010d0 13 15 00 34 70 00 00 30 0e 00 00 30 13 16 00 0f",
      "@0010e0 0f 00 04 34 70 00 00 30 13 17 00 20 00 00 34 39",
      "@0010f0 c4 ff 20 d0 ff",
      "@001408 32 06 01 00 02",
      "@001450 32 05 01 00 02",
      "@001458 02",
      "@001470 30 12 00 7e 20 7a fc",
      "@001480 32 04 01 00 02"
  };
  localparam pc_t Phase2Boot = 24'h001000;
  localparam pc_t Vectors2 = 24'h001400;
  localparam pc_t NmiPc = Vectors2 + 24'(8 * FaultNmi);
  localparam pc_t Parity2Pc = Vectors2 + 24'(8 * FaultParity);
  localparam pc_t TrapPc = Vectors2 + 24'(8 * FaultTrap);
  localparam pc_t FallbackPc = Vectors2 + 24'(8 * FaultEntry);
  localparam pc_t Line2Pc = Vectors2 + 24'(8 * IrqSlot);
  localparam pc_t N4TrapPc = 24'h0010e2;
  localparam pc_t Halt2Pc = 24'h0010eb;

  // Third program, as the assembler gives it. The bench upsets the parity of the committed
  // reta before the first packet. The 32-bit window store replaces reta whole, so the window
  // read finds good parity and nothing faults. Vectors stay at 0x1400.
  //   001800         ld #0x7e00, ssp
  //   001804         ld #0x1400, vbr
  //   001808         ldl #0x012345, a0
  //   00180e         stl a0, *(#0x8030)
  //   001813         nop
  //   001814         nop
  //   001815         nop
  //   001816         ld *(#0x8030), t2
  //   00181b  halt3: b halt3
  localparam string Phase3Image[2] = '{
      "@001800 30 12 00 7e 30 29 00 14 50 00 45 23 01 00 44 00",
      "@001810 b0 30 80 00 00 00 40 06 b0 30 80 20 00 00"
  };
  localparam pc_t Phase3Boot = 24'h001800;
  localparam pc_t ReadReta3Pc = 24'h001816;
  localparam pc_t Halt3Pc = 24'h00181b;

  // Fourth program, cluster build only. The external store's response takes the bench's
  // XmemBusy cycles, and the semaphore read waits in AC1 until then. The mpy reads a t0 whose
  // parity the bench upsets, so its register read is cancelled at W; the handler rewrites t0
  // and the mpy runs again and commits.
  //   001c00         ld #0x7e00, ssp
  //   001c04         ld #0x1400, vbr
  //   001c08         st #1, *(#0xc000)
  //   001c0e         ld *(#0x8338), t2
  //   001c13         st t2, *(#0x8333)
  //   001c18         mpy *(#0x8338), t0, a1
  //   001c1d  halt4: b halt4
  //   001450         ld #0, t0            (slot 10, register parity)
  //   001454         reti
  localparam string Phase4Image[3] = '{
      "@001450 30 04 00 00 02",
      "@001c00 30 12 00 7e 30 29 00 14 51 b0 00 c0 01 00 40 06",
      "@001c10 b0 38 83 41 06 b0 33 83 47 02 b0 38 83 20 00 00"
  };
  localparam pc_t Phase4Boot = 24'h001c00;
  localparam pc_t SemRead4Pc = 24'h001c0e;
  localparam pc_t Bell4Pc = 24'h001c13;
  localparam pc_t Mpy4Pc = 24'h001c18;
  localparam pc_t Halt4Pc = 24'h001c1d;
  localparam int unsigned XmemBusy = 25;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   fetch_en = 1'b0;
  logic   irq_valid = 1'b0;
  logic   irq_nmi = 1'b0;
  logic   [7:0] irq_slot = 8'(IrqSlot);
  logic   [2:0] irq_level = 3'd1;
  pc_t    boot_addr = 24'h000000;
  logic   irq_ack;
  logic   nmi_ack;
  irq_offer_t irq_offer;
  irq_answer_t irq_answer;

  assign irq_offer = '{valid: irq_valid, nmi: irq_nmi, slot: irq_slot, level: irq_level};
  assign irq_ack = irq_answer.ack && !irq_answer.nmi;
  assign nmi_ack = irq_answer.ack && irq_answer.nmi;
  err_event_t err_event;
  logic   core_idle;
  trace_t trace;

  always #5 clk = ~clk;

  ifetch_req_t itcm_req;
  logic itcm_gnt;
  ifetch_rsp_t itcm_rsp;
  ifetch_req_t icache_req;
  ifetch_rsp_t icache_rsp;
  dm_read_t rd_b, rd_c, rd_d;
  logic ac1_valid, ac1_advance, ac2_advance, r_advance, dm_flush, ac1_hold, w_hold, w_force;
  dm_rdata_t rdata_b, rdata_c, rdata_d;
  dm_write_t wr_e, wr_f;
  dm_banks_t banks;
  mmr_req_t mmr_req;
  mmr_rsp_t mmr_rsp;
  logic mmr_commit, mmr_cancel;
  hii_core_pkg::xst_pair_t xst_req;
  logic xmem_idle = 1'b1;
  logic scrub_en;
  logic itcm_ready, dmem_ready;
  tcm_rsp_t itcm_ext_rsp, dmem_ext_rsp;
  err_event_t itcm_err, dmem_err;
  ifetch_req_t itcm_fault;
  logic itcm_fault_ack;

  always_ff @(posedge clk) begin
    icache_rsp.valid <= icache_req.valid;
    icache_rsp.data  <= '0;
    icache_rsp.err   <= FetchAccess;
  end

  hii_core #(
      .ITCM_WORDS(ItcmWords),
      .DTCM_WORDS(DtcmWords),
      .CLUSTER   (CLUSTER)
  ) u_core (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .fetch_en_i      (fetch_en),
      .boot_addr_i     (boot_addr),
      .itcm_req_o      (itcm_req),
      .itcm_gnt_i      (itcm_gnt),
      .itcm_rsp_i      (itcm_rsp),
      .itcm_ext_i     (1'b0),
      .icache_req_o    (icache_req),
      .icache_user_o   (),
      .icache_inval_o  (),
      .icache_gnt_i    (1'b1),
      .icache_rsp_i    (icache_rsp),
      .icache_cancel_o (),
      .icache_wait_i   (1'b0),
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
      .dm_banks_o      (banks),
      .dm_w_hold_i     (w_hold),
      .dm_w_force_i    (w_force),
      .mmr_req_o       (mmr_req),
      .mmr_rsp_i       (mmr_rsp),
      .mmr_commit_o    (mmr_commit),
      .mmr_cancel_o    (mmr_cancel),
      .xld_req_o       (),
      .xld_rsp_i       ('0),
      .xld_keep_o      (),
      .xld_keep_level_o(),
      .xld_commit_o    (),
      .xst_req_o       (xst_req),
      .xst_free_i      (hii_core_pkg::xst_free_t'(WriteBufferEntries)),
      .xmem_idle_i     (xmem_idle),
      .mpu_cfg_i       ('0),
      .mpu_region_bad_i('0),
      .xpage_bad_i     (1'b0),
      .irq_offer_i     (irq_offer),
      .irq_answer_o    (irq_answer),
      .irq_wake_i      (irq_valid),
      .core_idle_o     (core_idle),
      .run_req_i       ('0),
      .run_rsp_o       (),
      .reg_req_i       ('0),
      .reg_rsp_o       (),
      .bp_i            ('0),
      .wp_i            ('0),
      .halt_on_reset_i (1'b0),
      .halted_o        (),
      .d_hold_o        (),
      .err_event_o     (err_event),
      .itcm_fault_o    (itcm_fault),
      .itcm_fault_ack_i(itcm_fault_ack),
      .trace_o         (trace)
  );

  hii_itcm #(
      .ITCM_WORDS(ItcmWords)
  ) u_itcm (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ram_rst_ni (rst_n),
      .fetch_req_i(itcm_req),
      .fetch_gnt_o(itcm_gnt),
      .fetch_rsp_o(itcm_rsp),
      .ext_req_i  ('0),
      .ext_keep_i (1'b0),
      .ext_ready_o(itcm_ready),
      .ext_rsp_o  (itcm_ext_rsp),
      .scrub_en_i (scrub_en),
      .fault_req_i(itcm_fault),
      .fault_ack_o(itcm_fault_ack),
      .err_event_o(itcm_err)
  );

  hii_pkg::err_event_t unused_scrub_cfg_event;

  hii_dmem #(
      .DTCM_WORDS(DtcmWords),
      .BANKS     (Banks)
  ) u_dmem (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ram_rst_ni     (rst_n),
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
      .w_force_o      (w_force),
      .banks_i        (banks),
      .ext_req_i      ('0),
      .ext_keep_i     (1'b0),
      .ext_ready_o    (dmem_ready),
      .ext_rsp_o      (dmem_ext_rsp),
      .mmr_req_i      (mmr_req),
      .mmr_rsp_o      (mmr_rsp),
      .itcm_scrub_en_o(scrub_en),
      .err_event_o    (dmem_err),
      .cfg_event_o    (unused_scrub_cfg_event)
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
  err_event_t events[$];
  int unsigned nmi_acks = 0;
  int unsigned nmi_dispatches = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (trace.valid) records.push_back(trace);
      if (trace.valid && !trace.entry && trace.pc == HandlerPc) handler_cycle.push_back(cycle);
      if (irq_ack) acks++;
      if (nmi_ack) nmi_acks++;
      if (err_event.valid) events.push_back(err_event);
      if (u_core.d_dispatch && u_core.d_side.entry == EntryIrq && u_core.d_side.nmi) nmi_dispatches++;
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

  // ---------------------------------------------------------------------------
  // SECOND PROGRAM: PARITY EVENTS AND THE ERROR NMI
  // ---------------------------------------------------------------------------
  typedef struct {
    pc_t         reader;  // packet that reads the upset register
    array_e      array;
    reg_idx_e    idx;
    logic [23:0] addr;    // event address, the entry's vector for a failed frame push
  } parity_case_t;

  parity_case_t cases[11] = '{
      '{24'h001043, ArrRegDu, RegT0, 24'h001043},
      '{24'h00104d, ArrRegAgu, RegR3, 24'h00104d},
      '{24'h001057, ArrRegDu, RegA0, 24'h001057},
      '{24'h001063, ArrRegDu, RegA0, 24'h001063},
      '{24'h001072, ArrRegPfu, RegSt0, 24'h001072},
      '{24'h001081, ArrRegDu, RegA2, 24'h001081},
      '{24'h00108b, ArrRegAgu, RegBk3, 24'h00108b},
      '{24'h001095, ArrRegPfu, RegVbr, 24'h001095},
      '{24'h00109f, ArrRegPfu, RegBrc0, 24'h00109f},
      '{24'h0010ad, ArrRegPfu, RegReta, TrapPc},
      '{24'h0010bd, ArrRegAgu, RegSsp, TrapPc}
  };

  function automatic bit marker(input trace_t tr, input int unsigned number);
    return tr.valid && has_reg(tr, RegTrn0, 40'(number));
  endfunction

  task automatic wait_marker(input int unsigned number);
    while (!marker(trace, number) && cycle < CycleLimit + Phase2Limit) @(negedge clk);
    check(marker(trace, number), $sformatf("section %0d reached", number));
  endtask

  task automatic wait_fault(input pc_t pc);
    while (!(trace.valid && trace.pc == pc && trace.fault == FaultParity) &&
           cycle < CycleLimit + Phase2Limit) begin
      @(negedge clk);
    end
  endtask

  // Upset of the stored parity of one register file entry, or its repair
  task automatic flip(input int unsigned section);
    unique case (section)
      1: u_core.u_du.u_regs.t_par_q[0] = ~u_core.u_du.u_regs.t_par_q[0];
      2: u_core.u_agu.spec_par_q[3] = ~u_core.u_agu.spec_par_q[3];
      3, 4: u_core.u_du.u_regs.acc_par_q[0] = ~u_core.u_du.u_regs.acc_par_q[0];
      5: u_core.u_du.u_regs.st0_par_q[0] = ~u_core.u_du.u_regs.st0_par_q[0];
      6: u_core.u_du.u_regs.acc_par_q[2] = ~u_core.u_du.u_regs.acc_par_q[2];
      7: u_core.u_regs.bk_par_q[3] = ~u_core.u_regs.bk_par_q[3];
      8: u_core.u_pfu.vbr_par_q[0] = ~u_core.u_pfu.vbr_par_q[0];
      9: u_core.u_pfu.com_par_q[0][4] = ~u_core.u_pfu.com_par_q[0][4];
      10: u_core.u_pfu.com_par_q[0][1] = ~u_core.u_pfu.com_par_q[0][1];
      11: u_core.u_agu.com_par_q[10] = ~u_core.u_agu.com_par_q[10];
      default: ;
    endcase
  endtask

  // While an upset is in place, no memory read or branch resolution comes from
  // the packet that read the register
  int unsigned broken = 0;
  int unsigned ac1_reads_from_faulted = 0;
  int unsigned resolved_from_faulted = 0;
  int unsigned line_dispatch_in_nmi = 0;
  int unsigned nmi_behind_line = 0;

  always @(posedge clk) begin
    if (rst_n && broken != 0) begin
      if (u_core.pkt_q[StAc1].valid && u_core.pkt_q[StAc1].pc == cases[broken-1].reader &&
          (rd_b.valid || rd_c.valid || rd_d.valid || mmr_req.valid && !mmr_req.write)) begin
        ac1_reads_from_faulted++;
      end
      if (u_core.pkt_q[StR].valid && u_core.pkt_q[StR].pc == cases[broken-1].reader &&
          (u_core.r_mispredict || u_core.u_pfu.u_resolve.r_resolve)) begin
        resolved_from_faulted++;
      end
    end
    if (rst_n && u_core.d_dispatch && u_core.d_side.entry == EntryIrq && u_core.d_side.nmi &&
        u_core.u_pfu.irq_in_flight) begin
      nmi_behind_line++;
    end
  end

  task automatic offer(input logic nmi);
    irq_valid = 1'b1;
    irq_nmi = nmi;
    irq_slot = nmi ? 8'(FaultNmi) : 8'(IrqSlot);
    irq_level = nmi ? 3'd7 : 3'd1;
  endtask

  task automatic offer_nmi_until_ack();
    int unsigned seen;
    seen = nmi_acks;
    offer(1'b1);
    while (nmi_acks == seen && cycle < CycleLimit + Phase2Limit) @(negedge clk);
    irq_valid = 1'b0;
    irq_nmi = 1'b0;
  endtask

  // THIRD PROGRAM: AN UPSET REPLACED BY A WINDOW STORE
  // EXTERNAL STORE RESPONSE AND REGISTER READ OUTCOMES
  // In the fourth program each posted store keeps the external data unit busy for XmemBusy
  // cycles. The bench notes every register read, its commit or cancel, and how long a
  // cluster access waited in AC1 while the unit was busy.
  int unsigned busy_left = 0;
  int unsigned store_cycle = 0;
  int unsigned sem_read_cycle = 0;
  int unsigned ac1_busy_cycles = 0;
  int unsigned read_commits = 0;
  int unsigned read_cancels = 0;
  int unsigned mpy_reads = 0;
  int unsigned bell_writes = 0;
  bit cancel_at_fault = 1'b1;

  always @(posedge clk) begin
    if (rst_n && CLUSTER) begin
      if (xst_req[0].valid || xst_req[1].valid) begin
        busy_left <= XmemBusy;
        xmem_idle <= 1'b0;
        store_cycle <= cycle;
      end else if (busy_left > 1) begin
        busy_left <= busy_left - 1;
      end else begin
        busy_left <= 0;
        xmem_idle <= 1'b1;
      end
      if (u_core.pkt_q[StAc1].valid && u_core.pkt_q[StAc1].pc inside {SemRead4Pc, Bell4Pc} &&
          !xmem_idle) begin
        ac1_busy_cycles++;
        check(!mmr_req.valid, "register access made while the store was outstanding");
      end
      if (mmr_req.valid && !mmr_req.write && mmr_req.addr == 16'h8338) begin
        if (u_core.pkt_q[StAc1].pc == SemRead4Pc) sem_read_cycle = cycle;
        if (u_core.pkt_q[StAc1].pc == Mpy4Pc) mpy_reads++;
        check(xmem_idle, "semaphore read before the store's response");
      end
      if (mmr_req.valid && mmr_req.write && mmr_req.addr == 16'h8333) bell_writes++;
      if (mmr_commit) read_commits++;
      if (mmr_cancel) begin
        read_cancels++;
        cancel_at_fault &= u_core.pkt_q[StW].valid && u_core.pkt_q[StW].pc == Mpy4Pc &&
            u_core.w_fault == FaultParity;
      end
    end
  end

  task automatic run_phase4();
    logic [23:0] addr;
    logic [31:0] words[int unsigned];
    string line;
    int unsigned first;
    int unsigned limit;

    @(negedge clk);
    rst_n = 1'b0;
    fetch_en = 1'b0;
    foreach (Phase4Image[i]) begin
      line = Phase4Image[i];
      void'($sscanf(line.substr(1, 6), "%h", addr));
      for (int b = 0; 8 + 3 * b < line.len(); b++) begin
        int unsigned at;
        at = int'(addr) + b;
        if (!words.exists(at >> 2)) words[at>>2] = '0;
        words[at>>2][8*(at%4)+:8] = 8'(line.substr(8 + 3 * b, 9 + 3 * b).atohex());
      end
    end
    foreach (words[w]) load_word(w, words[w]);
    boot_addr = Phase4Boot;
    first = records.size();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    u_core.u_du.u_regs.t_par_q[0] = ~u_core.u_du.u_regs.t_par_q[0];
    @(negedge clk);
    fetch_en = 1'b1;
    limit = cycle + Phase3Limit;
    while (!(records.size() > first && records[records.size()-1].pc == Halt4Pc) &&
           cycle < limit) begin
      @(negedge clk);
    end

    $display("cluster access: store at cycle %0d, semaphore read at %0d, %0d cycles in AC1",
             store_cycle, sem_read_cycle, ac1_busy_cycles);
    check(records.size() > first && records[records.size()-1].pc == Halt4Pc,
          "fourth program ends at halt");
    check(sem_read_cycle >= store_cycle + XmemBusy, "semaphore read did not wait for the store");
    check(ac1_busy_cycles >= XmemBusy - 6, $sformatf(
          "cluster access waited %0d cycles in AC1", ac1_busy_cycles));
    check(bell_writes == 1, $sformatf("one doorbell write, seen %0d", bell_writes));
    check(mpy_reads == 2, $sformatf("mpy read the window twice, seen %0d", mpy_reads));
    check(read_commits == 2 && read_cancels == 1, $sformatf(
          "read outcomes: %0d commits, %0d cancels", read_commits, read_cancels));
    check(cancel_at_fault, "cancel outside the mpy's fault at W");
  endtask

  task automatic run_phase3();
    logic [23:0] addr;
    logic [31:0] words[int unsigned];
    string line;
    int unsigned first;
    int unsigned faults;
    bit read_back;
    int unsigned limit;

    @(negedge clk);
    rst_n = 1'b0;
    fetch_en = 1'b0;
    foreach (Phase3Image[i]) begin
      line = Phase3Image[i];
      void'($sscanf(line.substr(1, 6), "%h", addr));
      for (int b = 0; 8 + 3 * b < line.len(); b++) begin
        int unsigned at;
        at = int'(addr) + b;
        if (!words.exists(at >> 2)) words[at>>2] = '0;
        words[at>>2][8*(at%4)+:8] = 8'(line.substr(8 + 3 * b, 9 + 3 * b).atohex());
      end
    end
    foreach (words[w]) load_word(w, words[w]);
    boot_addr = Phase3Boot;
    events.delete();
    first = records.size();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    u_core.u_pfu.com_par_q[0][1] = ~u_core.u_pfu.com_par_q[0][1];
    @(negedge clk);
    fetch_en = 1'b1;
    limit = cycle + Phase3Limit;
    while (!(records.size() > first && records[records.size()-1].pc == Halt3Pc) &&
           cycle < limit) begin
      @(negedge clk);
    end

    faults = 0;
    read_back = 1'b0;
    for (int i = first; i < records.size(); i++) begin
      if (records[i].fault != FaultNone || records[i].entry) faults++;
      if (records[i].pc == ReadReta3Pc && has_reg(records[i], RegT2, 40'h2345)) read_back = 1'b1;
    end
    check(records.size() > first && records[records.size()-1].pc == Halt3Pc,
          "third program ends at halt");
    check(faults == 0, $sformatf("reta replaced by the window store: %0d faults or entries", faults));
    check(read_back, "window read of the replaced reta");
    check(events.size() == 0, $sformatf("no parity event, seen %0d", events.size()));
    check(u_core.u_pfu.com_par_bad_o == '0, "committed reta takes fresh parity");
  endtask

  task automatic run_phase2();
    logic [23:0] addr;
    logic [31:0] words[int unsigned];
    string line;
    int unsigned first;
    int unsigned entries_before;
    int unsigned dispatches_before;
    int unsigned acks_before;
    int unsigned count;

    // reload the ITCM and restart from the second program
    @(negedge clk);
    rst_n = 1'b0;
    fetch_en = 1'b0;
    foreach (Phase2Image[i]) begin
      line = Phase2Image[i];
      void'($sscanf(line.substr(1, 6), "%h", addr));
      for (int b = 0; 8 + 3 * b < line.len(); b++) begin
        int unsigned at;
        at = int'(addr) + b;
        if (!words.exists(at >> 2)) words[at>>2] = '0;
        words[at>>2][8*(at%4)+:8] = 8'(line.substr(8 + 3 * b, 9 + 3 * b).atohex());
      end
    end
    foreach (words[w]) load_word(w, words[w]);
    boot_addr = Phase2Boot;
    events.delete();
    first = records.size();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    fetch_en = 1'b1;

    // PARITY SECTIONS
    for (int unsigned section = 1; section <= 11; section++) begin
      wait_marker(section);
      if (!marker(trace, section)) break;
      @(negedge clk);
      flip(section);
      broken = section;
      if (section == 8) begin
        // the entry after the fault reads vbr too, so vbr is repaired while the reader is in W
        while (!(u_core.pkt_q[StW].valid && u_core.pkt_q[StW].pc == cases[7].reader) &&
               cycle < CycleLimit + Phase2Limit) begin
          @(negedge clk);
        end
        flip(section);
        wait_fault(cases[section-1].reader);
        broken = 0;
      end else if (section <= 9) begin
        wait_fault(cases[section-1].reader);
        @(negedge clk);
        flip(section);
        // the restart copied the committed brc0 parity into the speculative copy
        if (section == 9) u_core.u_pfu.spec_par_q[0][4] = ~u_core.u_pfu.spec_par_q[0][4];
        broken = 0;
      end else begin
        while (!(trace.valid && trace.entry && trace.pc == FallbackPc) &&
               cycle < CycleLimit + Phase2Limit) begin
          @(negedge clk);
        end
        broken = 0;
      end
    end

    // N1: the line waits while INTM is set, the NMI does not
    wait_marker(20);
    entries_before = 0;
    for (int i = first; i < records.size(); i++) entries_before += 32'(records[i].entry);
    dispatches_before = nmi_dispatches;
    acks_before = acks;
    offer(1'b0);
    repeat (40) @(negedge clk);
    count = 0;
    for (int i = first; i < records.size(); i++) count += 32'(records[i].entry);
    check(count == entries_before && acks == acks_before, "line not taken while INTM is set");
    offer_nmi_until_ack();
    check(nmi_dispatches == dispatches_before + 1, "NMI taken once with INTM set");

    // N2: an NMI is injected behind a line's entry in flight
    wait_marker(21);
    dispatches_before = nmi_dispatches;
    acks_before = acks;
    offer(1'b0);
    while (!(u_core.d_dispatch && u_core.d_side.entry == EntryIrq) &&
           cycle < CycleLimit + Phase2Limit) begin
      @(posedge clk);
    end
    @(negedge clk);
    offer_nmi_until_ack();
    check(acks == acks_before + 1, "line acknowledged once");
    check(nmi_dispatches == dispatches_before + 1, "NMI behind the line taken once");
    check(nmi_behind_line == 1, "NMI injected while the line's entry was in flight");

    // N4: an NMI offered while an older trap is in AC2 waits for the trap, which writes reta,
    // and is taken once after it. An entry flushed by an older fault is a top-level case.
    wait_marker(22);
    dispatches_before = nmi_dispatches;
    while (!(u_core.pkt_q[StAc2].valid && u_core.pkt_q[StAc2].pc == N4TrapPc) &&
           cycle < CycleLimit + Phase2Limit) begin
      @(posedge clk);
    end
    @(negedge clk);
    offer_nmi_until_ack();
    check(nmi_dispatches == dispatches_before + 1, $sformatf(
          "NMI behind a trap taken once, %0d dispatches", nmi_dispatches - dispatches_before));
    wait_marker(23);
    repeat (10) @(negedge clk);

    check_phase2(first);
  endtask

  task automatic check_phase2(input int unsigned first);
    int unsigned slot_counts[32];
    int unsigned index;
    pc_t nmi_returns[$];
    trace_t tr;

    // events, one per parity case and in program order
    check(events.size() == 11, $sformatf("eleven parity events, seen %0d", events.size()));
    foreach (cases[i]) begin
      if (i < events.size()) begin
        check(events[i].valid && events[i].kind == ErrParity && events[i].array == cases[i].array &&
              events[i].syndrome == 7'(cases[i].idx) && events[i].addr == cases[i].addr &&
              events[i].bank == '0, $sformatf(
              "event %0d: array %0d syndrome %h addr %h, expected %0d %h %h", i + 1,
              events[i].array, events[i].syndrome, events[i].addr, cases[i].array, cases[i].idx,
              cases[i].addr));
      end
    end
    check(ac1_reads_from_faulted == 0, "no memory read from a packet with a failed check");
    check(resolved_from_faulted == 0, "no branch resolved from a failed condition operand");

    // trace: each reader faults once with slot 10 and then runs clean
    foreach (slot_counts[i]) slot_counts[i] = 0;
    for (int i = first; i < records.size(); i++) begin
      tr = records[i];
      if (tr.entry) begin
        index = (int'(tr.pc) - int'(Vectors2)) >> 3;
        if (index < 32) slot_counts[index]++;
        if (tr.pc == NmiPc) begin
          foreach (tr.regs[r]) begin
            if (tr.regs[r].valid && tr.regs[r].idx == RegReta) begin
              nmi_returns.push_back(24'(tr.regs[r].value));
            end
          end
        end
      end
      check(!has_reg(tr, RegT3, 40'h0bad), $sformatf("wrong path at %h", tr.pc));
    end
    for (int c = 0; c < 9; c++) begin
      int unsigned faulted;
      int unsigned clean;
      faulted = 0;
      clean = 0;
      for (int i = first; i < records.size(); i++) begin
        if (records[i].pc == cases[c].reader && !records[i].entry) begin
          if (records[i].fault == FaultParity) begin
            faulted++;
            check(!(|records[i].regs) && !(|records[i].mems), "faulting packet writes nothing");
            check(i + 1 < records.size() && records[i+1].entry && records[i+1].pc == Parity2Pc,
                  "slot 10 entry follows the fault");
          end else if (records[i].fault == FaultNone) begin
            clean++;
          end
        end
      end
      check(faulted == 1 && clean == 1, $sformatf(
            "section %0d: reader at %h faulted %0d and ran %0d times", c + 1, cases[c].reader,
            faulted, clean));
    end
    check(slot_counts[int'(FaultParity)] == 9, $sformatf("nine slot-10 entries, seen %0d",
                                                    slot_counts[int'(FaultParity)]));
    check(slot_counts[int'(FaultEntry)] == 2, $sformatf("two slot-14 entries, seen %0d",
                                                   slot_counts[int'(FaultEntry)]));
    check(slot_counts[int'(FaultNmi)] == 3, $sformatf("three NMI entries, seen %0d",
                                                 slot_counts[int'(FaultNmi)]));
    check(slot_counts[IrqSlot] == 1, $sformatf("one line entry, seen %0d", slot_counts[IrqSlot]));
    check(slot_counts[int'(FaultTrap)] == 1, $sformatf("one clean trap entry, seen %0d",
                                                  slot_counts[int'(FaultTrap)]));
    check(nmi_acks == 3, $sformatf("three NMI acknowledges, seen %0d", nmi_acks));
    check(nmi_returns.size() == 3 && nmi_returns[1] == Line2Pc, "NMI entered at the line handler");
    check(u_core.u_pfu.com_par_bad_o == '0 && !u_core.u_pfu.vbr_par_bad_o,
          "flow registers repaired by the fallback");
    check(records[records.size()-1].pc == Halt2Pc, "second program ends at halt");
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
    @(negedge clk);
    u_core.u_pfu.spec_par_q[0][0] = ~u_core.u_pfu.spec_par_q[0][0];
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
    check(events.size() == 1, $sformatf("one parity event, seen %0d", events.size()));
    if (events.size() == 1 && faults == 1) begin
      check(events[0].kind == ErrParity && events[0].array == ArrRegPfu && events[0].syndrome == 7'(
            RegSt1) && events[0].addr == 24'(records[index].pc) && events[0].bank == '0,
            "parity event of st1 at the faulting packet");
    end
    check(nmi_acks == 0 && nmi_dispatches == 0, "no NMI from the interrupt line");

    run_phase2();
    run_phase3();
    if (CLUSTER) run_phase4();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #((CycleLimit + Phase2Limit + Phase3Limit) * 20);
    $display("FAIL time limit");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
