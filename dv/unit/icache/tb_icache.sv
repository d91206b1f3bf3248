// Instruction cache unit test: cache, AXI master and AXI memory model against a reference
// model of the cache contents.
module tb_icache #(
    parameter int unsigned ICACHE_KB = 8
);

  import hii_pkg::*;
  import hii_axi_pkg::*;

  localparam int unsigned Sets = ICACHE_KB * 1024 / 32;
  localparam int unsigned IndexWidth = $clog2(Sets);
  localparam int unsigned TagWidth = PcWidth - 4 - IndexWidth;
  localparam int unsigned EntryCodeWidth = TagWidth + 1 + 6;
  localparam int unsigned DataCodeWidth = 39;
  localparam int unsigned WayBytes = ICACHE_KB * 512;
  localparam int unsigned FlightDepth = 4;
  localparam pc_t CodeBase = 24'h10_0000;

  // ---------------------------------------------------------------------------
  // DUT, AXI MASTER AND MEMORY
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  ifetch_req_t fetch_req = '0;
  logic fetch_user = 1'b0;
  logic fetch_gnt;
  ifetch_rsp_t fetch_rsp;
  logic fetch_cancel = 1'b0;
  logic fetch_wait;
  logic inval = 1'b0;
  mmr_req_t mmr_req = '0;
  mmr_rsp_t mmr_rsp;
  axi_refill_req_t refill_req;
  logic refill_ready;
  axi_refill_rsp_t refill_rsp;
  err_event_t cache_event;
  err_event_t icctrl_event;
  axi_load_req_t load_req = '0;
  logic load_ready;
  axi_load_rsp_t load_rsp;
  axi_store_rsp_t store_rsp;
  err_event_t axi_event;

  axi_id_t awid, bid, arid, rid;
  axi_addr_t awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  logic awvalid, awready, wlast, wvalid, wready, bvalid, bready;
  logic arvalid, arready, rlast, rvalid, rready;
  axi_data_t wdata, rdata;
  axi_strb_t wstrb;

  hii_icache #(
      .ICACHE_KB(ICACHE_KB)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ram_rst_ni    (rst_n),
      .fetch_req_i   (fetch_req),
      .fetch_user_i  (fetch_user),
      .fetch_gnt_o   (fetch_gnt),
      .fetch_rsp_o   (fetch_rsp),
      .fetch_cancel_i(fetch_cancel),
      .fetch_wait_o  (fetch_wait),
      .inval_i       (inval),
      .mmr_req_i     (mmr_req),
      .mmr_rsp_o     (mmr_rsp),
      .refill_req_o  (refill_req),
      .refill_ready_i(refill_ready),
      .refill_rsp_i  (refill_rsp),
      .err_event_o   (cache_event),
      .cfg_event_o   (icctrl_event)
  );

  hii_axi_master u_axi (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .refill_req_i   (refill_req),
      .refill_ready_o (refill_ready),
      .refill_rsp_o   (refill_rsp),
      .load_req_i     (load_req),
      .load_ready_o   (load_ready),
      .load_rsp_o     (load_rsp),
      .store_req_i    ('0),
      .store_ready_o  (),
      .store_rsp_o    (store_rsp),
      .err_event_o    (axi_event),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready)
  );

  axi_mem_model #(
      .DATA_WIDTH(64)
  ) u_mem (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axi_awid_i   (awid),
      .s_axi_awaddr_i (awaddr),
      .s_axi_awlen_i  (awlen),
      .s_axi_awsize_i (awsize),
      .s_axi_awburst_i(awburst),
      .s_axi_awcache_i(awcache),
      .s_axi_awprot_i (awprot),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_wdata_i  (wdata),
      .s_axi_wstrb_i  (wstrb),
      .s_axi_wlast_i  (wlast),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wready_o (wready),
      .s_axi_bid_o    (bid),
      .s_axi_bresp_o  (bresp),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (bready),
      .s_axi_arid_i   (arid),
      .s_axi_araddr_i (araddr),
      .s_axi_arlen_i  (arlen),
      .s_axi_arsize_i (arsize),
      .s_axi_arburst_i(arburst),
      .s_axi_arcache_i(arcache),
      .s_axi_arprot_i (arprot),
      .s_axi_arvalid_i(arvalid),
      .s_axi_arready_o(arready),
      .s_axi_rid_o    (rid),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp),
      .s_axi_rlast_o  (rlast),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (rready)
  );

  // ---------------------------------------------------------------------------
  // RESULTS
  // ---------------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned failed = 0;
  string test_name = "";
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL [%s] cycle %0d: %s", test_name, cycle, message);
    end
  endfunction

  task automatic begin_test(string name);
    test_name = name;
    $display("cycle %0d: %s", cycle, name);
  endtask

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  // Lookups take effect in grant order. A miss installs its line, or cleans its row after
  // an error response, before the next lookup, so the model applies an install at the first
  // answer that finds both beats in the memory's beat log. A word of the line answered
  // before that comes from the refill's own data. Whether a word of a line that is not
  // installed was answered from that data or from a new refill depends on when its lookup
  // met the beats, so the model reads it from the refills on the bus.
  typedef struct {
    bit          valid;
    int unsigned tag;
    bit          broken;  // a flipped bit in the entry's code
  } ref_entry_t;

  typedef struct {
    bit          pending;
    int unsigned index;
    int unsigned victim;
    int unsigned tag;
    pc_t         line;
    pc_t         critical;     // half of the line the burst starts with
    pc_t         missed;
    bit          enable;
    bit          victim_last;  // the refilled line is the latest use of its set
  } ref_install_t;

  ref_entry_t ref_entry[Sets][2];
  bit ref_lru[Sets];
  logic [31:0] ref_data[Sets][2][4];
  bit ref_bad[Sets][2][4];
  bit ref_enable = 1'b0;
  bit ref_lock = 1'b0;
  ref_install_t ref_install;

  typedef struct {
    axi_addr_t addr;
    logic      user;
  } refill_t;

  refill_t exp_refills[$];
  err_event_t exp_events[$];
  err_event_t seen_events[$];
  int unsigned ar_next = 0;  // first unchecked entry of the memory's read log
  int unsigned beat_next = 0;  // first refill beat of the memory's beat log not yet used
  int unsigned hits = 0;
  int unsigned misses = 0;
  int unsigned bus_faults = 0;

  function automatic int unsigned index_of(pc_t addr);
    return (addr >> 4) % Sets;
  endfunction

  function automatic int unsigned tag_of(pc_t addr);
    return addr >> (4 + IndexWidth);
  endfunction

  function automatic axi_addr_t bus_addr(pc_t addr);
    return AxiProgBase | axi_addr_t'(addr);
  endfunction

  // Response of the next refill beat in the memory's beat log, which must be at addr
  function automatic logic [1:0] refill_beat(pc_t addr, bit last, bit take);
    axi_addr_t beat;
    beat = bus_addr({addr[PcWidth-1:3], 3'b000});
    for (int unsigned index = beat_next; index < u_mem.beat_log.size(); index++) begin
      if (u_mem.beat_log[index].id == IdRefill) begin
        check(u_mem.beat_log[index].addr == beat && u_mem.beat_log[index].last == last, $sformatf(
              "refill beat at %h, expected %h last %0d", u_mem.beat_log[index].addr, beat, last));
        if (take) beat_next = index + 1;
        return u_mem.beat_log[index].resp;
      end
    end
    check(0, $sformatf("no refill beat for %h", addr));
    return 2'b11;
  endfunction

  function automatic void ref_reset();
    for (int unsigned index = 0; index < Sets; index++) begin
      ref_entry[index][0] = '{valid: 0, tag: 0, broken: 0};
      ref_entry[index][1] = '{valid: 0, tag: 0, broken: 0};
      ref_lru[index] = 0;
    end
    ref_enable = 0;
    ref_lock = 0;
    ref_install.pending = 0;
  endfunction

  function automatic void ref_invalidate();
    for (int unsigned index = 0; index < Sets; index++) begin
      ref_entry[index][0] = '{valid: 0, tag: 0, broken: 0};
      ref_entry[index][1] = '{valid: 0, tag: 0, broken: 0};
    end
  endfunction

  // Refill beats of the pending install in the memory's beat log so far
  function automatic int unsigned fill_beats(output logic [1:0] first_resp,
                                             output logic [1:0] second_resp);
    int unsigned found;
    found = 0;
    first_resp = 2'b00;
    second_resp = 2'b00;
    for (int unsigned index = beat_next; index < u_mem.beat_log.size() && found < 2; index++) begin
      if (u_mem.beat_log[index].id == IdRefill) begin
        if (found == 0) first_resp = u_mem.beat_log[index].resp;
        else second_resp = u_mem.beat_log[index].resp;
        found++;
      end
    end
    return found;
  endfunction

  // A refill on the bus that the model has not asked for yet
  function automatic bit new_refill_seen();
    int unsigned seen;
    seen = 0;
    for (int unsigned index = ar_next; index < u_mem.read_log.size(); index++) begin
      if (u_mem.read_log[index].id == IdRefill) seen++;
    end
    return seen > exp_refills.size();
  endfunction

  function automatic bit in_fill_line(pc_t addr);
    return ref_install.pending && addr[PcWidth-1:4] == ref_install.line[PcWidth-1:4];
  endfunction

  function automatic void ref_finish_install();
    ref_install_t fill;
    logic [1:0] first_resp, second_resp;
    fill = ref_install;
    if (!fill.pending) return;
    ref_install.pending = 0;
    first_resp = refill_beat(fill.critical, 0, 1);
    second_resp = refill_beat(fill.critical ^ 8, 1, 1);
    if (!fill.enable) return;
    if (first_resp == 2'b00 && second_resp == 2'b00) begin
      ref_entry[fill.index][fill.victim] = '{valid: 1, tag: fill.tag, broken: 0};
      for (int unsigned word = 0; word < 4; word++) begin
        ref_data[fill.index][fill.victim][word] = u_mem.read_word(bus_addr(fill.line + 4 * word));
        ref_bad[fill.index][fill.victim][word]  = 0;
      end
      if (fill.victim_last) ref_lru[fill.index] = !fill.victim;
    end
    for (int unsigned way = 0; way < 2; way++) begin
      if (ref_entry[fill.index][way].broken) begin
        ref_entry[fill.index][way] = '{valid: 0, tag: 0, broken: 0};
      end
    end
  endfunction

  // Expected answer of one lookup
  function automatic void ref_lookup(pc_t addr, logic user, output logic [31:0] data,
                                     output fetch_err_e err, output bit from_bus);
    int unsigned index, tag, word, hit_way, victim;
    bit [1:0] usable, match;
    bit broken, data_fault;
    index = index_of(addr);
    tag   = tag_of(addr);
    word  = addr[3:2];
    for (int unsigned way = 0; way < 2; way++) begin
      usable[way] = ref_entry[index][way].valid && !ref_entry[index][way].broken;
      match[way]  = usable[way] && ref_entry[index][way].tag == tag;
    end
    broken = ref_entry[index][0].broken || ref_entry[index][1].broken;
    hit_way = match[1] ? 1 : 0;
    data_fault = match != 0 && ref_bad[index][hit_way][word];

    if (ref_enable && match != 0 && !broken && !data_fault) begin
      hits++;
      from_bus = 0;
      data = ref_data[index][hit_way][word];
      err = FetchOk;
      ref_lru[index] = !hit_way;
      return;
    end

    misses++;
    from_bus = 1;
    data = u_mem.read_word(bus_addr({addr[PcWidth-1:2], 2'b00}));
    err = refill_beat(addr, 0, 0) == 2'b00 ? FetchOk : FetchBus;
    if (ref_enable && (broken || data_fault)) begin
      exp_events.push_back('{valid: 1'b1, array: broken ? ArrTag : ArrData, kind: ErrCorrected,
                           bank: '0, addr: {addr[PcWidth-1:2], 2'b00}, syndrome: '0});
    end
    if (match != 0) victim = hit_way;
    else if (ref_lock) victim = 1;
    else if (!usable[0]) victim = 0;
    else if (!usable[1]) victim = 1;
    else victim = ref_lru[index];
    ref_install = '{
        pending: 1,
        index: index,
        victim: victim,
        tag: tag,
        line: {addr[PcWidth-1:4], 4'h0},
        critical: {addr[PcWidth-1:3], 3'b000},
        missed: {addr[PcWidth-1:2], 2'b00},
        enable: ref_enable,
        victim_last: 1
    };
    exp_refills.push_back('{addr: bus_addr({addr[PcWidth-1:3], 3'b000}), user: user});
  endfunction

  // Expected answer of one word, beside or after the pending install
  function automatic void ref_answer(pc_t addr, logic user, output logic [31:0] data,
                                     output fetch_err_e err, output string source);
    logic [1:0] first_resp, second_resp;
    int unsigned beats, index, tag, way;
    bit installs;
    bit from_bus;
    if (ref_install.pending) begin
      beats = fill_beats(first_resp, second_resp);
      installs = beats == 2 && first_resp == 2'b00 && second_resp == 2'b00 && ref_install.enable;
      if (in_fill_line(addr) && !installs && !new_refill_seen()) begin
        bit second_half;
        logic [1:0] resp;
        second_half = addr[3] != ref_install.critical[3];
        resp = second_half ? second_resp : first_resp;
        check(beats > 32'(second_half), $sformatf("%h answered before its beat", addr));
        check(addr == ref_install.missed || ref_install.enable && ref_enable &&
                first_resp == 2'b00 && resp == 2'b00, $sformatf(
              "%h answered from a refill that does not install its line", addr));
        ref_install.victim_last = 1;
        hits++;
        data = u_mem.read_word(bus_addr({addr[PcWidth-1:2], 2'b00}));
        err = resp == 2'b00 ? FetchOk : FetchBus;
        source = "refill data";
        return;
      end
      if (beats == 2 || in_fill_line(addr)) begin
        ref_finish_install();
      end
    end
    if (ref_install.pending) begin
      // beside the line: only a hit outside its victim way can be answered
      index = index_of(addr);
      tag = tag_of(addr);
      way = 2;
      for (int unsigned candidate = 0; candidate < 2; candidate++) begin
        if (ref_entry[index][candidate].valid && !ref_entry[index][candidate].broken &&
            ref_entry[index][candidate].tag == tag) begin
          way = candidate;
        end
      end
      check(way < 2 && !(index == ref_install.index && way == ref_install.victim), $sformatf(
            "%h answered beside a refill, expected it to wait", addr));
      if (index == ref_install.index && way < 2 && way != ref_install.victim) begin
        ref_install.victim_last = 0;
      end
      if (way >= 2) begin
        data = 'x;
        err = FetchOk;
        source = "wrong wait";
        return;
      end
    end
    ref_lookup(addr, user, data, err, from_bus);
    source = from_bus ? "miss" : "hit";
  endfunction

  // ---------------------------------------------------------------------------
  // FETCH DRIVER
  // ---------------------------------------------------------------------------
  // Like hii_fetch's cache port: a word address each cycle, up to four words in flight,
  // sequential runs and jumps, and a request that may change while it waits for a grant.
  typedef struct {
    bit marker;  // isync between older and younger grants
    pc_t addr;
    logic user;
    longint granted;
  } fetch_exp_t;

  fetch_exp_t exp_q[$];
  pc_t script[$];  // directed words, requested back to back
  bit drive = 0;
  int unsigned outstanding = 0;
  pc_t pc = CodeBase;
  int unsigned run_left = 0;

  // Random fetch knobs
  int unsigned p_idle = 10;
  int unsigned p_jump = 10;
  int unsigned p_straddle = 30;
  int unsigned p_isync = 0;  // per mille per cycle
  int unsigned p_user = 0;
  pc_t window_base = CodeBase;
  int unsigned window_sets = 64;  // lines in a run of consecutive sets
  int unsigned window_tags = 1;  // copies of that run, one way size apart
  int unsigned max_run = 24;

  // Measurement
  longint reset_release = -1;  // first cycle out of reset
  longint first_grant = -1;  // first grant after it
  bit measuring = 0;
  longint grant_log[$];
  longint answer_log[$];

  function automatic pc_t random_target();
    int unsigned pick;
    pc_t line;
    pick = $urandom_range(window_sets * window_tags - 1);
    line = window_base + pc_t'((pick % window_sets) * 16 + (pick / window_sets) * WayBytes);
    if (chance(p_straddle)) return line + 12;
    return line + pc_t'($urandom_range(3) * 4);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_req <= script.size() != 0 ? '{valid: 1'b1, addr: script[0]} : '0;
      inval <= 1'b0;
      exp_q.delete();
      outstanding = 0;
      run_left = 0;
      reset_release = -1;
      first_grant = -1;
    end else begin
      ifetch_req_t next;
      bit isync_now;

      // grant and answer of this cycle, a cancel dropping every word granted before it
      if (reset_release < 0) reset_release = cycle;
      if (fetch_cancel) begin
        exp_q = exp_q.find with (item.marker);
        outstanding = 0;
      end
      if (inval) begin
        exp_q.push_back('{marker: 1, addr: '0, user: 0, granted: cycle});
      end
      if (fetch_req.valid && fetch_gnt) begin
        exp_q.push_back('{marker: 0, addr: fetch_req.addr, user: fetch_user, granted: cycle});
        outstanding++;
        if (first_grant < 0) first_grant = cycle;
        if (measuring) grant_log.push_back(cycle);
        if (script.size() != 0 && script[0] == fetch_req.addr) begin
          void'(script.pop_front());
        end else begin
          pc = fetch_req.addr + 4;
          if (run_left != 0) run_left--;
        end
      end
      if (fetch_rsp.valid && !fetch_cancel) begin
        check(outstanding != 0, "answer without a granted request");
        if (outstanding != 0) outstanding--;
        if (measuring) answer_log.push_back(cycle);
      end

      // next request
      next = '0;
      isync_now = drive && script.size() == 0 && $urandom_range(999) < p_isync;
      if (script.size() != 0 && script[0] == '0) begin
        void'(script.pop_front());
      end else if (script.size() != 0) begin
        if (outstanding < FlightDepth) next = '{valid: 1'b1, addr: script[0]};
      end else if (drive) begin
        if (isync_now || run_left == 0 || chance(p_jump)) begin
          pc = random_target();
          run_left = $urandom_range(1, max_run);
          if (chance(p_user)) fetch_user <= !fetch_user;
        end
        if (outstanding < FlightDepth && !chance(p_idle)) next = '{valid: 1'b1, addr: pc};
      end
      fetch_req <= next;
      inval <= isync_now;
    end
  end

  // ---------------------------------------------------------------------------
  // ANSWER CHECK
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && fetch_rsp.valid && !fetch_cancel) begin
      fetch_exp_t entry;
      logic [31:0] data;
      fetch_err_e err;
      bit from_bus;
      string source;

      while (exp_q.size() != 0 && exp_q[0].marker) begin
        void'(exp_q.pop_front());
        ref_finish_install();
        ref_invalidate();
      end
      check(exp_q.size() != 0, "answer without an expected word");
      if (exp_q.size() != 0) begin
        entry = exp_q.pop_front();
        ref_answer(entry.addr, entry.user, data, err, source);
        check(fetch_rsp.err == err, $sformatf(
              "%s %h: err %s, expected %s", source, entry.addr, fetch_rsp.err.name(), err.name()));
        if (err == FetchOk) begin
          check(fetch_rsp.data == data, $sformatf(
                "%s %h: data %h, expected %h", source, entry.addr, fetch_rsp.data, data));
        end else begin
          bus_faults++;
        end
      end
    end
  end

  // Cases the random phases must reach
  int unsigned tag_events = 0;
  int unsigned data_events = 0;
  int unsigned replays = 0;
  int unsigned isync_in_refill = 0;
  int unsigned victim_waits = 0;  // half-written victim hit
  int unsigned claims = 0;
  int unsigned line_answers = 0;
  bit refill_open = 0;  // refill on the bus

  always @(posedge clk) begin
    if (rst_n && cache_event.valid) begin
      seen_events.push_back(cache_event);
      if (cache_event.array == ArrTag) tag_events++;
      if (cache_event.array == ArrData) data_events++;
    end
    if (rst_n && u_dut.issue_replay) replays++;
    if (rst_n && u_dut.beside && u_dut.victim_hit && !u_dut.s1_in_line &&
        u_dut.word_pending_q != '1 && u_dut.beats_q == 2'd2) begin
      victim_waits++;
    end
    if (rst_n && u_dut.claim) claims++;
    if (rst_n && u_dut.from_line && !fetch_cancel) line_answers++;
    if (rst_n && inval && (refill_req.valid || refill_open)) isync_in_refill++;
    if (!rst_n || (refill_rsp.valid && refill_rsp.last)) refill_open = 0;
    else if (refill_req.valid && refill_ready) refill_open = 1;
    if (!rst_n) begin
      check(!arvalid && !awvalid && !wvalid, "AXI valid during reset");
    end
  end

  // Background loads on ID 1 share the read channels with the refills
  int unsigned p_load = 0;
  int unsigned loads_done = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_req <= '0;
    end else begin
      axi_load_req_t next;
      next = load_req;
      if (load_req.valid && load_ready) next.valid = 1'b0;
      if (!next.valid && chance(p_load)) begin
        next = '{
            valid: 1'b1,
            addr: AxiDataBase + axi_addr_t'($urandom_range(4095) * 4),
            wide: 1'b1,
            user: 1'b0
        };
      end
      load_req <= next;
      if (load_rsp.valid) loads_done++;
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKPOINTS
  // ---------------------------------------------------------------------------
  // Stop fetching, wait for every answer and for the cache to be idle, then compare the
  // refills and error events with the model.
  task automatic drain(string where);
    int unsigned waited;
    drive  = 0;
    waited = 0;
    while ((outstanding != 0 || script.size() != 0 || fetch_req.valid || inval || !fetch_gnt ||
            refill_req.valid || refill_open) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 20000, $sformatf("%s: fetch did not drain (%0d in flight)", where, outstanding));
    // the line is written in the free cycles that follow
    repeat (8) @(posedge clk);
    ref_finish_install();
    while (exp_q.size() != 0 && exp_q[0].marker) begin
      void'(exp_q.pop_front());
      ref_invalidate();
    end
    check(exp_q.size() == 0, $sformatf("%s: %0d expected words left", where, exp_q.size()));
    check_refills(where);
    check_events(where);
  endtask

  task automatic check_refills(string where);
    int unsigned seen;
    seen = 0;
    for (; ar_next < u_mem.read_log.size(); ar_next++) begin
      if (u_mem.read_log[ar_next].id != IdRefill) continue;
      seen++;
      check(exp_refills.size() != 0, $sformatf(
            "%s: refill of %h not expected", where, u_mem.read_log[ar_next].addr));
      if (exp_refills.size() != 0) begin
        refill_t refill;
        refill = exp_refills.pop_front();
        check(u_mem.read_log[ar_next].addr == refill.addr, $sformatf(
              "%s: refill at %h, expected %h", where, u_mem.read_log[ar_next].addr, refill.addr));
        check(
            u_mem.read_log[ar_next].len == 8'd1 && u_mem.read_log[ar_next].size == 3'd3 &&
              u_mem.read_log[ar_next].burst == 2'b10,
            "refill is one 2-beat 64-bit WRAP burst");
        check(u_mem.read_log[ar_next].cache == 4'b0010, "refill ARCACHE");
        check(u_mem.read_log[ar_next].prot == {1'b1, 1'b0, !refill.user}, "refill ARPROT");
      end
    end
    check(exp_refills.size() == 0, $sformatf(
          "%s: %0d expected refills missing", where, exp_refills.size()));
    exp_refills.delete();
  endtask

  task automatic check_events(string where);
    check(seen_events.size() == exp_events.size(), $sformatf(
          "%s: %0d error events, expected %0d", where, seen_events.size(), exp_events.size()));
    for (int index = 0; index < seen_events.size() && index < exp_events.size(); index++) begin
      check(
          seen_events[index].array == exp_events[index].array &&
            seen_events[index].kind == ErrCorrected &&
            seen_events[index].addr == exp_events[index].addr &&
            seen_events[index].syndrome != '0,
          $sformatf(
          "%s: event %s at %h, expected %s at %h",
          where,
          seen_events[index].array.name(),
          seen_events[index].addr,
          exp_events[index].array.name(),
          exp_events[index].addr
          ));
    end
    seen_events.delete();
    exp_events.delete();
  endtask

  // Refills on the bus so far
  int unsigned refill_ars = 0;
  longint beat_cycles[$];
  longint request_cycles[$];

  always @(posedge clk) begin
    if (rst_n && arvalid && arready && arid == IdRefill) refill_ars++;
    if (rst_n && measuring && refill_rsp.valid) beat_cycles.push_back(cycle);
    if (rst_n && measuring && refill_req.valid && refill_ready) request_cycles.push_back(cycle);
  end

  function automatic int unsigned refill_count();
    return refill_ars;
  endfunction

  task automatic run_random(int unsigned cycles);
    drive = 1;
    repeat (cycles) @(posedge clk);
    drain(test_name);
  endtask

  task automatic fetch_words(pc_t words[$]);
    foreach (words[index]) script.push_back(words[index]);
    drain(test_name);
  endtask

  function automatic void add_line(ref pc_t words[$], input pc_t line);
    for (int unsigned word = 0; word < 4; word++) words.push_back(line + pc_t'(4 * word));
  endfunction

  // ---------------------------------------------------------------------------
  // ICCTRL, ISYNC AND RESET
  // ---------------------------------------------------------------------------
  task automatic write_ctrl(logic [1:0] value);
    @(negedge clk);
    mmr_req = '{
        valid: 1'b1,
        write: 1'b1,
        pair: 1'b0,
        addr: MmrCacheBase,
        wdata: word_t'(value),
        wdata_hi: '0,
        user: 1'b0
    };
    @(negedge clk);
    mmr_req = '{
        valid: 1'b1,
        write: 1'b0,
        pair: 1'b0,
        addr: MmrCacheBase,
        wdata: '0,
        wdata_hi: '0,
        user: 1'b0
    };
    #1
      check(
          mmr_rsp.rdata == word_t'(value),
          $sformatf(
              "ICCTRL reads %h after writing %h", mmr_rsp.rdata, value
          ));
    @(negedge clk);
    mmr_req = '0;
    ref_enable = value[1];
    ref_lock = value[0];
  endtask

  task automatic isync();
    @(negedge clk);
    inval = 1'b1;
    @(negedge clk);
    inval = 1'b0;
    drain("isync");
  endtask

  // A first word, when given, is requested from the first cycle out of reset
  task automatic apply_reset(int unsigned cycles, bit first_fetch = 0, pc_t first_word = '0);
    @(negedge clk);
    rst_n = 1'b0;
    drive = 0;
    repeat (cycles) @(negedge clk);
    ref_reset();
    exp_refills.delete();
    exp_events.delete();
    seen_events.delete();
    script.delete();
    if (first_fetch) script.push_back(first_word);
    @(negedge clk);
    ar_next = u_mem.read_log.size();
    beat_next = u_mem.beat_log.size();
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // FAULT INJECTION
  // ---------------------------------------------------------------------------
  function automatic int unsigned way_holding(pc_t addr);
    for (int unsigned way = 0; way < 2; way++) begin
      if (ref_entry[index_of(
              addr
          )][way].valid && ref_entry[index_of(
              addr
          )][way].tag == tag_of(
              addr
          )) begin
        return way;
      end
    end
    return 2;
  endfunction

  // Flip bits of one way's entry in a tag row
  function automatic void flip_tag(pc_t addr, int unsigned way, int unsigned bits);
    int unsigned index, first, second;
    index = index_of(addr);
    if (ref_entry[index][way].broken) return;
    first = $urandom_range(EntryCodeWidth - 1);
    second = (first + 1 + $urandom_range(EntryCodeWidth - 2)) % EntryCodeWidth;
    u_dut.u_tag.mem_q[index][way*EntryCodeWidth+first] =
        !u_dut.u_tag.mem_q[index][way*EntryCodeWidth+first];
    if (bits == 2) begin
      u_dut.u_tag.mem_q[index][way*EntryCodeWidth+second] =
          !u_dut.u_tag.mem_q[index][way*EntryCodeWidth+second];
    end
    ref_entry[index][way].broken = 1;
  endfunction

  function automatic void flip_data(pc_t addr, int unsigned way, int unsigned bits);
    int unsigned row, first, second;
    row = index_of(addr) * 4 + addr[3:2];
    if (ref_bad[index_of(addr)][way][addr[3:2]]) return;
    first  = $urandom_range(DataCodeWidth - 1);
    second = (first + 1 + $urandom_range(DataCodeWidth - 2)) % DataCodeWidth;
    if (way == 0) begin
      u_dut.gen_way[0].u_data.mem_q[row][first] = !u_dut.gen_way[0].u_data.mem_q[row][first];
      if (bits == 2) begin
        u_dut.gen_way[0].u_data.mem_q[row][second] = !u_dut.gen_way[0].u_data.mem_q[row][second];
      end
    end else begin
      u_dut.gen_way[1].u_data.mem_q[row][first] = !u_dut.gen_way[1].u_data.mem_q[row][first];
      if (bits == 2) begin
        u_dut.gen_way[1].u_data.mem_q[row][second] = !u_dut.gen_way[1].u_data.mem_q[row][second];
      end
    end
    ref_bad[index_of(addr)][way][addr[3:2]] = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic test_reset_sweep();
    begin_test("sweep after reset, fetch in the first cycle");
    apply_reset(3, 1, CodeBase + 24'h40);
    drain(test_name);
    check(first_grant - reset_release == Sets, $sformatf(
          "first fetch held off %0d cycles, the sweep takes %0d", first_grant - reset_release, Sets
          ));
    check(misses == 1, "the first fetch misses");
  endtask

  task automatic test_random_hits(int unsigned cycles);
    begin_test("random fetch in a window that fits");
    write_ctrl(2'b10);
    isync();
    window_base = CodeBase + 24'h1000;
    window_sets = 64;
    window_tags = 2;
    run_random(cycles);
    check(hits > misses, $sformatf("%0d hits, %0d misses", hits, misses));
  endtask

  task automatic test_throughput();
    pc_t words[$];
    int unsigned count;
    begin_test("hit throughput, sequential and line-crossing");
    window_base = CodeBase + 24'h2_0000;
    for (int unsigned line = 0; line < 32; line++) add_line(words, window_base + 16 * line);
    fetch_words(words);
    count = refill_count();
    measuring = 1;
    grant_log.delete();
    answer_log.delete();
    fetch_words(words);
    measuring = 0;
    check(grant_log.size() == 128 && answer_log.size() == 128, "every word answered");
    check(grant_log[$] - grant_log[0] == 127, $sformatf(
          "128 sequential words granted in %0d cycles", grant_log[$] - grant_log[0] + 1));
    check(answer_log[$] - answer_log[0] == 127, $sformatf(
          "128 sequential words answered in %0d cycles", answer_log[$] - answer_log[0] + 1));
    check(answer_log[0] - grant_log[0] == 2, $sformatf(
          "hit answered %0d cycles after its grant", answer_log[0] - grant_log[0]));
    check(refill_count() == count, "no refill on resident lines");

    // last word of a line, then the next line, at random lines
    words.delete();
    for (int unsigned jump = 0; jump < 40; jump++) begin
      pc_t target;
      target = window_base + 16 * $urandom_range(30) + 12;
      words.push_back(target);
      words.push_back(target + 4);
      words.push_back(target + 8);
    end
    measuring = 1;
    grant_log.delete();
    answer_log.delete();
    fetch_words(words);
    measuring = 0;
    check(answer_log.size() == 120 && answer_log[$] - answer_log[0] == 119, $sformatf(
          "120 line-crossing words answered in %0d cycles", answer_log[$] - answer_log[0] + 1));
    $display("hit throughput: 120 line-crossing words answered in %0d cycles",
             answer_log[$] - answer_log[0] + 1);
  endtask

  task automatic test_conflicts(int unsigned cycles);
    begin_test("conflict misses, six tags on four sets");
    window_base = CodeBase + 24'h4_0000;
    window_sets = 4;
    window_tags = 6;
    p_straddle  = 10;
    run_random(cycles);
    p_straddle = 30;
  endtask

  task automatic test_lock();
    pc_t locked[$];
    pc_t thrash[$];
    int unsigned count;
    begin_test("locked way 0 survives thrashing");
    write_ctrl(2'b10);
    isync();
    for (int unsigned line = 0; line < 8; line++)
      add_line(locked, CodeBase + 24'h8_0000 + 16 * line);
    fetch_words(locked);
    write_ctrl(2'b11);
    for (int unsigned pass = 0; pass < 3; pass++) begin
      for (int unsigned copy = 1; copy <= 4; copy++) begin
        for (int unsigned line = 0; line < 8; line++) begin
          add_line(thrash, CodeBase + 24'h8_0000 + copy * WayBytes + 16 * line);
        end
      end
    end
    fetch_words(thrash);
    count = refill_count();
    fetch_words(locked);
    check(refill_count() == count, "locked lines still hit after thrashing");
    for (int unsigned line = 0; line < 8; line++) begin
      check(way_holding(CodeBase + 24'h8_0000 + 16 * line) == 0, "locked line in way 0");
    end

    // isync also empties the locked way
    isync();
    count = refill_count();
    fetch_words(locked);
    check(refill_count() == count + 8, $sformatf(
          "%0d refills after isync, expected 8", refill_count() - count));
    write_ctrl(2'b10);
  endtask

  task automatic test_disable();
    pc_t words[$];
    int unsigned count;
    begin_test("disabled cache installs nothing");
    write_ctrl(2'b00);
    for (int unsigned line = 0; line < 4; line++)
      add_line(words, CodeBase + 24'h9_0000 + 16 * line);
    count = refill_count();
    fetch_words(words);
    check(refill_count() == count + 16, "every word refilled while disabled");
    write_ctrl(2'b10);
    count = refill_count();
    fetch_words(words);
    check(refill_count() == count + 4, "lines fetched while disabled were not installed");
  endtask

  // ICCTRL upset by hierarchy: the cache acts as disabled with the lock clear until a write
  int unsigned icctrl_events = 0;
  logic [23:0] icctrl_event_addr = '0;

  always @(posedge clk) begin
    if (rst_n && icctrl_event.valid) begin
      icctrl_events++;
      icctrl_event_addr = icctrl_event.addr;
      check(icctrl_event.array == ArrIcctrl && icctrl_event.kind == ErrParity &&
              icctrl_event.syndrome == '0, "ICCTRL event source, kind or syndrome");
    end
  end

  task automatic test_icctrl_parity();
    pc_t words[$];
    int unsigned count;
    int unsigned events_before;
    begin_test("ICCTRL with bad parity acts as disabled");
    write_ctrl(2'b11);
    isync();
    for (int unsigned line = 0; line < 4; line++)
      add_line(words, CodeBase + 24'hA_0000 + 16 * line);
    fetch_words(words);
    count = refill_count();
    fetch_words(words);
    check(refill_count() == count, "lines resident before the upset");

    @(negedge clk);
    events_before = icctrl_events;
    u_dut.ctrl_par_q = !u_dut.ctrl_par_q;
    ref_enable = 0;
    ref_lock = 0;
    repeat (4) @(negedge clk);
    check(icctrl_events == events_before + 1 && icctrl_event_addr == 24'(MmrCacheBase), $sformatf(
          "%0d ICCTRL events at %06h after one upset", icctrl_events - events_before,
          icctrl_event_addr));
    count = refill_count();
    fetch_words(words);
    check(refill_count() == count + 16, $sformatf(
          "%0d refills for 16 resident words while ICCTRL is bad", refill_count() - count));

    // a write gives good parity, and the tags kept meanwhile hit again
    write_ctrl(2'b10);
    count = refill_count();
    fetch_words(words);
    check(refill_count() == count, "resident lines missed after ICCTRL was rewritten");
    check(icctrl_events == events_before + 1, "ICCTRL event after the rewrite");
  endtask

  task automatic test_stale_code();
    pc_t words[$];
    int unsigned count;
    begin_test("changed code: stale until isync, new after it");
    for (int unsigned line = 0; line < 8; line++)
      add_line(words, CodeBase + 24'hA_0000 + 16 * line);
    fetch_words(words);
    foreach (words[index]) u_mem.write_word(bus_addr(words[index]), $urandom());
    count = refill_count();
    fetch_words(words);
    check(refill_count() == count, "resident lines keep hitting before isync");
    isync();
    fetch_words(words);
    check(refill_count() == count + 8, "every line refetched after isync");
  endtask

  task automatic test_isync_in_flight(int unsigned cycles);
    begin_test("isync pulses among fetches");
    window_base = CodeBase + 24'hA_0000;
    window_sets = 16;
    window_tags = 2;
    p_isync = 15;
    run_random(cycles);
    p_isync = 0;
  endtask

  // The missed word is cancelled while its refill waits on the bus. Resident words are then
  // answered at full rate before the refill data arrives, and a word of the refilled line
  // waits for the line and hits.
  task automatic test_cancel_background();
    pc_t resident[$];
    pc_t refilled[$];
    pc_t missed;
    int unsigned count, beats, waited;
    longint cancelled;
    begin_test("hits beside a cancelled refill");
    write_ctrl(2'b10);
    isync();
    for (int unsigned line = 0; line < 4; line++)
      add_line(resident, CodeBase + 24'hE_0000 + 16 * line);
    fetch_words(resident);
    missed = CodeBase + 24'hE_0100 + 24'h4;
    u_mem.latency_min = 40;
    u_mem.latency_max = 40;
    count = refill_count();
    beats = u_mem.beat_log.size();

    script.push_back(missed);
    waited = 0;
    while (!fetch_wait && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    check(fetch_wait, "the missed word waits for its refill");
    @(negedge clk);
    fetch_cancel = 1'b1;
    cancelled = cycle;
    @(negedge clk);
    fetch_cancel = 1'b0;

    measuring = 1;
    grant_log.delete();
    answer_log.delete();
    foreach (resident[index]) script.push_back(resident[index]);
    waited = 0;
    while ((script.size() != 0 || outstanding != 0) && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    measuring = 0;
    check(grant_log.size() == 16 && answer_log.size() == 16, $sformatf(
          "%0d of 16 resident words answered", answer_log.size()));
    if (grant_log.size() == 16 && answer_log.size() == 16) begin
      check(grant_log[0] - cancelled <= 2, $sformatf(
            "first resident word granted %0d cycles after the cancel", grant_log[0] - cancelled));
      check(answer_log[$] - grant_log[0] == 17, $sformatf(
            "16 resident words answered %0d cycles after the first grant",
            answer_log[$] - grant_log[0]));
      $display("first resident word granted %0d cycles after the cancel",
               grant_log[0] - cancelled);
    end
    check(u_mem.beat_log.size() == beats, "resident words answered before the refill data");
    check(refill_count() == count + 1, "the cancelled miss refills its line");

    // the cancelled refill installs its line
    expect_refill(missed, 0);
    refilled.push_back(missed + 4);
    refilled.push_back(missed - 4);
    refilled.push_back(resident[0]);
    fetch_words(refilled);
    check(refill_count() == count + 1, "the words of the cancelled refill hit");
    u_mem.latency_min = 1;
    u_mem.latency_max = 12;
  endtask

  // The model learns of a refill whose missed word was cancelled here, because no answer
  // tells it, with the victim way that the set's lines give.
  function automatic void expect_refill(pc_t missed, int unsigned victim);
    ref_install = '{
        pending: 1,
        index: index_of(missed),
        victim: victim,
        tag: tag_of(missed),
        line: {missed[PcWidth-1:4], 4'h0},
        critical: {missed[PcWidth-1:3], 3'b000},
        missed: missed,
        enable: ref_enable,
        victim_last: 1
    };
    exp_refills.push_back('{addr: bus_addr({missed[PcWidth-1:3], 3'b000}), user: 0});
  endfunction

  // Request a word that misses, and cancel it once it waits for its refill
  task automatic cancel_miss(pc_t missed, int unsigned victim = 0);
    int unsigned waited;
    script.push_back(missed);
    waited = 0;
    while (!fetch_wait && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    check(fetch_wait, $sformatf("%h waits for its refill", missed));
    @(negedge clk);
    fetch_cancel = 1'b1;
    @(negedge clk);
    fetch_cancel = 1'b0;
    expect_refill(missed, victim);
  endtask

  task automatic wait_beats(int unsigned count);
    int unsigned seen, waited;
    seen = 0;
    waited = 0;
    while (seen < count && waited < 400) begin
      @(posedge clk);
      if (refill_rsp.valid) seen++;
      waited++;
    end
    check(seen == count, $sformatf("%0d of %0d refill beats arrived", seen, count));
  endtask

  task automatic start_measure();
    measuring = 1;
    grant_log.delete();
    answer_log.delete();
    beat_cycles.delete();
    request_cycles.delete();
  endtask

  // Every answer from first to last (all when last is 0) two cycles after its grant
  function automatic bit answers_steady(int unsigned first, int unsigned last = 0);
    if (grant_log.size() != answer_log.size()) return 0;
    if (last == 0) last = answer_log.size() - 1;
    for (int unsigned index = first; index <= last; index++) begin
      if (answer_log[index] - grant_log[index] != 2) return 0;
    end
    return 1;
  endfunction

  task automatic fill_resident(ref pc_t resident[$], input pc_t base, input int unsigned lines);
    resident.delete();
    for (int unsigned line = 0; line < lines; line++) add_line(resident, base + 16 * line);
    fetch_words(resident);
  endtask

  task automatic fixed_bus(int unsigned latency);
    u_mem.latency_min = latency;
    u_mem.latency_max = latency;
    u_mem.r_valid_pct = 100;
  endtask

  task automatic default_bus();
    u_mem.latency_min = 1;
    u_mem.latency_max = 12;
    u_mem.r_valid_pct = 80;
  endtask

  // After the missed word's answer, resident words are granted beside the rest of the
  // refill and answered two cycles after their grants, while the line is written in the
  // cycles they leave free or after them
  task automatic test_beside_refill();
    pc_t resident[$];
    pc_t words[$];
    pc_t missed;
    int unsigned count;
    begin_test("hits beside the rest of a refill and its line write");
    write_ctrl(2'b10);
    isync();
    fill_resident(resident, CodeBase + 24'hF_0000, 4);
    fixed_bus(10);
    for (int unsigned round = 0; round < 2; round++) begin
      missed = CodeBase + 24'hF_1000 + pc_t'(round * 16 + 4);
      words.delete();
      words.push_back(missed);
      foreach (resident[index]) begin
        words.push_back(resident[index]);
        if (round == 1 && index % 3 == 2) words.push_back('0);
      end
      count = refill_count();
      start_measure();
      fetch_words(words);
      measuring = 0;
      check(answer_log.size() == 17 && grant_log.size() == 17, $sformatf(
            "%0d of 17 words answered", answer_log.size()));
      if (answer_log.size() == 17) begin
        check(answer_log[1] - answer_log[0] <= 2, $sformatf(
              "first resident word answered %0d cycles after the missed word",
              answer_log[1] - answer_log[0]));
        check(answers_steady(2), "resident words beside the refill answered 2 cycles after grant");
        $display("round %0d: first resident word answered %0d cycles after the missed word",
                 round, answer_log[1] - answer_log[0]);
      end
      check(refill_count() == count + 1, "one refill for the missed line");
      words.delete();
      add_line(words, {missed[PcWidth-1:4], 4'h0});
      count = refill_count();
      fetch_words(words);
      check(refill_count() == count, "the line written beside the hits hits");
    end

    // a miss behind the hits closes the grant, the line is written, then its refill starts
    begin_test("a miss waits for the line write");
    missed = CodeBase + 24'hF_2000 + 4;
    words.delete();
    words.push_back(missed);
    for (int unsigned index = 0; index < 8; index++) words.push_back(resident[index]);
    words.push_back(CodeBase + 24'hF_3000);
    count = refill_count();
    start_measure();
    fetch_words(words);
    measuring = 0;
    check(refill_count() == count + 2 && request_cycles.size() == 2 && grant_log.size() == 10,
          "two refills");
    if (request_cycles.size() == 2 && grant_log.size() == 10) begin
      check(request_cycles[1] - grant_log[9] <= 10, $sformatf(
            "refill requested %0d cycles after the grant of its word",
            request_cycles[1] - grant_log[9]));
      $display("miss behind a written line: refill requested %0d cycles after its grant",
               request_cycles[1] - grant_log[9]);
    end
    default_bus();
  endtask

  // A line of the set being refilled that sits in the victim way is never answered from a
  // half-written line: it waits, and misses once the new line is in
  task automatic test_victim_write();
    pc_t resident[$];
    pc_t words[$];
    pc_t set_base;
    int unsigned count;
    begin_test("no answer from a half-written victim");
    write_ctrl(2'b10);
    isync();
    fill_resident(resident, CodeBase + 24'hF_4100, 2);
    set_base = CodeBase + 24'hF_4000;
    words.delete();
    add_line(words, set_base);
    add_line(words, set_base + pc_t'(WayBytes));
    fetch_words(words);
    check(way_holding(set_base) == 0 && way_holding(set_base + pc_t'(WayBytes)) == 1,
          "two lines in the set");
    fixed_bus(10);
    for (int unsigned word = 0; word < 4; word++) begin
      words.delete();
      words.push_back(set_base + pc_t'(2 * WayBytes) + pc_t'(4 * word));
      foreach (resident[index]) if (index < 4) words.push_back(resident[index]);
      repeat (word) words.push_back('0);
      // the victim's words, the first ones already overwritten
      words.push_back(set_base + pc_t'(4 * word));
      words.push_back(set_base + pc_t'(WayBytes) + pc_t'(4 * word));
      count = refill_count();
      start_measure();
      fetch_words(words);
      measuring = 0;
      if (answer_log.size() == 7) begin
        check(answer_log[1] - answer_log[0] <= 2, $sformatf(
              "first hit answered %0d cycles after the missed word", answer_log[1] - answer_log[0]));
      end
      check(answer_log.size() == 7 && answers_steady(2, 4), $sformatf(
            "%0d of 7 answered, hits beside the refill 2 cycles after grant", answer_log.size()));
      check(refill_count() >= count + 2, "the evicted line refetched");
      // rebuild the set: the two lines back in ways 0 and 1
      isync();
      fill_resident(resident, CodeBase + 24'hF_4100, 2);
      words.delete();
      add_line(words, set_base);
      add_line(words, set_base + pc_t'(WayBytes));
      fetch_words(words);
    end
    default_bus();
  endtask

  // The missed word cancelled and requested again takes over the refill's answer before the
  // first beat, and is answered from the line's data after it
  task automatic test_missed_again();
    pc_t resident[$];
    pc_t words[$];
    pc_t missed;
    int unsigned count;
    begin_test("missed word requested again before its beat");
    write_ctrl(2'b10);
    isync();
    fill_resident(resident, CodeBase + 24'hF_5100, 2);
    fixed_bus(30);
    missed = CodeBase + 24'hF_5000 + 8;
    count = refill_count();
    cancel_miss(missed);
    start_measure();
    words.delete();
    for (int unsigned index = 0; index < 4; index++) words.push_back(resident[index]);
    words.push_back(missed);
    words.push_back(missed + 4);
    words.push_back(resident[4]);
    fetch_words(words);
    measuring = 0;
    check(refill_count() == count + 1, "no refill for the word requested again");
    check(answer_log.size() == 7 && beat_cycles.size() == 2, "every word answered");
    if (answer_log.size() == 7 && beat_cycles.size() == 2) begin
      check(answer_log[4] == beat_cycles[0] + 1, $sformatf(
            "missed word answered %0d cycles after the first beat", answer_log[4] - beat_cycles[0]));
      check(answer_log[3] - grant_log[3] == 2, "resident words before it at full rate");
    end

    begin_test("missed word requested again after its beat");
    missed = CodeBase + 24'hF_6000 + 4;
    count = refill_count();
    cancel_miss(missed);
    wait_beats(1);
    start_measure();
    words.delete();
    words.push_back(missed);
    words.push_back(missed + 4);
    words.push_back(missed + 8);
    words.push_back(missed - 4);
    words.push_back(resident[0]);
    fetch_words(words);
    measuring = 0;
    check(refill_count() == count + 1, "no refill for the words of the refilled line");
    check(answer_log.size() == 5 && answers_steady(0), $sformatf(
          "%0d of 5 words of the refilled line answered 2 cycles after grant", answer_log.size()));
    default_bus();
  endtask

  // Error responses beside a cancelled refill and in the second beat of an owed one
  task automatic test_refill_error_beside();
    pc_t words[$];
    pc_t line;
    int unsigned count;
    begin_test("bus error beat of a refill requested again");
    write_ctrl(2'b10);
    isync();
    fixed_bus(20);
    line = CodeBase + 24'hF_7000;
    u_mem.add_error_range(bus_addr(line), bus_addr(line + 63), 2'b10);
    // before the error beat: answered with the refill's error
    count = refill_count();
    cancel_miss(line + 4);
    words.delete();
    words.push_back(line + 4);
    fetch_words(words);
    check(refill_count() == count + 1, "missed word requested again shares its refill");
    // after it: made again once the line is done, and refilled again
    count = refill_count();
    cancel_miss(line + 20);
    wait_beats(2);
    words.delete();
    words.push_back(line + 20);
    words.push_back(line + 16);
    fetch_words(words);
    check(refill_count() == count + 3, "words of a line with an error response refilled");
    // error in the second beat of an owed refill
    u_mem.clear_error_ranges();
    u_mem.add_error_range(bus_addr(line + 40), bus_addr(line + 47), 2'b11);
    words.delete();
    add_line(words, line + 32);
    count = refill_count();
    fetch_words(words);
    check(refill_count() >= count + 3, "second half with an error response refetched");
    count = refill_count();
    fetch_words(words);
    check(refill_count() >= count + 3, "the line with an error response was not installed");
    u_mem.clear_error_ranges();
    default_bus();
  endtask

  // A code error found beside a refill is reported by the lookup made after the line
  task automatic test_code_error_beside();
    pc_t resident[$];
    pc_t words[$];
    int unsigned count, events;
    begin_test("code error beside a refill");
    write_ctrl(2'b10);
    isync();
    fill_resident(resident, CodeBase + 24'hF_8000, 2);
    flip_data(resident[2], way_holding(resident[2]), 1);
    fixed_bus(30);
    count = refill_count();
    events = data_events;
    cancel_miss(CodeBase + 24'hF_9100 + 4);
    start_measure();
    words.delete();
    for (int unsigned index = 0; index < 6; index++) words.push_back(resident[index]);
    fetch_words(words);
    measuring = 0;
    check(data_events == events + 1, "one data event");
    check(refill_count() == count + 2, "the broken line refetched after the refill");
    check(answer_log.size() == 6 && answer_log[1] - grant_log[1] == 2, "hits before it at full rate");
    default_bus();
  endtask

  // A word beside a refill reports its code error and is cancelled before it is made again.
  // The line is refetched without an answer after the refill, and the word then hits with
  // no second event.
  task automatic test_code_error_cancelled();
    pc_t resident[$];
    pc_t words[$];
    pc_t broken;
    int unsigned count, events, way, waited;
    begin_test("cancelled code error beside a refill");
    write_ctrl(2'b10);
    isync();
    fill_resident(resident, CodeBase + 24'hF_E000, 2);
    broken = resident[6];
    way = way_holding(broken);
    flip_data(broken, way, 1);
    fixed_bus(30);
    count = refill_count();
    events = data_events;
    cancel_miss(CodeBase + 24'hF_E100 + 4);
    script.push_back(broken);
    waited = 0;
    while (data_events == events && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    check(data_events == events + 1, "the word beside the refill reports its code error");
    @(negedge clk);
    fetch_cancel = 1'b1;
    @(negedge clk);
    fetch_cancel = 1'b0;
    exp_events.push_back('{valid: 1'b1, array: ArrData, kind: ErrCorrected, bank: '0, addr: broken,
                         syndrome: '0});
    wait_beats(2);
    repeat (20) @(posedge clk);
    check(refill_count() == count + 2, "the cancelled word's line refetched after the refill");
    ref_finish_install();
    expect_refill(broken, way);
    words.delete();
    words.push_back(broken);
    words.push_back(broken + 4);
    fetch_words(words);
    words.delete();
    words.push_back(broken);
    fetch_words(words);
    check(refill_count() == count + 2, "the refetched line hits");
    check(data_events == events + 1, $sformatf("%0d data events, expected 1",
                                               data_events - events));
    default_bus();
  endtask

  // A tag upset in the set being refilled, read beside the refill, is reported at once,
  // because the line's tag write restores the entry before the word is made again
  task automatic test_upset_in_refilled_set();
    pc_t words[$];
    pc_t line;
    int unsigned events;
    begin_test("tag upset in the set being refilled");
    write_ctrl(2'b10);
    isync();
    line = CodeBase + 24'hF_D000;
    words.delete();
    add_line(words, line);
    fetch_words(words);
    fixed_bus(30);
    events = tag_events;
    cancel_miss(line + pc_t'(WayBytes) + 4, 1);
    flip_tag(line, 0, 1);
    ref_entry[index_of(line)][0].broken = 0;
    exp_events.push_back('{valid: 1'b1, array: ArrTag, kind: ErrCorrected, bank: '0, addr: line,
                         syndrome: '0});
    words.delete();
    words.push_back(line);
    words.push_back(line + 4);
    fetch_words(words);
    check(tag_events == events + 1, $sformatf("%0d tag events, expected 1", tag_events - events));
    default_bus();
  endtask

  // isync and a cancel while the line waits to be written
  task automatic test_write_interrupted();
    pc_t resident[$];
    pc_t words[$];
    pc_t missed;
    int unsigned count;
    begin_test("isync while the line waits to be written");
    write_ctrl(2'b10);
    isync();
    fill_resident(resident, CodeBase + 24'hF_A000, 4);
    fixed_bus(10);
    missed = CodeBase + 24'hF_B000 + 4;
    script.push_back(missed);
    foreach (resident[index]) script.push_back(resident[index]);
    wait_beats(2);
    @(posedge clk);
    @(negedge clk);
    inval = 1'b1;
    drain(test_name);
    words.delete();
    add_line(words, {missed[PcWidth-1:4], 4'h0});
    count = refill_count();
    fetch_words(words);
    check(refill_count() == count + 1, "the line written before the sweep is swept");

    begin_test("cancel while the line waits to be written");
    isync();
    fill_resident(resident, CodeBase + 24'hF_A000, 4);
    missed = CodeBase + 24'hF_C000 + 8;
    script.push_back(missed);
    foreach (resident[index]) script.push_back(resident[index]);
    wait_beats(2);
    repeat (2) @(posedge clk);
    @(negedge clk);
    fetch_cancel = 1'b1;
    @(negedge clk);
    fetch_cancel = 1'b0;
    drain(test_name);
    words.delete();
    add_line(words, {missed[PcWidth-1:4], 4'h0});
    words.push_back(resident[0]);
    count = refill_count();
    fetch_words(words);
    check(refill_count() == count, "the line is written after the cancel");
    default_bus();
  endtask

  task automatic test_bus_errors(int unsigned cycles);
    pc_t words[$];
    pc_t line;
    int unsigned count;
    begin_test("refill error responses, straddling target");
    line = CodeBase + 24'hB_0000;
    // second line answers SLVERR, fourth line DECERR on its upper half only
    u_mem.add_error_range(bus_addr(line + 16), bus_addr(line + 31), 2'b10);
    u_mem.add_error_range(bus_addr(line + 56), bus_addr(line + 63), 2'b11);
    words.push_back(line + 12);
    words.push_back(line + 16);
    words.push_back(line + 20);
    fetch_words(words);
    count = refill_count();
    fetch_words(words);
    check(refill_count() == count + 2, "a line with an error response is not installed");
    words.delete();
    words.push_back(line + 48);
    words.push_back(line + 56);
    words.push_back(line + 60);
    fetch_words(words);

    begin_test("random error responses");
    window_base = line;
    window_sets = 32;
    window_tags = 3;
    u_mem.error_permille = 150;
    run_random(cycles);
    u_mem.error_permille = 0;
    u_mem.clear_error_ranges();
    check(bus_faults > 20, $sformatf("%0d words answered with a bus error", bus_faults));
  endtask

  task automatic test_flips();
    pc_t words[$];
    pc_t addr;
    int unsigned count, way;
    begin_test("tag and data bit flips");
    write_ctrl(2'b10);
    for (int unsigned line = 0; line < 16; line++)
      add_line(words, CodeBase + 24'hC_0000 + 16 * line);
    fetch_words(words);
    // fill the other way of the same sets too
    for (int unsigned index = 0; index < words.size(); index++) words[index] += pc_t'(WayBytes);
    fetch_words(words);

    for (int unsigned trial = 0; trial < 40; trial++) begin
      pc_t probe[$];
      bit data_case;
      int unsigned bits;
      addr = CodeBase + 24'hC_0000 + pc_t'($urandom_range(1) * WayBytes) +
          pc_t'($urandom_range(15) * 16 + $urandom_range(3) * 4);
      probe.push_back(addr);
      fetch_words(probe);
      way = way_holding(addr);
      check(way < 2, $sformatf("line of %h resident", addr));
      if (way >= 2) continue;
      data_case = trial % 2;
      bits = 1 + (trial / 2) % 2;
      if (data_case) begin
        flip_data(addr, way, bits);
      end else begin
        // the holding way or the other one
        flip_tag(addr, (trial / 4) % 2 ? way : 1 - way, bits);
      end
      count = refill_count();
      fetch_words(probe);
      check(refill_count() == count + 1, $sformatf("flip at %h refetched", addr));
      fetch_words(probe);
      check(refill_count() == count + 1, $sformatf("line of %h hits after the refetch", addr));
    end

    begin_test("random flips among fetches");
    window_base = CodeBase + 24'hC_0000;
    window_sets = 16;
    window_tags = 2;
    for (int unsigned round = 0; round < 30; round++) begin
      run_random(150);
      repeat (3) begin
        addr = window_base + pc_t'($urandom_range(1) * WayBytes) +
            pc_t'($urandom_range(15) * 16 + $urandom_range(3) * 4);
        way = $urandom_range(1);
        if (chance(50)) flip_data(addr, way, 1 + $urandom_range(1));
        else flip_tag(addr, way, 1 + $urandom_range(1));
      end
    end
    run_random(400);
  endtask

  task automatic test_reset_in_refill();
    int unsigned held, count, beats;
    begin_test("reset in the middle of a refill");
    for (int unsigned round = 0; round < 6; round++) begin
      write_ctrl(2'b10);
      u_mem.latency_min = 20;
      u_mem.latency_max = 30;
      count = u_mem.read_log.size();
      beats = u_mem.beat_log.size();
      script.push_back(CodeBase + 24'hD_0000 + pc_t'(round * 64));
      held = 0;
      while (u_mem.read_log.size() == count && held < 200) begin
        @(posedge clk);
        held++;
      end
      repeat ($urandom_range(1, 15)) @(posedge clk);
      @(negedge clk);
      // reset before the line arrives, then fetch in the first cycle after it
      check(rvalid == 1'b0 && u_mem.beat_log.size() == beats, "reset before the refill data");
      apply_reset(1 + round % 3, 1, CodeBase + 24'hD_0000 + pc_t'(round * 64));
      u_mem.latency_min = 1;
      u_mem.latency_max = 12;
      drain(test_name);
      check(first_grant - reset_release == Sets, $sformatf(
            "sweep after reset held the fetch %0d cycles", first_grant - reset_release));
    end

    begin_test("random resets among fetches");
    for (int unsigned round = 0; round < 8; round++) begin
      write_ctrl(2'b10);
      window_base = CodeBase + 24'hD_0000;
      window_sets = 32;
      window_tags = 2;
      drive = 1;
      repeat ($urandom_range(50, 400)) @(posedge clk);
      apply_reset($urandom_range(1, 3));
      // memory changed while in reset: no old line may hit afterwards
      for (int unsigned line = 0; line < 32; line++) begin
        u_mem.write_word(bus_addr(window_base + 16 * line), $urandom());
      end
      write_ctrl(2'b10);
      run_random(300);
    end
  endtask

  initial begin
    u_mem.set_seed(64'd23 + ICACHE_KB);
    ref_reset();
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    drain("first sweep");

    test_reset_sweep();
    test_random_hits(4000);
    test_throughput();
    test_conflicts(3000);
    test_lock();
    test_disable();
    test_icctrl_parity();
    test_stale_code();
    test_isync_in_flight(3000);
    test_cancel_background();
    test_beside_refill();
    test_victim_write();
    test_missed_again();
    test_refill_error_beside();
    test_code_error_beside();
    test_code_error_cancelled();
    test_write_interrupted();
    test_upset_in_refilled_set();

    begin_test("background loads on ID 1 and heavy backpressure");
    p_load = 40;
    u_mem.ar_ready_pct = 30;
    u_mem.r_valid_pct = 40;
    window_base = CodeBase + 24'h6_0000;
    window_sets = Sets;
    window_tags = 2;
    p_user = 20;
    run_random(4000);
    p_user = 0;
    u_mem.ar_ready_pct = 70;
    u_mem.r_valid_pct = 80;
    p_load = 0;

    test_bus_errors(4000);
    test_flips();
    test_reset_in_refill();

    begin_test("final counts");
    check(u_mem.protocol_errors == 0, $sformatf("%0d AXI protocol errors", u_mem.protocol_errors));
    check(u_mem.valid_in_reset == 0, "the memory saw a valid during reset");
    check(u_mem.interleaved_beats > 0, "load beats interleaved with refill beats");
    check(tag_events > 10 && data_events > 10, $sformatf(
          "%0d tag and %0d data error events", tag_events, data_events));
    check(replays > 100, $sformatf("%0d words replayed behind a miss", replays));
    check(isync_in_refill > 0, "isync during a refill");
    check(victim_waits > 0 && claims > 0 && line_answers > 100, $sformatf(
          "%0d half-written victim hits, %0d words owed again, %0d answers from refill data",
          victim_waits, claims, line_answers));
    $display("hits %0d, misses %0d, bus faults %0d, loads %0d, replays %0d, isync in refill %0d",
             hits, misses, bus_faults, loads_done, replays, isync_in_refill);
    $display("half-written victim hits %0d, words owed again %0d, answers from refill data %0d",
             victim_waits, claims, line_answers);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_icache failed");
    $finish;
  end

endmodule
