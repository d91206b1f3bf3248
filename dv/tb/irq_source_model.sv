// Interrupt sources, changing the lines at random points of the clock period.
module irq_source_model #(
    parameter int unsigned LINES = 32,
    parameter int unsigned DTCM_WORDS = 32768,
    parameter int unsigned CORE = 0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  hii_pkg::trace_t             trace_i,
    input  logic                        arvalid_i,
    input  logic                        arready_i,
    input  logic            [      3:0] arid_i,
    input  logic            [     31:0] araddr_i,
    output logic            [LINES-1:0] irq_o
);

  import hii_pkg::*;

  // Programs drive the lines through DTCM words, taken when the store retires. RaiseWord holds
  // the line in bits 5:0, a pulse in bit 6 and a delay in cycles in bits 15:8. A pulse drops
  // after the width last written to WidthWord, and a held line when AckBase + line is written,
  // which handlers of level lines do before their reti. The words sit at the top of the DTCM
  // (0x7F80, 0x7FC0 and 0x7FC1 at 64 KB).
  localparam int unsigned AckBase = DTCM_WORDS - 'h80;
  localparam int unsigned RaiseWord = DTCM_WORDS - 'h40;
  localparam int unsigned WidthWord = DTCM_WORDS - 'h3F;
  localparam int unsigned ClockPeriod = 10;
  localparam int unsigned DefaultWidth = 3;
  localparam int unsigned MaxHold = 2000;  // a held line that nobody acknowledges drops
  localparam logic [3:0] LoadId = 4'd1 | 4'(CORE << 2);  // the core's external loads
  localparam logic [DmemCheckWidth+15:0] TwoBits = 'h3;  // an uncorrectable DTCM word

  typedef enum logic [1:0] {
    ActRaise,
    ActDrop
  } action_e;

  typedef struct {
    bit          nmi;    // the error NMI through a DMA read of an uncorrectable DTCM word
    int unsigned line;   // the line, or that DTCM word address for the error NMI
    logic [31:0] addr;   // AXI byte address of the load's read
    int unsigned nth;    // the read of that address that raises the line
    int unsigned width;  // cycles until the line drops, 0 for a line held until acknowledged
    int unsigned seen;
    bit          fired;
  } bus_trigger_t;

  typedef struct {
    longint unsigned at;          // cycle count at which the change is made
    int unsigned     line;
    action_e         action;
    int unsigned     generation;  // time-out of one held raise, 0 for other drops
  } change_t;

  logic            [LINES-1:0] lines;
  change_t                     planned                    [    $];
  longint unsigned             now = 0;
  longint unsigned             raised_at                  [LINES];
  int unsigned                 pulse_width = DefaultWidth;
  int unsigned                 random_rate = 0;
  int unsigned                 random_lines = LINES;
  longint unsigned             random_start = 0;
  int unsigned                 fixed_offset = 0;
  bit                          show = 0;
  int unsigned                 rises                      [LINES];
  int unsigned                 generation                 [LINES];
  bit                          options_read = 0;
  bus_trigger_t                triggers                   [    $];
  string                       option_error = "";

  assign irq_o = lines;

  initial begin
    lines = '0;
    foreach (raised_at[n]) raised_at[n] = 0;
    foreach (rises[n]) rises[n] = 0;
    foreach (generation[n]) generation[n] = 0;
    show = $test$plusargs("irq_trace");
  end

  // Plusargs or the program's bench options, read once the bench runs. irq_random=RATE starts
  // an event on one of the lowest irq_random_lines lines with probability RATE/1000 a cycle from
  // cycle irq_random_start on. irq_offset=N puts every change N time units after the clock edge
  // instead of a random point, and +irq_trace prints each change with the cycle that samples it.
  function automatic void read_options();
    string value;
    options_read = 1;
    if (tb_top.bench_option("irq_random", value)) void'($sscanf(value, "%d", random_rate));
    if (tb_top.bench_option("irq_random_lines", value)) void'($sscanf(value, "%d", random_lines));
    if (tb_top.bench_option("irq_random_start", value)) void'($sscanf(value, "%d", random_start));
    if (tb_top.bench_option("irq_offset", value)) void'($sscanf(value, "%d", fixed_offset));
    if (random_lines == 0 || random_lines > LINES) random_lines = LINES;
    if (tb_top.bench_option(CORE == 0 ? "irq_on_ar" : $sformatf("irq_on_ar_core%0d", CORE), value))
      read_triggers(value);
    tb_top.trigger_verdicts[CORE] = verdict();
  endfunction

  // irq_on_ar=LINE:ADDR:NTH:WIDTH,... (irq_on_ar_coreK for core K) raises LINE in the cycle of the AR handshake of this
  // core's NTH external load at AXI byte address ADDR (hexadecimal), for WIDTH cycles or, with
  // a WIDTH of 0, until the program acknowledges it. An item nmi:ADDR:NTH:WORD flips two data
  // bits of DTCM word WORD (hexadecimal) at that handshake and reads the word by DMA, which
  // requests the error NMI, then flips the bits back.
  function automatic void read_triggers(string value);
    int start;
    int fields;
    bus_trigger_t trigger;
    string item;
    start = 0;
    for (int i = 0; i <= value.len(); i++) begin
      if (i == value.len() || value[i] == ",") begin
        item = value.substr(start, i - 1);
        trigger.nmi = item.len() > 4 && item.substr(0, 3) == "nmi:";
        trigger.width = 0;
        if (trigger.nmi) begin
          item   = item.substr(4, item.len() - 1);
          fields = $sscanf(item, "%h:%d:%h", trigger.addr, trigger.nth, trigger.line);
          if (fields != 3 || trigger.line >= DTCM_WORDS || trigger.nth == 0)
            option_error = $sformatf("irq_on_ar: item nmi:%s does not parse", item);
        end else begin
          fields =
              $sscanf(item, "%d:%h:%d:%d", trigger.line, trigger.addr, trigger.nth, trigger.width);
          if (fields != 4 || trigger.line >= LINES || trigger.nth == 0)
            option_error = $sformatf("irq_on_ar: item %s does not parse", item);
        end
        trigger.seen  = 0;
        trigger.fired = 0;
        triggers.push_back(trigger);
        start = i + 1;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // CHANGES INSIDE THE PERIOD
  // ---------------------------------------------------------------------------
  function automatic int unsigned offset();
    if (fixed_offset >= 1 && fixed_offset < ClockPeriod) return fixed_offset;
    return $urandom_range(1, ClockPeriod - 1);
  endfunction

  task automatic change_line(int unsigned line, bit value);
    int unsigned delay;
    delay = offset();
    fork
      begin
        longint unsigned sampled;
        // the offset is never zero
        /* verilator lint_off ZERODLY */
        #(delay);
        /* verilator lint_on ZERODLY */
        // the bench counted this period's cycle at its edge, and the next edge samples the line
        sampled = tb_top.cycle + 1;
        if (rst_ni && lines[line] != value) begin
          lines[line] = value;
          if (value) begin
            raised_at[line] = sampled;
            rises[line]++;
          end
          if (show) $display("irq %0d: line %0d %s", sampled, line, value ? "rise" : "fall");
        end
      end
    join_none
  endtask

  function automatic void plan(longint unsigned at, int unsigned line, action_e action,
                               int unsigned drop_of);
    change_t change;
    change.at = at;
    change.line = line;
    change.action = action;
    change.generation = drop_of;
    planned.push_back(change);
  endfunction

  // Raise now or later. A pulse plans its drop, and a held line a time-out that a later raise of
  // the line makes void.
  function automatic void raise_line(int unsigned line, int unsigned delay, bit pulse,
                                     int unsigned width);
    int unsigned span;
    if (line >= LINES) return;
    span = (width == 0) ? 1 : width;
    generation[line]++;
    plan(now + longint'(delay), line, ActRaise, 0);
    if (pulse) plan(now + longint'(delay) + longint'(span), line, ActDrop, 0);
    else plan(now + longint'(delay) + longint'(MaxHold), line, ActDrop, generation[line]);
  endfunction

  // ---------------------------------------------------------------------------
  // PROGRAM COMMANDS FROM THE TRACE
  // ---------------------------------------------------------------------------
  function automatic void command(int unsigned addr, logic [15:0] data);
    if (addr == RaiseWord) raise_line(int'(data[5:0]), int'(data[15:8]), data[6], pulse_width);
    else if (addr == WidthWord) pulse_width = int'(data);
    else if (addr >= AckBase && addr < AckBase + LINES) plan(now, addr - AckBase, ActDrop, 0);
  endfunction

  // ---------------------------------------------------------------------------
  // RANDOM SCHEDULE
  // ---------------------------------------------------------------------------
  function automatic void random_event();
    int unsigned count;
    int unsigned kind;
    int unsigned line;
    count = ($urandom_range(0, 9) == 0) ? $urandom_range(2, 4) : 1;
    kind  = $urandom_range(0, 9);
    for (int i = 0; i < int'(count); i++) begin
      line = $urandom_range(0, random_lines - 1);
      if (lines[line]) continue;
      if (kind < 4) raise_line(line, 0, 1, $urandom_range(1, 6));
      else if (kind < 8) raise_line(line, 0, 0, 0);
      else raise_line(line, 0, 1, $urandom_range(1, 40));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // BUS EVENTS
  // ---------------------------------------------------------------------------
  // Sampled after the falling edge, where the handshake is stable, so the next rising edge
  // samples the line
  always @(negedge clk_i) begin
    #1;
    if (rst_ni && arvalid_i && arready_i && arid_i == LoadId) begin
      foreach (triggers[t]) begin
        if (triggers[t].fired || triggers[t].addr != araddr_i) continue;
        triggers[t].seen++;
        if (triggers[t].seen == triggers[t].nth) begin
          triggers[t].fired = 1;
          tb_top.trigger_verdicts[CORE] = verdict();
          if (triggers[t].nmi) read_bad_word(triggers[t].line);
          else raise_on_bus(triggers[t].line, triggers[t].width);
        end
      end
    end
  end

  function automatic void raise_on_bus(int unsigned line, int unsigned width);
    generation[line]++;
    if (!lines[line]) begin
      lines[line] = 1'b1;
      raised_at[line] = tb_top.cycle + 1;
      rises[line]++;
    end
    if (show) $display("irq %0d: line %0d rise on the read of the bus", tb_top.cycle + 1, line);
    if (width != 0) plan(now + longint'(width), line, ActDrop, 0);
    else plan(now + longint'(MaxHold), line, ActDrop, generation[line]);
  endfunction

  task automatic read_bad_word(int unsigned word);
    fork
      begin
        logic [31:0] data;
        logic [ 1:0] resp;
        tb_top.flip_dtcm_bits(word, TwoBits);
        tb_top.dtcm_poisoned[word] = 1;
        tb_top.u_dma.read32(SlvDtcmBase + 32'(2 * (word & ~32'd1)), data, resp);
        if (show)
          $display("irq %0d: DMA read of DTCM word %04h answered %0d", tb_top.cycle, word, resp);
        tb_top.dtcm_poisoned.delete(word);
        tb_top.flip_dtcm_bits(word, TwoBits);
      end
    join_none
  endtask

  // Empty when every bus trigger met its read
  function automatic string verdict();
    if (option_error != "") return option_error;
    foreach (triggers[t]) begin
      if (!triggers[t].fired)
        return $sformatf(
            "irq_on_ar: %s %0h waited for read %0d of %08h, the bus made %0d",
            triggers[t].nmi ? "the NMI of DTCM word" : "line",
            triggers[t].line,
            triggers[t].nth,
            triggers[t].addr,
            triggers[t].seen
        );
    end
    return "";
  endfunction

  // ---------------------------------------------------------------------------
  // CYCLE
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      planned.delete();
      pulse_width = DefaultWidth;
      if (lines != '0) lines = '0;
    end else begin
      if (!options_read && tb_top.running) read_options();
      now++;
      if (trace_i.valid && trace_i.fault == FaultNone) begin
        for (int i = 0; i < TraceMemWrites; i++) begin
          if (trace_i.mems[i].valid) command(int'(trace_i.mems[i].addr), trace_i.mems[i].data);
        end
      end
      if (random_rate != 0 && now >= random_start && $urandom_range(0, 999) < random_rate)
        random_event();
      for (int i = 0; i < planned.size(); i++) begin
        if (planned[i].at <= now) begin
          if (planned[i].generation == 0 || planned[i].generation == generation[planned[i].line])
            change_line(planned[i].line, planned[i].action == ActRaise);
          planned.delete(i);
          i--;
        end
      end
    end
  end

  // Cycle whose clock edge first sampled the last rise of a line, 0 if it never rose
  function automatic longint unsigned last_rise(int unsigned line);
    return (line < LINES) ? raised_at[line] : 0;
  endfunction

endmodule
