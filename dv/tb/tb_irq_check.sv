// Reference of the interrupt controller that judges every line entry and every offered line.
module tb_irq_check #(
    parameter int unsigned LINES = 32,
    parameter int unsigned ITCM_BYTES = 32768,
    parameter int unsigned DTCM_WORDS = 32768,
    parameter int unsigned CORE = 0
) (
    input logic [LINES-1:0] irq_i,
    input logic             err_nmi_i
);

  import hii_pkg::*;
  import hii_iss_pkg::*;
  import tb_share_pkg::*;

  localparam longint unsigned HistoryDepth = 64;
  localparam longint unsigned WindowEarly = 6;
  localparam longint unsigned WindowLate = 30;
  localparam longint unsigned LagMax = 4;
  localparam longint unsigned ClearSlack = LagMax + 1;
  localparam longint unsigned IntmLead = 14;
  localparam longint unsigned LiveSpanDefault = 24;
  localparam int unsigned IpendWords = 4;
  localparam int unsigned IntcBase = int'(MmrIntcBase);
  localparam int unsigned IpendBase = IntcBase + 'h40;
  localparam int unsigned NoLine = 255;
  localparam int NoLevel = -1;

  // Field positions of ICFG
  localparam int unsigned CfgEnable = 0;
  localparam int unsigned CfgEdge = 1;
  localparam int unsigned CfgPrioLow = 4;

  typedef struct {
    longint unsigned cycle;
    logic [LINES-1:0] pins;
    logic [LINES-1:0] maybe;  // edge pending bits that may be set
    logic [LINES-1:0] sure;  // edge pending bits set for certain
    int unsigned winner;  // from the pins and the edges that may be pending
    int running;  // highest active level, NoLevel when none
  } sample_t;

  logic [15:0] cfg[LINES];
  logic [15:0] doorbell_cfg;
  logic [LINES-1:0] edge_pending;  // may be pending, for judging entries
  logic [LINES-1:0] edge_sure;  // pending for certain, for the offered lines not entered
  logic [LINES-1:0] pins_q;
  longint unsigned last_rise[LINES];
  longint unsigned last_entry[LINES];
  int unsigned entries[LINES];
  int expected[int unsigned];
  logic [IrqLevels-1:0] irun;
  bit nmi_active;
  sample_t history[HistoryDepth];
  longint unsigned now = 0;
  bit intm_before;
  bit intm_now;
  longint unsigned intm_cleared = 0;
  int unsigned live_line = NoLine;
  longint unsigned live_count = 0;
  longint unsigned live_span = LiveSpanDefault;
  int unsigned line_entries = 0;
  bit show = 0;
  bit options_read = 0;
  string failure = "";

  initial restart();

  // Back to the reset state of the controller, also after rst_ni in a run
  function automatic void restart();
    foreach (cfg[n]) cfg[n] = '0;
    doorbell_cfg = '0;
    edge_pending = '0;
    edge_sure = '0;
    pins_q = '0;
    foreach (last_rise[n]) last_rise[n] = 0;
    foreach (last_entry[n]) last_entry[n] = 0;
    foreach (history[i]) history[i].cycle = 0;
    irun = '0;
    nmi_active = 0;
    intm_before = 1;
    intm_now = 1;
    intm_cleared = 0;
    live_line = NoLine;
    live_count = 0;
  endfunction

  // irq_live=N sets live_span, irq_expect=LINE:COUNT,... the entries of each listed line at the
  // end of the run (a LINE of "last" is the highest line of the build), and +irq_trace prints every accepted entry
  function automatic void read_options();
    string value;
    int unsigned line;
    int count;
    int start;
    options_read = 1;
    show = $test$plusargs("irq_trace");
    if (tb_top.bench_option("irq_live", value)) void'($sscanf(value, "%d", live_span));
    if (CORE != 0 || !tb_top.bench_option("irq_expect", value)) return;
    start = 0;
    for (int i = 0; i <= value.len(); i++) begin
      if (i == value.len() || value[i] == ",") begin
        if ($sscanf(value.substr(start, i - 1), "last:%d", count) == 1) expected[LINES-1] = count;
        else if ($sscanf(value.substr(start, i - 1), "%d:%d", line, count) == 2)
          expected[line] = count;
        else failure = $sformatf("irq_expect: item %s does not parse", value.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // CONTROLLER REFERENCE
  // ---------------------------------------------------------------------------
  function automatic bit enabled(int unsigned line);
    return cfg[line][CfgEnable];
  endfunction

  function automatic string line_kind(int unsigned line);
    if (cfg[line][CfgEdge]) return "edge";
    return "level";
  endfunction

  function automatic int level(int unsigned line);
    return int'(cfg[line][CfgPrioLow+:3]);
  endfunction

  function automatic int running_level();
    int top;
    top = NoLevel;
    for (int l = 0; l < IrqLevels; l++) if (irun[l]) top = l;
    return top;
  endfunction

  // Highest-priority enabled pending line, the lower line first at equal priority
  function automatic int unsigned winner_of(logic [LINES-1:0] pins, logic [LINES-1:0] edges);
    int unsigned best;
    best = NoLine;
    for (int unsigned n = 0; n < LINES; n++) begin
      if (!enabled(n)) continue;
      if (!(cfg[n][CfgEdge] ? edges[n] : pins[n])) continue;
      if (best == NoLine || level(n) > level(best)) best = n;
    end
    return best;
  endfunction

  // Pending bit cleared by an acknowledge or write-1-clear retiring in cycle at. A rise up to
  // ClearSlack cycles before may reach the pending bit after the clear, so the line may stay
  // pending, and it stays pending for certain only when it rose in the cycle before or later.
  function automatic void clear_pending(int unsigned line, longint unsigned at);
    if (last_rise[line] + ClearSlack < at) edge_pending[line] = 1'b0;
    if (last_rise[line] + 1 < at) edge_sure[line] = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // EVERY CYCLE, BEFORE THE TRACE OF THE CYCLE
  // ---------------------------------------------------------------------------
  function automatic void sample (longint unsigned cycle);
    sample_t entry;
    logic [LINES-1:0] rises;
    int unsigned sure;
    if (!options_read) read_options();
    now = cycle;
    rises = irq_i & ~pins_q;
    pins_q = irq_i;
    for (int unsigned n = 0; n < LINES; n++) begin
      if (rises[n]) begin
        edge_pending[n] = 1'b1;
        edge_sure[n] = 1'b1;
        last_rise[n] = cycle;
      end
    end
    entry.cycle = cycle;
    entry.pins = irq_i;
    entry.maybe = edge_pending;
    entry.sure = edge_sure;
    entry.winner = winner_of(irq_i, edge_pending);
    sure = winner_of(irq_i, edge_sure);
    entry.running = running_level();
    history[int'(cycle%HistoryDepth)] = entry;

    // A winner above IRUN with INTM clear and no NMI request must retire an entry within
    // live_span cycles: the 14-cycle limit to D, D to the trace, and slack. Debug holds every
    // entry off from its halt request until the resume.
    if (sure != NoLine && level(sure) > entry.running && !intm_now && !err_nmi_i &&
        !tb_top.u_jtag_cases.hold_watchdog && tb_top.core_halted[CORE] !== 1'b1) begin
      if (sure != live_line) live_count = 0;
      live_line = sure;
      live_count++;
    end else begin
      live_line  = NoLine;
      live_count = 0;
    end
    if (live_count > live_span && failure == "")
      failure = $sformatf(
          "line %0d enabled, pending and above the running level %0d with INTM clear since cycle %0d, %s",
          live_line,
          entry.running,
          cycle - live_span,
          $sformatf(
              "not entered in %0d cycles", live_span
          )
      );
  endfunction

  // ---------------------------------------------------------------------------
  // ENTRY THROUGH A LINE SLOT
  // ---------------------------------------------------------------------------
  // Called for every retired packet before the model steps. An entry through slot 16 + n that
  // the model does not expect is judged here and, when allowed, given to the model. The
  // synchronizer, pending and offer registers and the pipeline put the design's decision some
  // cycles after the pins, so an entry retiring in cycle T is accepted when INTM is clear and
  // the line's priority is above IRUN at that point of the program, and the line won on the pins
  // in some cycle S from T - WindowLate to T - WindowEarly against IRUN of S to S + LagMax. S
  // is not before the line's previous entry retired, so one edge is entered once, and not more
  // than IntmLead cycles before INTM last became clear.
  function automatic string take_entry(trace_t tr, hii_iss iss, longint unsigned cycle);
    logic [23:0] base;
    int unsigned line;
    int running;
    longint unsigned first;
    longint unsigned last;
    bit seen;
    intm_before = iss.st1_bit(St1Intm);
    if (!tr.valid || !tr.entry || iss.entry_pending) return "";
    base = iss.get_reg(RegVbr) [23:0];
    if (share_env != null && share_env.cores > 1 &&
        tr.pc == base + 24'(VectorSlotBytes * DoorbellSlot)) begin
      iss.entry_pending = 1;
      iss.entry_slot = DoorbellSlot;
      iss.entry_return = iss.pc;
      if (intm_before) return $sformatf(" doorbell entry with st1.INTM set (pc %06h);", iss.pc);
      if (int'(doorbell_cfg[CfgPrioLow+:3]) <= running_level())
        return $sformatf(" doorbell entry at priority %0d while level %0d runs;",
                         doorbell_cfg[CfgPrioLow+:3], running_level());
      return share_env.doorbell_entry(CORE, tb_top.bus_cycle);
    end
    if (tr.pc < base + 24'(VectorSlotBytes * FirstIrqSlot)) return "";
    if (tr.pc >= base + 24'(VectorSlotBytes * (FirstIrqSlot + LINES))) return "";
    if ((int'(tr.pc) - int'(base)) % VectorSlotBytes != 0) return "";
    line = (int'(tr.pc) - int'(base)) / VectorSlotBytes - FirstIrqSlot;

    iss.entry_pending = 1;
    iss.entry_slot = FirstIrqSlot + line;
    iss.entry_return = iss.pc;

    if (intm_before)
      return $sformatf(" entry of line %0d with st1.INTM set (pc %06h);", line, iss.pc);
    running = running_level();
    if (level(line) <= running)
      return $sformatf(
          " entry of line %0d at priority %0d while level %0d runs;", line, level(line), running
      );

    // the window of cycles in which the controller can have offered the line
    last  = cycle - WindowEarly;
    first = (cycle > WindowLate) ? cycle - WindowLate : 1;
    if (first < last_entry[line]) first = last_entry[line];
    if (intm_cleared > IntmLead && first < intm_cleared - IntmLead) first = intm_cleared - IntmLead;
    seen = 0;
    for (longint unsigned s = first; s <= last && !seen; s++) begin
      sample_t at;
      at = history[int'(s%HistoryDepth)];
      if (at.cycle != s || !may_win(line, at)) continue;
      for (longint unsigned u = s; u <= s + LagMax && u <= cycle; u++) begin
        if (history[int'(u%HistoryDepth)].cycle == u && level(
                line
            ) > history[int'(u%HistoryDepth)].running)
          seen = 1;
      end
    end
    if (!seen)
      return $sformatf(
          " entry of line %0d (%s, priority %0d) not offered in cycles %0d to %0d: %s;",
          line,
          line_kind(
              line
          ),
          level(
              line
          ),
          first,
          last,
          winners(
              first, last
          )
      );
    return "";
  endfunction

  // The line may be pending in the sample and no line pending for certain beats it
  function automatic bit may_win(int unsigned line, sample_t at);
    if (!enabled(line) || !(cfg[line][CfgEdge] ? at.maybe[line] : at.pins[line])) return 0;
    for (int unsigned n = 0; n < LINES; n++) begin
      if (n == line || !enabled(n) || !(cfg[n][CfgEdge] ? at.sure[n] : at.pins[n])) continue;
      if (level(n) > level(line) || (level(n) == level(line) && n < line)) return 0;
    end
    return 1;
  endfunction

  // Winners of a range of cycles, for a failure message
  function automatic string winners(longint unsigned first, longint unsigned last);
    string text;
    int unsigned previous;
    text = "";
    previous = NoLine + 1;
    for (longint unsigned s = first; s <= last; s++) begin
      if (history[int'(s%HistoryDepth)].cycle != s) continue;
      if (history[int'(s%HistoryDepth)].winner == previous) continue;
      previous = history[int'(s%HistoryDepth)].winner;
      if (previous == NoLine) text = {text, $sformatf(" %0d none", s)};
      else text = {text, $sformatf(" %0d line %0d", s, previous)};
    end
    return text == "" ? "no samples" : {"winner from cycle", text};
  endfunction

  // ---------------------------------------------------------------------------
  // AFTER THE MODEL STEPPED
  // ---------------------------------------------------------------------------
  function automatic void retired(hii_iss_rec rec, hii_iss iss, longint unsigned cycle);
    logic [23:0] base;
    int unsigned slot;
    bit reset_live;
    reset_live = 0;
    intm_now   = iss.st1_bit(St1Intm);
    if (intm_before && !intm_now) intm_cleared = cycle;
    if (intm_before != intm_now) reset_live = 1;

    if (rec.entry) begin
      base = iss.get_reg(RegVbr) [23:0];
      slot = (int'(rec.pc) - int'(base)) / VectorSlotBytes;
      if (slot == int'(FaultNmi)) nmi_active = 1;
      if (slot == DoorbellSlot && share_env != null && share_env.cores > 1)
        irun[doorbell_cfg[CfgPrioLow+:3]] = 1'b1;
      if (slot >= FirstIrqSlot && slot < FirstIrqSlot + LINES) begin
        int unsigned line;
        line = slot - FirstIrqSlot;
        irun[level(line)] = 1'b1;
        last_entry[line] = cycle;
        entries[line]++;
        line_entries++;
        if (cfg[line][CfgEdge]) clear_pending(line, cycle);
        if (show)
          $display(
              "irq-entry %0d: line %0d priority %0d, last rise sampled in cycle %0d",
              cycle,
              line,
              level(
                  line
              ),
              tb_top.u_irq_source.last_rise(
                  line
              )
          );
      end
      reset_live = 1;
    end else if (rec.fault == FaultNone && iss.pbyte(rec.pc) [6:0] == 7'(OpReti)) begin
      // a reti releases what the entry kind in its cfct names, and an exception's nothing
      if (rec.release_nmi) nmi_active = 0;
      if (rec.release_line && running_level() != NoLevel) irun[running_level()] = 1'b0;
      reset_live = 1;
    end

    // controller registers written by the packet
    if (rec.fault == FaultNone) begin
      foreach (rec.mem_addr[i]) begin
        int unsigned addr;
        addr = int'(rec.mem_addr[i]);
        if (addr == int'(MmrDbCfg) && share_env != null && share_env.cores > 1) begin
          doorbell_cfg = rec.mem_data[i];
        end else if (addr >= IntcBase && addr < IntcBase + LINES) begin
          cfg[addr-IntcBase] = rec.mem_data[i];
          reset_live = 1;
        end else if (addr >= IpendBase && addr < IpendBase + IpendWords) begin
          for (int unsigned b = 0; b < 16; b++) begin
            int unsigned line;
            line = (addr - IpendBase) * 16 + b;
            if (line < LINES && rec.mem_data[i][b] && cfg[line][CfgEdge])
              clear_pending(line, cycle);
          end
          reset_live = 1;
        end
      end
    end
    if (reset_live) begin
      live_line  = NoLine;
      live_count = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // RANDOM PROGRAMS WITH INTERRUPTS
  // ---------------------------------------------------------------------------
  // A random program gets a start block at RandomStart that configures the lowest lines
  // (+irq_config_lines, 8 by default) with random enables, modes and priorities and jumps to the
  // program at 0, and one handler per line: it acknowledges its line through the source model's
  // word, sometimes lets higher levels in with ei for a few packets, and returns. Returns the
  // boot address. An ITCM below 32 KB holds them above the vectors of tb_random's compact layout.
  localparam bit Compact = ITCM_BYTES < 32768;
  localparam int unsigned RandomStart = Compact ? 'h1680 : 'h5000;
  localparam int unsigned RandomHandlers = Compact ? 'h1800 : 'h5400;
  localparam int unsigned HandlerBytes = 'h20;
  localparam int unsigned RandomVectors = Compact ? 'h1400 : 'h4000;  // vbr of the random programs
  localparam int unsigned AckBase = DTCM_WORDS - 'h80;  // lines' words of the source model
  localparam int unsigned RandomConfigLines = 8;

  function automatic void put_bytes(tb_image_pkg::tb_image image, ref int unsigned at,
                                    input logic [7:0] bytes[$]);
    foreach (bytes[i]) image.prog[at+i] = bytes[i];
    at += bytes.size();
  endfunction

  // st #value, *(#addr)
  function automatic void put_store(tb_image_pkg::tb_image image, ref int unsigned at,
                                    input int unsigned addr, input logic [15:0] value);
    put_bytes(image, at, '{8'h51, 8'hB0, 8'(addr), 8'(addr >> 8), value[7:0], value[15:8]});
  endfunction

  // b.l target
  function automatic void put_jump(tb_image_pkg::tb_image image, ref int unsigned at,
                                   input int unsigned target);
    put_bytes(image, at, '{8'h3A, 8'(target), 8'(target >> 8), 8'(target >> 16)});
  endfunction

  function automatic logic [23:0] random_setup(tb_image_pkg::tb_image image);
    int unsigned at;
    int unsigned lines;
    logic [15:0] config_word;
    if (!$value$plusargs("irq_config_lines=%d", lines)) lines = RandomConfigLines;
    if (lines == 0 || lines > LINES) lines = LINES;
    at = RandomStart;
    for (int unsigned n = 0; n < lines; n++) begin
      config_word = '0;
      config_word[CfgEnable] = $urandom_range(0, 99) < 85;
      config_word[CfgEdge] = 1'($urandom_range(0, 1));
      config_word[CfgPrioLow+:3] = 3'($urandom_range(0, 7));
      put_store(image, at, IntcBase + n, config_word);
    end
    put_jump(image, at, 0);
    for (int unsigned n = 0; n < LINES; n++) begin
      at = RandomVectors + VectorSlotBytes * (FirstIrqSlot + n);
      put_jump(image, at, RandomHandlers + HandlerBytes * n);
      at = RandomHandlers + HandlerBytes * n;
      put_store(image, at, AckBase + n, 16'(n));
      if ($urandom_range(0, 1) == 1) begin
        put_bytes(image, at, '{8'(OpEi)});
        repeat ($urandom_range(1, 6)) put_bytes(image, at, '{8'h00});
        put_bytes(image, at, '{8'(OpDi)});
      end
      put_bytes(image, at, '{8'(OpReti)});
    end
    return 24'(RandomStart);
  endfunction

  // ---------------------------------------------------------------------------
  // END OF RUN
  // ---------------------------------------------------------------------------
  function automatic string verdict();
    if (failure != "") return failure;
    foreach (expected[line]) begin
      if (line >= LINES || entries[line] != expected[line])
        return $sformatf(
            "line %0d entered %0d times, expected %0d",
            line,
            line < LINES ? entries[line] : 0,
            expected[line]
        );
    end
    if (line_entries != 0 || expected.size() != 0)
      $display("interrupts: %0d line entries checked%s", line_entries, entry_counts());
    return "";
  endfunction

  function automatic string entry_counts();
    string text;
    text = "";
    for (int unsigned n = 0; n < LINES; n++)
    if (entries[n] != 0) text = {text, $sformatf(", line %0d: %0d", n, entries[n])};
    return text;
  endfunction

endmodule
