// Interrupt controller test against a cycle model of the interface rules, with a core model.
module tb_intc #(
    parameter int unsigned IRQ_LINES = 32,
    parameter bit          DOORBELL  = 1'b0
);

  import hii_pkg::*;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned SlotFirstLine = 16;
  localparam int unsigned RunBits = 8;
  localparam int OffPend = 'h40;
  localparam int OffRun = 'h44;
  localparam int OffCtrl = 'h45;
  localparam int OffDbCfg = 'h46;
  localparam int OffDbPend = 'h47;
  localparam int BlockWords = 128;

  typedef logic [IRQ_LINES-1:0] lines_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  lines_t      irq = '0;
  logic        nmi_req = 1'b0;
  mmr_req_t    mmr_req = '0;
  mmr_rsp_t    mmr_rsp;
  irq_offer_t  offer;
  irq_answer_t answer = '0;
  logic        wake;
  err_event_t  cfg_event;
  logic        doorbell = 1'b0;

  always #5 clk = ~clk;

  hii_intc #(
      .IRQ_LINES(IRQ_LINES),
      .DOORBELL (DOORBELL)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .irq_i      (irq),
      .doorbell_i (doorbell),
      .nmi_req_i  (nmi_req),
      .mmr_req_i  (mmr_req),
      .mmr_rsp_o  (mmr_rsp),
      .offer_o    (offer),
      .answer_i   (answer),
      .wake_o     (wake),
      .cfg_event_o(cfg_event)
  );

  // ICFG parity events, checked in the parity phase after the random run
  int unsigned cfg_events = 0;
  daddr_t cfg_event_addr;

  always @(posedge clk) begin
    if (rst_n && cfg_event.valid) begin
      cfg_events <= cfg_events + 1;
      cfg_event_addr <= daddr_t'(cfg_event.addr);
    end
  end

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  // Each line passes two synchronizer flops, then its pending bit, then the
  // offer register. An edge line is set by a rising edge of the synchronized
  // line and cleared by its acknowledge or a write of 1, the edge winning in one
  // cycle. A level line is pending while its synchronized input is high.
  lines_t m_meta, m_sync, m_prev, m_pend;
  logic m_en[IRQ_LINES];
  logic m_edge[IRQ_LINES];
  int unsigned m_prio[IRQ_LINES];
  logic [RunBits-1:0] m_run;
  logic m_nmi_active;
  irq_offer_t m_offer;
  logic m_wake;
  // The doorbell is a synchronous line: no synchronizer, and slot 80 after every line of its
  // priority
  logic m_db_prev, m_db_pend, m_db_en, m_db_edge;
  int unsigned m_db_prio;

  function automatic int top_level(input logic [RunBits-1:0] run);
    int level;
    level = -1;
    for (int index = 0; index < RunBits; index++) begin
      if (run[index]) level = index;
    end
    return level;
  endfunction

  // Highest priority pending enabled line above the running levels, lowest
  // line first at equal priority
  function automatic irq_offer_t best_line();
    irq_offer_t best;
    int threshold;
    best = '0;
    threshold = top_level(m_run);
    for (int line = 0; line < IRQ_LINES; line++) begin
      if (m_pend[line] && m_en[line] && int'(m_prio[line]) > threshold &&
          (!best.valid || m_prio[line] > best.level)) begin
        best.valid = 1'b1;
        best.slot  = 8'(SlotFirstLine + line);
        best.level = 3'(m_prio[line]);
      end
    end
    if (DOORBELL && m_db_pend && m_db_en && int'(m_db_prio) > threshold &&
        (!best.valid || m_db_prio > best.level)) begin
      best.valid = 1'b1;
      best.slot  = 8'(DoorbellSlot);
      best.level = 3'(m_db_prio);
    end
    return best;
  endfunction

  function automatic word_t model_read(input int offset);
    word_t value;
    value = '0;
    if (offset < IRQ_LINES) begin
      value[0]   = m_en[offset];
      value[1]   = m_edge[offset];
      value[6:4] = 3'(m_prio[offset]);
    end else if (offset >= OffPend && offset < OffPend + 4) begin
      for (int bit_index = 0; bit_index < 16; bit_index++) begin
        if (16 * (offset - OffPend) + bit_index < IRQ_LINES) begin
          value[bit_index] = m_pend[16*(offset-OffPend)+bit_index];
        end
      end
    end else if (offset == OffRun) begin
      value = {7'h00, m_nmi_active, m_run};
    end else if (DOORBELL && offset == OffDbCfg) begin
      value[0]   = m_db_en;
      value[1]   = m_db_edge;
      value[6:4] = 3'(m_db_prio);
    end else if (DOORBELL && offset == OffDbPend) begin
      value[0] = m_db_pend;
    end
    return value;
  endfunction

  task automatic model_reset();
    m_meta = '0;
    m_sync = '0;
    m_prev = '0;
    m_pend = '0;
    for (int line = 0; line < IRQ_LINES; line++) begin
      m_en[line]   = 1'b0;
      m_edge[line] = 1'b0;
      m_prio[line] = 0;
    end
    m_run = '0;
    m_nmi_active = 1'b0;
    m_offer = '0;
    m_wake = 1'b0;
    m_db_prev = 1'b0;
    m_db_pend = 1'b0;
    m_db_en = 1'b0;
    m_db_edge = 1'b0;
    m_db_prio = 0;
  endtask

  // One clock edge with the inputs driven in the cycle before it
  task automatic model_step();
    lines_t rise;
    lines_t clear;
    lines_t next_pend;
    logic db_clear;
    logic next_db_pend;
    int offset;
    irq_offer_t next_offer;
    logic write;
    int halves;  // registers written: two for a pair
    int offsets[2];
    word_t datas[2];
    write = mmr_req.valid && mmr_req.write;
    offset = int'(mmr_req.addr) - int'(MmrIntcBase);
    halves = !write ? 0 : mmr_req.pair ? 2 : 1;
    offsets = '{offset, offset + 1};
    datas = '{mmr_req.wdata, mmr_req.wdata_hi};
    rise = m_sync & ~m_prev;
    clear = '0;
    for (int half = 0; half < halves; half++) begin
      if (offsets[half] >= OffPend && offsets[half] < OffPend + 4) begin
        for (int bit_index = 0; bit_index < 16; bit_index++) begin
          if (16 * (offsets[half] - OffPend) + bit_index < IRQ_LINES && datas[half][bit_index]) begin
            clear[16*(offsets[half]-OffPend)+bit_index] = 1'b1;
          end
        end
      end
    end
    db_clear = 1'b0;
    for (int half = 0; half < halves; half++) begin
      if (offsets[half] == OffDbPend && datas[half][0]) db_clear = 1'b1;
    end
    if (answer.ack && !answer.nmi) begin
      if (int'(answer.slot) == DoorbellSlot) db_clear = 1'b1;
      else clear[int'(answer.slot)-SlotFirstLine] = 1'b1;
    end
    for (int line = 0; line < IRQ_LINES; line++) begin
      next_pend[line] = m_edge[line] ? (m_pend[line] && !clear[line]) || rise[line] : m_sync[line];
    end
    next_db_pend = m_db_edge ? (m_db_pend && !db_clear) || (doorbell && !m_db_prev) : doorbell;
    if (!DOORBELL) next_db_pend = 1'b0;

    // offer and wake from the state before the edge
    next_offer = '0;
    if (!(answer.ack || answer.end_nmi || answer.end_line || write)) begin
      if (nmi_req && !m_nmi_active) begin
        next_offer.valid = 1'b1;
        next_offer.nmi   = 1'b1;
        next_offer.slot  = 8'(FaultNmi);
        next_offer.level = 3'd7;
      end else begin
        next_offer = best_line();
      end
    end
    m_wake = nmi_req;
    for (int line = 0; line < IRQ_LINES; line++) begin
      if (m_pend[line] && m_en[line]) m_wake = 1'b1;
    end
    if (m_db_pend && m_db_en) m_wake = 1'b1;
    m_offer = next_offer;

    // running levels
    if (answer.ack && answer.nmi) begin
      m_nmi_active = 1'b1;
    end else if (answer.ack) begin
      m_run[answer.level] = 1'b1;
    end else begin
      if (answer.end_nmi) m_nmi_active = 1'b0;
      if (answer.end_line && top_level(m_run) >= 0) m_run[top_level(m_run)] = 1'b0;
    end

    // configuration
    for (int half = 0; half < halves; half++) begin
      if (offsets[half] < IRQ_LINES) begin
        m_en[offsets[half]]   = datas[half][0];
        m_edge[offsets[half]] = datas[half][1];
        m_prio[offsets[half]] = int'(datas[half][6:4]);
      end
      if (DOORBELL && offsets[half] == OffDbCfg) begin
        m_db_en   = datas[half][0];
        m_db_edge = datas[half][1];
        m_db_prio = int'(datas[half][6:4]);
      end
    end

    m_pend = next_pend;
    m_db_pend = next_db_pend;
    m_db_prev = DOORBELL && doorbell;
    m_prev = m_sync;
    m_sync = m_meta;
    m_meta = irq;
  endtask

  // ---------------------------------------------------------------------------
  // CORE AND SOURCE MODELS
  // ---------------------------------------------------------------------------
  // The core takes an offer, commits its entry a few cycles later and returns
  // from the innermost entry now and then. Exception entries are nested among
  // them, and their returns answer nothing. The error unit withdraws its
  // request in the cycle after the acknowledge.
  typedef enum int unsigned {
    KindException,
    KindLine,
    KindNmi
  } entry_kind_e;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycle = 0;
  int unsigned flight = 0;  // cycles until the taken entry commits
  irq_offer_t taken;
  entry_kind_e entries[$];  // entries not yet returned from, innermost last
  int unsigned nmi_event_rate = 2;  // per thousand cycles
  int unsigned take_rate = 50;  // percent
  int unsigned reti_rate = 5;  // percent
  int unsigned line_rate = 20;  // per thousand cycles and line
  int unsigned acks = 0;
  int unsigned nmi_acks = 0;
  int unsigned retis = 0;
  int unsigned exception_rate = 2;  // percent
  int unsigned exception_retis = 0;
  int unsigned exceptions_in_line = 0;  // exception returns while a line runs
  int unsigned clear_races = 0;
  int unsigned ack_races = 0;
  int unsigned nested = 0;
  int unsigned nmi_over_line = 0;
  int unsigned dropped = 0;
  int unsigned reads = 0;
  int unsigned pair_reads = 0;
  int unsigned pair_writes = 0;
  int unsigned pair_rate = 30;  // percent of register accesses made as pairs
  bit lines_quiet = 0;  // the doorbell's own phase
  int unsigned db_acks = 0;
  int unsigned db_after_line = 0;  // a line offered over the doorbell at equal priority
  int unsigned db_clear_races = 0;
  int unsigned db_ack_races = 0;

  task automatic check(input logic ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic configure_random();
    int unsigned line;
    line = $urandom_range(IRQ_LINES - 1);
    mmr_req.valid = 1'b1;
    mmr_req.write = 1'b1;
    mmr_req.addr = MmrIntcBase + daddr_t'(line);
    mmr_req.wdata = '0;
    mmr_req.wdata[0] = $urandom_range(99) < 85;
    mmr_req.wdata[1] = 1'($urandom_range(1));
    mmr_req.wdata[6:4] = 3'($urandom_range(7));
    mmr_req.wdata[15:7] = 9'($urandom);  // reserved bits
    if (DOORBELL && $urandom_range(9) == 0) begin
      // the doorbell mostly high, so that it wins often enough
      mmr_req.addr = MmrDbCfg;
      mmr_req.wdata[6:4] = 3'($urandom_range(3, 7));
    end else if ($urandom_range(99) < pair_rate) begin
      // two lines in one access
      mmr_req.pair = 1'b1;
      mmr_req.addr[0] = 1'b0;
      mmr_req.wdata_hi = '0;
      mmr_req.wdata_hi[0] = $urandom_range(99) < 85;
      mmr_req.wdata_hi[1] = 1'($urandom_range(1));
      mmr_req.wdata_hi[6:4] = 3'($urandom_range(7));
      mmr_req.wdata_hi[15:7] = 9'($urandom);
    end
  endtask

  // A 32-bit access at an even address: the even register and the one above it
  task automatic make_pair(input int unsigned percent);
    if (mmr_req.valid && $urandom_range(99) < percent) begin
      mmr_req.pair = 1'b1;
      mmr_req.addr[0] = 1'b0;
      mmr_req.wdata_hi = mmr_req.write ? 16'($urandom) : '0;
    end
  endtask

  task automatic drive_cycle();
    lines_t rise_next;
    irq_offer_t best;
    int unsigned taken_line;
    logic taken_db;
    mmr_req = '0;
    answer  = '0;

    // the doorbell toggles like a line
    if (DOORBELL && $urandom_range(999) < 3 * line_rate) doorbell = ~doorbell;

    // lines: edge lines pulse, level lines stay a while
    for (int line = 0; line < IRQ_LINES; line++) begin
      if (!lines_quiet && $urandom_range(999) < line_rate) irq[line] = ~irq[line];
    end
    if (lines_quiet) irq = '0;

    // error NMI source
    if ($urandom_range(999) < nmi_event_rate) nmi_req = 1'b1;

    // core: commit, return or take. An edge line's entry commits early when a
    // new edge of the line arrives, to meet the two in one cycle.
    rise_next = m_sync & ~m_prev;
    if (flight != 0) begin
      taken_db = !taken.nmi && int'(taken.slot) == DoorbellSlot;
      taken_line = taken.nmi || taken_db ? 0 : int'(taken.slot) - SlotFirstLine;
      if (!taken.nmi && !taken_db && m_edge[taken_line] && rise_next[taken_line]) flight = 1;
      flight--;
      if (flight == 0) begin
        answer.ack   = 1'b1;
        answer.nmi   = taken.nmi;
        answer.slot  = taken.slot;
        answer.level = taken.level;
        if (taken.nmi) begin
          nmi_acks++;
        end else if (taken_db) begin
          // a new doorbell edge in the cycle of the acknowledge now and then
          db_acks++;
          if (m_run != '0) nested++;
          if (m_db_edge && !m_db_prev && $urandom_range(1) == 0) begin
            doorbell = 1'b1;
            db_ack_races++;
          end
        end else begin
          acks++;
          if (!m_pend[taken_line]) dropped++;
          if (m_run != '0) nested++;
          if (m_edge[taken_line] && rise_next[taken_line]) ack_races++;
        end
        entries.push_back(taken.nmi ? KindNmi : KindLine);
      end
    end else if (offer.valid && $urandom_range(99) < take_rate) begin
      taken  = offer;
      flight = 1 + $urandom_range(5);
      if (offer.nmi) begin
        best = best_line();
        if (best.valid) nmi_over_line++;
      end
    end else if (entries.size() != 0 && $urandom_range(99) < reti_rate) begin
      unique case (entries.pop_back())
        KindNmi: answer.end_nmi = 1'b1;
        KindLine: answer.end_line = 1'b1;
        default: begin
          exception_retis++;
          if (m_run != '0) exceptions_in_line++;
        end
      endcase
      retis++;
    end else if ($urandom_range(99) < exception_rate) begin
      entries.push_back(KindException);
    end

    // register bus
    if (DOORBELL && m_db_edge && m_db_pend && doorbell && !m_db_prev && !answer.ack &&
        $urandom_range(1) == 0) begin
      // write-1-clear of the doorbell in the cycle of its new edge
      mmr_req.valid = 1'b1;
      mmr_req.write = 1'b1;
      mmr_req.addr  = MmrDbPend;
      mmr_req.wdata = 16'h0001;
      db_clear_races++;
    end else if ((rise_next & m_pend) != '0 && $urandom_range(1) == 0) begin
      // write-1-clear in the cycle of a new edge
      for (int line = 0; line < IRQ_LINES; line++) begin
        if (rise_next[line] && m_edge[line]) begin
          mmr_req.valid = 1'b1;
          mmr_req.write = 1'b1;
          mmr_req.addr  = MmrIntcBase + daddr_t'(OffPend + line / 16);
          mmr_req.wdata = 16'hFFFF;
          if (line / 16 % 2 == 0) begin
            make_pair(pair_rate);
          end
          clear_races++;
          break;
        end
      end
    end else if ($urandom_range(99) < 3) begin
      configure_random();
    end else if ($urandom_range(99) < 3) begin
      mmr_req.valid = 1'b1;
      mmr_req.write = 1'b1;
      mmr_req.addr  = MmrIntcBase + daddr_t'(OffPend + $urandom_range(3));
      mmr_req.wdata = 16'($urandom);
      make_pair(pair_rate);
    end else if ($urandom_range(99) < 2) begin
      // IRUN, ICTRL and empty addresses ignore writes
      mmr_req.valid = 1'b1;
      mmr_req.write = 1'b1;
      mmr_req.addr  = MmrIntcBase + daddr_t'(OffRun + $urandom_range(BlockWords - OffRun - 1));
      mmr_req.wdata = 16'($urandom);
      make_pair(pair_rate);
    end else if ($urandom_range(99) < 30) begin
      mmr_req.valid = 1'b1;
      mmr_req.write = 1'b0;
      mmr_req.addr  = MmrIntcBase + daddr_t'($urandom_range(BlockWords - 1));
      mmr_req.user  = 1'($urandom_range(1));
      make_pair(pair_rate);
    end
    if (mmr_req.valid && mmr_req.write && mmr_req.pair) pair_writes++;
  endtask

  // ---------------------------------------------------------------------------
  // ICFG PARITY
  // ---------------------------------------------------------------------------
  // Stored bits are flipped by hierarchy, as an upset would
  task automatic icfg_write(input int unsigned line, input word_t value);
    @(negedge clk);
    mmr_req = '0;
    mmr_req.valid = 1'b1;
    mmr_req.write = 1'b1;
    mmr_req.addr = MmrIntcBase + daddr_t'(line);
    mmr_req.wdata = value;
    @(negedge clk);
    mmr_req = '0;
  endtask

  task automatic expect_offer(input int unsigned line, input logic offered, input string what);
    check(
        offered ? offer.valid && int'(offer.slot) == SlotFirstLine + line && wake :
                    !offer.valid && !wake,
        $sformatf("%s: offer %0d slot %0d wake %0d", what, offer.valid, offer.slot, wake));
  endtask

  task automatic test_parity();
    int unsigned count_before;
    @(negedge clk);
    mmr_req = '0;
    answer = '0;
    irq = '0;
    nmi_req = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    icfg_write(3, 16'h0051);  // level line 3, priority 5
    irq[3] = 1'b1;
    repeat (6) @(negedge clk);
    expect_offer(3, 1'b1, "line 3 before the upset");

    // an upset of the parity bit: one event, line withdrawn until rewritten
    count_before = cfg_events;
    u_dut.cfg_par_q[3] = ~u_dut.cfg_par_q[3];
    repeat (3) @(negedge clk);
    check(cfg_events == count_before + 1 && cfg_event_addr == 16'h8103, $sformatf(
          "upset of ICFG[3]: %0d events, address %04h", cfg_events - count_before, cfg_event_addr));
    expect_offer(3, 1'b0, "line 3 with bad parity");
    repeat (20) @(negedge clk);
    expect_offer(3, 1'b0, "line 3 still bad");
    check(cfg_events == count_before + 1, "bad ICFG[3] reported more than once");
    icfg_write(3, 16'h0051);
    repeat (3) @(negedge clk);
    expect_offer(3, 1'b1, "line 3 rewritten");

    // an upset of a priority bit on a higher line keeps the lower line offered
    icfg_write(5, 16'h0071);
    irq[5] = 1'b1;
    repeat (6) @(negedge clk);
    expect_offer(5, 1'b1, "line 5 above line 3");
    count_before = cfg_events;
    u_dut.prio_q[5][0] = ~u_dut.prio_q[5][0];
    repeat (3) @(negedge clk);
    check(cfg_events == count_before + 1 && cfg_event_addr == 16'h8105,
          "upset of ICFG[5] priority");
    expect_offer(3, 1'b1, "line 3 offered while line 5 is bad");
    check(mmr_rsp == '0, "idle bus");
    irq = '0;
  endtask

  // DBCFG has its own parity: an upset withdraws the doorbell and reports 0x8146
  task automatic test_db_parity();
    int unsigned count_before;
    icfg_write(3, 16'h0000);
    icfg_write(5, 16'h0000);
    @(negedge clk);
    mmr_req = '0;
    mmr_req.valid = 1'b1;
    mmr_req.write = 1'b1;
    mmr_req.addr = MmrDbCfg;
    mmr_req.wdata = 16'h0061;  // level, priority 6
    doorbell = 1'b1;
    @(negedge clk);
    mmr_req = '0;
    repeat (3) @(negedge clk);
    check(offer.valid && int'(offer.slot) == DoorbellSlot && offer.level == 3'd6 && wake,
          $sformatf("doorbell offer %0d slot %0d", offer.valid, offer.slot));
    count_before = cfg_events;
    u_dut.db_par_q = ~u_dut.db_par_q;
    repeat (3) @(negedge clk);
    check(cfg_events == count_before + 1 && cfg_event_addr == MmrDbCfg, $sformatf(
          "upset of DBCFG: %0d events, address %04h", cfg_events - count_before, cfg_event_addr));
    check(!offer.valid && !wake, "doorbell offered with bad parity");
    @(negedge clk);
    mmr_req.valid = 1'b1;
    mmr_req.write = 1'b1;
    mmr_req.addr = MmrDbCfg;
    mmr_req.wdata = 16'h0061;
    @(negedge clk);
    mmr_req = '0;
    repeat (3) @(negedge clk);
    check(offer.valid && int'(offer.slot) == DoorbellSlot, "doorbell not offered after rewrite");
    doorbell = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned phase;
    model_reset();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // every line enabled once, so that no line is left untested
    for (int line = 0; line < IRQ_LINES; line++) begin
      @(negedge clk);
      mmr_req = '0;
      mmr_req.valid = 1'b1;
      mmr_req.write = 1'b1;
      mmr_req.addr = MmrIntcBase + daddr_t'(line);
      mmr_req.wdata = 16'(1 | ((line % 2) << 1) | ((line % 8) << 4));
      @(posedge clk);
      model_step();
    end
    if (DOORBELL) begin
      @(negedge clk);
      mmr_req.addr  = MmrDbCfg;
      mmr_req.wdata = 16'h0033;  // edge, priority 3
      @(posedge clk);
      model_step();
    end

    for (cycle = 0; cycle < Cycles; cycle++) begin
      // phases change the load: quiet lines, busy lines, frequent NMIs
      phase = cycle / 5000;
      line_rate = phase % 3 == 0 ? 5 : phase % 3 == 1 ? 30 : 2;
      nmi_event_rate = phase % 4 == 3 ? 20 : 2;
      take_rate = phase % 2 == 0 ? 60 : 15;
      lines_quiet = DOORBELL && phase == Cycles / 5000 - 1;
      @(negedge clk);
      check(offer == m_offer, $sformatf(
            "offer %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
            offer.valid,
            offer.nmi,
            offer.slot,
            offer.level,
            m_offer.valid,
            m_offer.nmi,
            m_offer.slot,
            m_offer.level
            ));
      check(wake == m_wake, $sformatf("wake %0d, expected %0d", wake, m_wake));
      if (m_offer.valid && !m_offer.nmi && int'(m_offer.slot) != DoorbellSlot && m_db_pend &&
          m_db_en && int'(m_db_prio) == int'(m_offer.level)) begin
        db_after_line++;
      end
      drive_cycle();
      #1;
      if (mmr_req.valid && !mmr_req.write) begin
        int offset;
        word_t expected_hi;
        offset = int'(mmr_req.addr) - int'(MmrIntcBase);
        expected_hi = mmr_req.pair ? model_read(offset + 1) : '0;
        reads++;
        if (mmr_req.pair) pair_reads++;
        check(mmr_rsp.rdata == model_read(offset
              ) && mmr_rsp.rdata_hi == expected_hi && !mmr_rsp.error, $sformatf(
              "read %04h (pair %0d): %04h %04h, expected %04h %04h",
              mmr_req.addr,
              mmr_req.pair,
              mmr_rsp.rdata,
              mmr_rsp.rdata_hi,
              model_read(
                  offset
              ),
              expected_hi
              ));
      end else begin
        check(mmr_rsp == '0, "response without a read");
      end
      @(posedge clk);
      // the error unit withdraws its request after the acknowledge
      if (answer.ack && answer.nmi) nmi_req <= 1'b0;
      model_step();
    end

    // every case was reached
    $display("acks %0d, NMI acks %0d, retis %0d, nested %0d, NMI over a line %0d", acks, nmi_acks,
             retis, nested, nmi_over_line);
    $display("write-1-clear races %0d, acknowledge races %0d, dropped lines %0d, reads %0d",
             clear_races, ack_races, dropped, reads);
    $display("pair reads %0d, pair writes %0d", pair_reads, pair_writes);
    $display("exception returns %0d, %0d of them while a line runs", exception_retis,
             exceptions_in_line);
    check(acks > 100, "too few acknowledges");
    check(nmi_acks > 5, "too few NMI acknowledges");
    check(nested > 10, "no nesting");
    check(exceptions_in_line > 10, "too few exception returns inside a line's handler");
    check(nmi_over_line > 0, "NMI never offered over a line");
    check(clear_races > 0, "no write-1-clear race");
    check(ack_races > 0, "no acknowledge race");
    check(dropped > 0, "no line dropped before its acknowledge");
    check(pair_reads > 100 && pair_writes > 100, "too few pair accesses");
    check(cfg_events == 0, "parity event in the random run");
    if (DOORBELL) begin
      $display("doorbell acks %0d, after a line %0d, clear races %0d, acknowledge races %0d",
               db_acks, db_after_line, db_clear_races, db_ack_races);
      check(db_acks > 20, "too few doorbell acknowledges");
      check(db_after_line > 0, "doorbell never met a line of its priority");
      check(db_clear_races > 0 && db_ack_races > 0, "no doorbell race");
    end
    test_parity();
    if (DOORBELL) test_db_parity();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_intc failed");
    $finish;
  end

endmodule
