// ITCM unit test against a word-history model of the memory.
module tb_itcm #(
    parameter int unsigned ITCM_WORDS     = 8192,
    parameter int unsigned SCRUB_INTERVAL = 2
);

  import hii_pkg::*;

  localparam int unsigned CodeWidth = 39;
  localparam int unsigned Window = 400;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  ifetch_req_t fetch_req;
  logic fetch_gnt;
  ifetch_rsp_t fetch_rsp;
  tcm_req_t ext_req;
  logic ext_ready;
  tcm_rsp_t ext_rsp;
  logic scrub_en = 1'b0;
  ifetch_req_t fault_req;
  logic fault_ack;
  err_event_t err_event;

  always #5 clk = ~clk;

  hii_itcm #(
      .ITCM_WORDS    (ITCM_WORDS),
      .SCRUB_INTERVAL(SCRUB_INTERVAL)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ram_rst_ni (rst_n),
      .fetch_req_i(fetch_req),
      .fetch_gnt_o(fetch_gnt),
      .fetch_rsp_o(fetch_rsp),
      .ext_req_i  (ext_req),
      .ext_keep_i (1'b0),
      .ext_ready_o(ext_ready),
      .ext_rsp_o  (ext_rsp),
      .scrub_en_i (scrub_en),
      .fault_req_i(fault_req),
      .fault_ack_o(fault_ack),
      .err_event_o(err_event)
  );

  // ---------------------------------------------------------------------------
  // RESULTS
  // ---------------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned failed = 0;
  string test_name = "";
  int cycle = 0;

  task automatic check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) begin
        $display("FAIL [%s] cycle %0d: %s", test_name, cycle, message);
      end
    end
  endtask

  task automatic begin_test(string name);
    test_name = name;
    $display("cycle %0d: %s", cycle, name);
  endtask

  // ---------------------------------------------------------------------------
  // CODE AND BACKDOOR
  // ---------------------------------------------------------------------------
  localparam hii_secded_pkg::rows_t CheckRows = hii_secded_pkg::rows(32, 7);

  function automatic logic [CodeWidth-1:0] encode(logic [31:0] data);
    logic [6:0] check_bits;
    for (int row = 0; row < 7; row++) begin
      check_bits[row] = ^(data & CheckRows[row][31:0]);
    end
    return {check_bits, data};
  endfunction

  function automatic logic [CodeWidth-1:0] peek(int word);
    return u_dut.u_sram.peek(word[$clog2(ITCM_WORDS)-1:0]);
  endfunction

  // ---------------------------------------------------------------------------
  // MEMORY MODEL
  // ---------------------------------------------------------------------------
  typedef struct {
    longint      stamp;
    logic [31:0] value;
    int          errs;
  } hist_t;

  hist_t hist[ITCM_WORDS][$];
  bit ever_flipped[ITCM_WORDS];
  bit ever_double[ITCM_WORDS];

  function automatic hist_t state_at(int word, longint stamp_limit);
    for (int index = hist[word].size() - 1; index >= 0; index--) begin
      if (hist[word][index].stamp < stamp_limit) begin
        return hist[word][index];
      end
    end
    return '{stamp: -1, value: 32'h0, errs: 0};
  endfunction

  function automatic hist_t current(int word);
    return state_at(word, 64'h7FFF_FFFF_FFFF_FFFF);
  endfunction

  function automatic void record(int word, longint stamp, logic [31:0] value, int errs);
    int index;
    // a merge is recorded when it is answered, after younger writes may be in
    index = hist[word].size();
    while (index > 0 && hist[word][index-1].stamp > stamp) index--;
    hist[word].insert(index, '{stamp: stamp, value: value, errs: errs});
    while (hist[word].size() > 2 && hist[word][1].stamp < 2 * (longint'(cycle) - longint'(Window))) begin
      void'(hist[word].pop_front());
    end
  endfunction

  task automatic flip(int word, int bit_index, int errs);
    u_dut.u_sram.flip_bit(word[$clog2(ITCM_WORDS)-1:0], bit_index);
    ever_flipped[word] = 1;
    if (errs >= 2) begin
      ever_double[word] = 1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS AND ENGINE
  // ---------------------------------------------------------------------------
  typedef struct {
    int due;
    int word;
    int at;  // cycle of the array read
  } fetch_exp_t;

  typedef struct {
    int          due;       // -1: answered when the merged word is written
    bit          read;
    bit          merge;
    bit          reject;
    int          word;
    int          at;
    logic [31:0] wdata;
    logic [3:0]  strb;
  } dma_exp_t;

  typedef struct {
    int       at;
    tcm_req_t req;
  } dma_t;

  typedef struct {
    int at;
    int word;
  } fetch_t;

  fetch_t fetch_q[$];
  dma_t dma_q[$];
  fetch_exp_t fetch_exp[$];
  dma_exp_t dma_exp[$];
  err_event_t event_log[$];

  bit random_on = 0;
  int p_fetch = 70, p_dma = 30, p_dma_write = 50, p_hot = 50, p_flip = 0, p_drop = 10;
  int hot_words[8];
  bit drop_denied = 0;  // a denied fetch is withdrawn
  bit reset_request = 0;
  int reset_cycles = 1;

  fetch_t fetch_cur;
  bit fetch_cur_valid = 0;
  dma_t dma_cur;
  bit dma_cur_valid = 0;
  int dma_wait = 0;
  int last_dma_wait = 0;
  int fetch_denied = 0;
  int fetch_flagged = 0;
  int dma_flagged = 0;
  int fetch_uncorr_open[int];  // fault reports per word still to be answered by an event
  int report_q[$];  // words of uncorrectable fetches that a faulting packet reports
  int report_pct = 50;  // share of uncorrectable fetches that a packet uses
  int reports = 0;
  int report_word = -1;  // report waiting for its acknowledge, as its packet waits in W
  int report_at = 0;
  localparam int MaxReportWait = 16;  // request to acknowledge, past a starved DMA request
  int dma_uncorr_open[int];  // the same for DMA reads and merges
  int scrub_last = -1000;  // last cycle the scrubber was enabled
  localparam int unsigned ScrubEventDelay = 8;  // scrubber read to event, queue included

  function automatic int pick_word();
    if ($urandom_range(99) < p_hot) begin
      return hot_words[$urandom_range(7)];
    end
    return $urandom_range(ITCM_WORDS - 1);
  endfunction

  function automatic void new_hot_words();
    int base;
    base = $urandom_range(ITCM_WORDS - 8);
    for (int index = 0; index < 8; index++) begin
      hot_words[index] = base + index;
    end
  endfunction

  function automatic tcm_req_t random_dma();
    tcm_req_t req;
    logic [3:0] strobes[8] = '{4'hF, 4'hF, 4'hF, 4'h3, 4'hC, 4'h1, 4'h0, 4'h6};
    req = '0;
    req.valid = 1'b1;
    req.write = $urandom_range(99) < p_dma_write;
    req.addr = 24'(pick_word());
    if ($urandom_range(99) < 3) begin
      req.addr = 24'(ITCM_WORDS + $urandom_range(100));
    end
    req.wdata = $urandom();
    req.strb = strobes[$urandom_range(7)];
    return req;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] wdata, logic [3:0] strb);
    logic [31:0] result;
    for (int index = 0; index < 4; index++) begin
      result[8*index+:8] = strb[index] ? wdata[8*index+:8] : old[8*index+:8];
    end
    return result;
  endfunction

  task automatic drive_idle();
    fetch_req = '0;
    ext_req   = '0;
    fault_req = '0;
  endtask

  task automatic engine_clear();
    fetch_cur_valid = 0;
    dma_cur_valid = 0;
    fetch_exp.delete();
    dma_exp.delete();
    fetch_uncorr_open.delete();
    dma_uncorr_open.delete();
    report_q.delete();
    report_word = -1;
  endtask

  task automatic random_flip();
    int word;
    int first;
    hist_t state;
    word = pick_word();
    state = current(word);
    if (state.errs != 0) begin
      return;
    end
    // not under a merge that is recorded only when answered
    foreach (dma_exp[index]) begin
      if (dma_exp[index].merge && dma_exp[index].word == word) begin
        return;
      end
    end
    first = $urandom_range(CodeWidth - 1);
    flip(word, first, 1);
    if ($urandom_range(99) < 25) begin
      flip(word, (first + 1 + $urandom_range(CodeWidth - 2)) % CodeWidth, 2);
      record(word, 2 * longint'(cycle), state.value, 2);
    end else begin
      record(word, 2 * longint'(cycle), state.value, 1);
    end
  endtask

  task automatic check_event(err_event_t event_in);
    int word;
    word = int'(event_in.addr);
    check(event_in.array == ArrItcm && word < ITCM_WORDS && event_in.bank == 0, $sformatf(
          "event fields %p", event_in));
    if (word < ITCM_WORDS) begin
      check(ever_flipped[word], $sformatf("event on word %h that was never upset", word));
      if (err_uncorrectable(event_in.kind)) begin
        check(ever_double[word], $sformatf("uncorrectable event on word %h", word));
      end
      // a report reads the word again, which a DMA write may have mended since
      check(event_in.syndrome != 0 || event_in.kind == ErrUncorrected, "event without syndrome");
      // the kind names the reader
      case (event_in.kind)
        ErrCorrected: ;
        ErrUncorrected: begin
          check(fetch_uncorr_open.exists(word) && fetch_uncorr_open[word] > 0, $sformatf(
                "fetch event on word %h that no fault report named", word));
          if (fetch_uncorr_open.exists(word)) fetch_uncorr_open[word]--;
        end
        ErrDma: begin
          check(dma_uncorr_open.exists(word) && dma_uncorr_open[word] > 0, $sformatf(
                "DMA event on word %h that no DMA access found uncorrectable", word));
          if (dma_uncorr_open.exists(word)) dma_uncorr_open[word]--;
        end
        ErrScrub: begin
          check(cycle - scrub_last <= ScrubEventDelay, $sformatf(
                "scrubber event on word %h with the scrubber off", word));
        end
        default: check(0, $sformatf("event kind %0d on word %h", event_in.kind, word));
      endcase
    end
  endtask

  // After a drain every uncorrectable read has been reported
  task automatic check_open_events();
    int open_fetch;
    int open_dma;
    open_fetch = 0;
    open_dma   = 0;
    foreach (fetch_uncorr_open[word]) open_fetch += fetch_uncorr_open[word];
    foreach (dma_uncorr_open[word]) open_dma += dma_uncorr_open[word];
    check(open_fetch == 0 && open_dma == 0, $sformatf(
          "%0d fetch and %0d DMA uncorrectable reads without an event", open_fetch, open_dma));
  endtask

  initial begin : engine
    drive_idle();
    forever begin
      @(negedge clk);

      if (reset_request) begin
        dma_exp_t open_merges[$];
        foreach (dma_exp[index]) begin
          if (dma_exp[index].merge) begin
            open_merges.push_back(dma_exp[index]);
          end
        end
        rst_n = 1'b0;
        drive_idle();
        engine_clear();
        // a merge cut by reset may or may not have written its word
        foreach (open_merges[index]) begin
          hist_t state;
          logic [31:0] merged;
          state = state_at(open_merges[index].word, 2 * longint'(open_merges[index].at) + 1);
          merged = merge(state.value, open_merges[index].wdata, open_merges[index].strb);
          if (state.errs < 2 && peek(open_merges[index].word) == encode(merged)) begin
            record(open_merges[index].word, 2 * longint'(cycle), merged, 0);
          end
        end
        for (int index = 0; index < reset_cycles; index++) begin
          @(posedge clk);
          cycle++;
          @(negedge clk);
        end
        rst_n = 1'b1;
        reset_request = 0;
      end

      // FETCH
      if (fetch_cur_valid && random_on && $urandom_range(99) < p_drop) begin
        fetch_cur_valid = 0;
      end
      if (!fetch_cur_valid) begin
        if (fetch_q.size() != 0 && fetch_q[0].at <= cycle) begin
          fetch_cur = fetch_q.pop_front();
          fetch_cur_valid = 1;
        end else if (random_on && $urandom_range(99) < p_fetch) begin
          fetch_cur = '{at: cycle, word: pick_word()};
          fetch_cur_valid = 1;
        end
      end
      fetch_req = '0;
      if (fetch_cur_valid) begin
        fetch_req.valid = 1'b1;
        fetch_req.addr  = pc_t'(fetch_cur.word * 4);
      end

      // DMA
      if (!dma_cur_valid) begin
        if (dma_q.size() != 0 && dma_q[0].at <= cycle) begin
          dma_cur = dma_q.pop_front();
          dma_cur_valid = 1;
          dma_wait = 0;
        end else if (random_on && $urandom_range(99) < p_dma) begin
          dma_cur.req = random_dma();
          dma_cur_valid = 1;
          dma_wait = 0;
        end
      end
      ext_req = dma_cur_valid ? dma_cur.req : '0;

      if (random_on && p_flip != 0 && $urandom_range(999) < p_flip) begin
        random_flip();
      end

      // FAULT REPORT
      fault_req = '0;
      if (report_q.size() != 0 && report_word < 0) begin
        fault_req.valid = 1'b1;
        fault_req.addr  = pc_t'(report_q[0] * 4);
        report_word = report_q.pop_front();
        report_at = cycle;
        fetch_uncorr_open[report_word]++;
        reports++;
      end

      #2;

      // FETCH GRANT AND RESPONSE
      if (fetch_req.valid && fetch_gnt) begin
        fetch_exp.push_back('{due: cycle + 2, word: fetch_cur.word, at: cycle});
        fetch_cur_valid = 0;
      end else if (fetch_req.valid) begin
        fetch_denied++;
        if (drop_denied) begin
          fetch_cur_valid = 0;
        end
      end
      check(!fetch_gnt || fetch_req.valid, "grant without a fetch");

      if (fetch_rsp.valid) begin
        if (fetch_exp.size() == 0) begin
          check(0, "fetch response without a request");
        end else begin
          fetch_exp_t expect_fetch;
          hist_t state;
          expect_fetch = fetch_exp.pop_front();
          state = state_at(expect_fetch.word, 2 * longint'(expect_fetch.at) + 1);
          check(expect_fetch.due == cycle, "fetch response late");
          if (state.errs >= 2) begin
            check(fetch_rsp.err == FetchEcc, $sformatf("word %h: err %0d, expected FetchEcc",
                                                       expect_fetch.word, fetch_rsp.err));
            fetch_flagged++;
            if ($urandom_range(99) < report_pct) report_q.push_back(expect_fetch.word);
          end else begin
            check(fetch_rsp.err == FetchOk && fetch_rsp.data === state.value, $sformatf(
                  "word %h: data %h err %0d, expected %h", expect_fetch.word, fetch_rsp.data,
                  fetch_rsp.err, state.value));
          end
        end
      end
      check(fetch_exp.size() == 0 || fetch_exp[0].due >= cycle, "fetch response missing");

      // DMA ACCEPT AND RESPONSE
      if (ext_req.valid && ext_ready) begin
        dma_exp_t expect_dma;
        int word;
        word = int'(ext_req.addr);
        expect_dma = '{due: cycle + 2, read: !ext_req.write, merge: 0, reject: 0, word: word,
                       at: cycle, wdata: ext_req.wdata, strb: ext_req.strb};
        if (word >= ITCM_WORDS) begin
          expect_dma.reject = 1;
        end else if (ext_req.write && ext_req.strb == 4'hF) begin
          record(word, 2 * longint'(cycle) + 1, ext_req.wdata, 0);
        end else if (ext_req.write && ext_req.strb != 4'h0) begin
          expect_dma.merge = 1;
          expect_dma.due = -1;
        end
        dma_exp.push_back(expect_dma);
        dma_cur_valid = 0;
        last_dma_wait = dma_wait;
      end else if (ext_req.valid) begin
        dma_wait++;
      end
      check(!ext_ready || ext_req.valid, "ready without a request");

      if (ext_rsp.valid) begin
        if (dma_exp.size() == 0) begin
          check(0, "DMA response without a request");
        end else begin
          dma_exp_t expect_dma;
          hist_t state;
          expect_dma = dma_exp.pop_front();
          if (expect_dma.word < ITCM_WORDS) begin
            state = state_at(expect_dma.word, 2 * longint'(expect_dma.at) + 1);
          end
          if (expect_dma.reject) begin
            check(ext_rsp.error && expect_dma.due == cycle, "rejected access answered wrongly");
          end else if (expect_dma.merge) begin
            // partial write: read at acceptance, merged word written two cycles before now
            check(cycle >= expect_dma.at + 2, "merge answered too early");
            if (state.errs >= 2) begin
              check(ext_rsp.error && cycle == expect_dma.at + 2, "merge over a double error");
              dma_flagged++;
              dma_uncorr_open[expect_dma.word]++;
            end else begin
              check(!ext_rsp.error, "merge answered with an error");
              record(expect_dma.word, 2 * longint'(cycle) - 3, merge(
                     state.value, expect_dma.wdata, expect_dma.strb), 0);
            end
          end else if (expect_dma.read) begin
            check(expect_dma.due == cycle, "DMA read answered late");
            if (state.errs >= 2) begin
              check(ext_rsp.error, $sformatf("word %h: no error on a double upset",
                                             expect_dma.word));
              dma_flagged++;
              dma_uncorr_open[expect_dma.word]++;
            end else begin
              check(!ext_rsp.error && ext_rsp.rdata === state.value, $sformatf(
                    "DMA read %h of %h, expected %h", ext_rsp.rdata, expect_dma.word,
                    state.value));
            end
          end else begin
            check(expect_dma.due == cycle && !ext_rsp.error, "DMA write answered wrongly");
          end
        end
      end
      check(dma_exp.size() == 0 || dma_exp[0].due < 0 || dma_exp[0].due >= cycle,
            "DMA response missing");
      check(dma_exp.size() == 0 || dma_exp[0].due >= 0 || cycle < dma_exp[0].at + 200,
            "merge never finished");

      if (scrub_en) scrub_last = cycle;
      // the acknowledge comes with the report's own event
      if (report_word >= 0 && cycle > report_at && fault_ack) begin
        check(err_event.valid && err_event.kind == ErrUncorrected &&
              int'(err_event.addr) == report_word, $sformatf(
              "acknowledge of the report on %h with event %p", report_word, err_event));
        report_word = -1;
      end
      check(report_word < 0 || cycle - report_at <= MaxReportWait, $sformatf(
            "report on %h not acknowledged", report_word));
      if (err_event.valid) begin
        event_log.push_back(err_event);
        check_event(err_event);
      end

      @(posedge clk);
      cycle++;
    end
  end

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    random_on = 0;
    while (fetch_q.size() != 0 || dma_q.size() != 0 || fetch_cur_valid || dma_cur_valid ||
           fetch_exp.size() != 0 || dma_exp.size() != 0 || report_q.size() != 0 ||
           report_word >= 0) begin
      @(posedge clk);
    end
    wait_cycles(30);
    check_open_events();
  endtask

  task automatic push_fetch(int at, int word);
    int index;
    index = fetch_q.size();
    while (index > 0 && fetch_q[index-1].at > at) index--;
    fetch_q.insert(index, '{at: at, word: word});
  endtask

  task automatic push_dma(int at, bit write, int word, logic [31:0] data, logic [3:0] strb);
    int index;
    index = dma_q.size();
    while (index > 0 && dma_q[index-1].at > at) index--;
    dma_q.insert(index, '{at: at, req: '{valid: 1'b1, write: write, addr: 24'(word),
                                          wdata: data, strb: strb}});
  endtask

  task automatic fresh_word(int word, logic [31:0] value);
    push_dma(cycle, 1'b1, word, value, 4'hF);
    drain();
  endtask

  task automatic upset(int word, int first, int second);
    hist_t state;
    state = current(word);
    flip(word, first, second < 0 ? 1 : 2);
    if (second >= 0) begin
      flip(word, second, 2);
    end
    record(word, 2 * longint'(cycle), state.value, second < 0 ? 1 : 2);
  endtask

  task automatic check_memory();
    int bad;
    bad = 0;
    for (int word = 0; word < ITCM_WORDS; word++) begin
      hist_t state;
      int distance;
      state = current(word);
      distance = $countones(peek(word) ^ encode(state.value));
      if (!(state.errs == 0 ? distance == 0 : state.errs == 1 ? distance <= 1 : distance == 2)) begin
        bad++;
        if (bad <= 10) begin
          $display("  word %h raw %h model %h errs %0d", word, peek(word), state.value,
                   state.errs);
        end
      end
    end
    check(bad == 0, $sformatf("%0d words differ from the model", bad));
  endtask

  task automatic expect_events(int start, int count, int word, bit uncorr);
    bit ok;
    ok = event_log.size() - start == count;
    for (int index = start; index < event_log.size(); index++) begin
      ok &= int'(event_log[index].addr) == word && err_uncorrectable(event_log[index].kind) == uncorr;
    end
    check(ok, $sformatf("%0d events, expected %0d on %h (uncorr %0d)", event_log.size() - start,
                        count, word, uncorr));
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic test_basic();
    logic [3:0] strobes[6] = '{4'h1, 4'h2, 4'h4, 4'h8, 4'h3, 4'hE};
    begin_test("basic");
    for (int index = 0; index < 16; index++) begin
      push_dma(cycle, 1'b1, index * 37, 32'hC0DE_0000 + index, 4'hF);
    end
    for (int index = 0; index < 16; index++) begin
      push_fetch(cycle + 20, index * 37);
      push_dma(cycle + 20, 1'b0, index * 37, 32'h0, 4'hF);
    end
    drain();
    for (int index = 0; index < 6; index++) begin
      push_dma(cycle, 1'b1, 5 + index, 32'h1122_3344, 4'hF);
      push_dma(cycle, 1'b1, 5 + index, 32'hAABB_CCDD, strobes[index]);
      push_dma(cycle, 1'b0, 5 + index, 32'h0, 4'hF);
      push_fetch(cycle + 3, 5 + index);
    end
    push_dma(cycle, 1'b1, 20, 32'h5555_5555, 4'h0);
    push_dma(cycle, 1'b0, ITCM_WORDS, 32'h0, 4'hF);
    push_dma(cycle, 1'b1, ITCM_WORDS + 1, 32'h0, 4'hF);
    push_dma(cycle, 1'b1, ITCM_WORDS + 1, 32'h0, 4'h3);
    drain();
    check(current(5).value == 32'h1122_33DD && current(10).value == 32'hAABB_CC44,
          "partial writes merged");
    check(current(20).value == 32'h0, "empty strobe wrote");
  endtask

  task automatic test_starvation();
    begin_test("starvation");
    for (int index = 0; index < 20; index++) begin
      push_fetch(cycle + 2, 100 + index);
    end
    push_dma(cycle + 2, 1'b1, 300, 32'h0BAD_F00D, 4'hF);
    fetch_denied = 0;
    drain();
    check(last_dma_wait == 8, $sformatf("DMA waited %0d cycles behind fetch", last_dma_wait));
    check(fetch_denied == 1, $sformatf("fetch denied %0d cycles", fetch_denied));
    // a partial write behind fetch: both its read and its write wait
    for (int index = 0; index < 40; index++) begin
      push_fetch(cycle + 2, 100 + index);
    end
    push_dma(cycle + 2, 1'b1, 301, 32'h1234_5678, 4'h6);
    fetch_denied = 0;
    drain();
    check(fetch_denied == 2, $sformatf("fetch denied %0d cycles for a merge", fetch_denied));
  endtask

  task automatic test_ecc();
    int word;
    int start;
    begin_test("ecc");
    for (int bit_index = 0; bit_index < CodeWidth; bit_index++) begin
      word = 1000 + bit_index;
      fresh_word(word, 32'h1357_9BDF ^ (32'h1 << (bit_index % 32)));
      upset(word, bit_index, -1);
      start = event_log.size();
      push_fetch(cycle, word);
      drain();
      expect_events(start, 1, word, 1'b0);
      check(peek(word) == encode(current(word).value), $sformatf("bit %0d not written back",
                                                                 bit_index));
      record(word, 2 * longint'(cycle), current(word).value, 0);
    end
    // DMA read of a single upset, then a double upset on fetch, DMA and a merge
    word = 1100;
    fresh_word(word, 32'h4444_4444);
    upset(word, 38, -1);
    start = event_log.size();
    push_dma(cycle, 1'b0, word, 32'h0, 4'hF);
    drain();
    expect_events(start, 1, word, 1'b0);
    check(peek(word) == encode(32'h4444_4444), "DMA correction not written back");
    record(word, 2 * longint'(cycle), 32'h4444_4444, 0);
    word = 1101;
    fresh_word(word, 32'h9999_9999);
    upset(word, 0, 33);
    start = event_log.size();
    report_pct = 100;
    push_fetch(cycle, word);
    push_dma(cycle + 5, 1'b0, word, 32'h0, 4'hF);
    push_dma(cycle + 10, 1'b1, word, 32'hFFFF_FFFF, 4'h1);
    drain();
    report_pct = 50;
    expect_events(start, 3, word, 1'b1);
    check($countones(peek(word) ^ encode(32'h9999_9999)) == 2, "double upset was written");
    fresh_word(word, 32'h9999_9999);
    // a merge over a single upset corrects the other bytes
    word = 1102;
    fresh_word(word, 32'h7777_7777);
    upset(word, 12, -1);
    push_dma(cycle, 1'b1, word, 32'h0000_00AA, 4'h1);
    drain();
    check(peek(word) == encode(32'h7777_77AA), "merge over a single upset");
  endtask

  // Fetch reads an uncorrectable word ahead three times and no packet uses it, so nothing is
  // reported. The report of a packet that faulted on it then gives one event with the syndrome.
  task automatic test_read_ahead();
    int word;
    int start;
    logic [CodeWidth-1:0] code;
    begin_test("read ahead");
    word = 1103;
    fresh_word(word, 32'h2468_ACE0);
    upset(word, 4, 36);
    start = event_log.size();
    report_pct = 0;
    for (int index = 0; index < 3; index++) begin
      push_fetch(cycle + 2 * index, word);
    end
    drain();
    report_pct = 50;
    expect_events(start, 0, word, 1'b1);
    report_q.push_back(word);
    drain();
    expect_events(start, 1, word, 1'b1);
    code = peek(word);
    if (event_log.size() == start + 1) begin
      check(event_log[start].kind == ErrUncorrected && event_log[start].syndrome ==
            7'((encode(code[31:0]) ^ code) >> 32), $sformatf(
            "report event kind %0d syndrome %h", event_log[start].kind,
            event_log[start].syndrome));
    end
    fresh_word(word, 32'h2468_ACE0);
  endtask

  // A fetched word with one upset is written by DMA k cycles after the array read. Fetches
  // of other words keep the array busy, so the DMA takes it by starvation at that cycle.
  task automatic test_writeback_cancel();
    int word;
    int at;
    begin_test("write-back cancel");
    for (int partial = 0; partial < 2; partial++) begin
      for (int delay = 1; delay <= 8; delay++) begin
        word = 1200 + delay;
        fresh_word(word, 32'h0BAD_0BAD);
        upset(word, delay, -1);
        at = cycle + 12;
        for (int index = -11; index < delay + 4; index++) begin
          push_fetch(at + index, index == 0 ? word : 1500 + index + 20);
        end
        push_dma(at + delay - 8, 1'b1, word, 32'h600D_600D, partial != 0 ? 4'h3 : 4'hF);
        drain();
        check(peek(word) == encode(partial != 0 ? 32'h0BAD_600D : 32'h600D_600D), $sformatf(
              "partial %0d delay %0d: word holds %h", partial, delay, peek(word)));
        record(word, 2 * longint'(cycle), current(word).value, 0);
      end
    end
  endtask

  task automatic test_scrub();
    int words[$];
    int start;
    begin_test("scrubber");
    start = event_log.size();
    for (int index = 0; index < 24; index++) begin
      int word;
      word = $urandom_range(ITCM_WORDS - 1);
      if (current(word).errs != 0 || ever_double[word]) begin
        continue;
      end
      upset(word, $urandom_range(CodeWidth - 1), -1);
      words.push_back(word);
    end
    fresh_word(77, 32'hD0D0_D0D0);
    upset(77, 1, 2);
    words.push_back(77);
    scrub_en = 1'b1;
    random_on = 1;
    p_hot = 0;
    p_fetch = 30;
    p_dma = 5;
    p_dma_write = 30;
    wait_cycles(ITCM_WORDS * (SCRUB_INTERVAL + 5) + 100);
    random_on = 0;
    drain();
    scrub_en = 1'b0;
    for (int index = 0; index < words.size(); index++) begin
      hist_t state;
      bit seen;
      state = current(words[index]);
      seen = 0;
      for (int entry = start; entry < event_log.size(); entry++) begin
        seen |= int'(event_log[entry].addr) == words[index];
      end
      check(seen || state.errs == 0, $sformatf("no event for upset word %h", words[index]));
      if (state.errs == 1) begin
        check(peek(words[index]) == encode(state.value), $sformatf("word %h not scrubbed",
                                                                   words[index]));
        record(words[index], 2 * longint'(cycle), state.value, 0);
      end
    end
    // the scrubber reports the word with two upsets as its own find
    begin
      bit seen_scrub;
      seen_scrub = 0;
      for (int entry = start; entry < event_log.size(); entry++) begin
        seen_scrub |= int'(event_log[entry].addr) == 77 && event_log[entry].kind == ErrScrub;
      end
      check(seen_scrub || current(77).errs == 0, "no scrubber event for the double upset at 77");
    end
    check_memory();
    fresh_word(77, 32'hD0D0_D0D0);
  endtask

  task automatic test_scrub_cancel();
    begin_test("scrubber cancel");
    for (int delay = 0; delay <= 8; delay++) begin
      reset_cycles = 1;
      reset_request = 1;
      while (reset_request) @(posedge clk);
      fresh_word(0, 32'h1111_1111);
      fresh_word(1, 32'h3333_3333);
      upset(0, 5 + delay, -1);
      upset(1, 30 - delay, -1);
      scrub_en = 1'b1;
      push_dma(cycle + delay, 1'b1, 0, 32'h2222_2222, 4'hF);
      wait_cycles(20);
      scrub_en = 1'b0;
      drain();
      check(peek(0) == encode(32'h2222_2222), $sformatf("delay %0d: word 0 holds %h", delay,
                                                         peek(0)));
      check(peek(1) == encode(32'h3333_3333), $sformatf("delay %0d: scrubber stopped", delay));
      record(1, 2 * longint'(cycle), 32'h3333_3333, 0);
    end
    // fetch keeps the array busy while the corrected word waits, and a starved DMA write
    // takes the array in between
    for (int delay = 0; delay <= 3; delay++) begin
      int start;
      reset_cycles = 1;
      reset_request = 1;
      while (reset_request) @(posedge clk);
      fresh_word(0, 32'h1111_1111);
      fresh_word(1, 32'h3333_3333);
      upset(0, 7 + delay, -1);
      upset(1, 20 + delay, -1);
      scrub_en = 1'b1;
      start = cycle;
      // the fetch denied to the DMA is the last, so the array is free the cycle after
      for (int index = 2; index <= 10 + delay; index++) begin
        push_fetch(start + index, 200 + index);
      end
      push_dma(start + 2, 1'b1, 0, 32'h2222_2222, 4'hF);
      drop_denied = 1;
      wait_cycles(40);
      drop_denied = 0;
      scrub_en = 1'b0;
      drain();
      check(peek(0) == encode(32'h2222_2222), $sformatf("busy delay %0d: word 0 holds %h",
                                                         delay, peek(0)));
      check(peek(1) == encode(32'h3333_3333), $sformatf("busy delay %0d: scrubber stopped",
                                                         delay));
      record(1, 2 * longint'(cycle), 32'h3333_3333, 0);
    end
  endtask

  // Three single upsets, six words apart, are corrected at the scrubber's pace. The pace is
  // SCRUB_INTERVAL when that exceeds the length of one step, which the interface does not
  // give, so below 8 cycles we only bound it.
  task automatic test_scrub_pacing();
    int words[3] = '{4, 10, 16};  // six words apart
    int fixed_at[3];
    int enabled_at;
    int spacing = 6;
    int gap;
    int slowest;  // cycles per word allowed
    int limit;
    bit pending;
    begin_test("scrubber pacing");
    reset_cycles = 1;
    reset_request = 1;
    while (reset_request) @(posedge clk);
    for (int index = 0; index <= words[2]; index++) begin
      if (current(index).errs != 0) begin
        fresh_word(index, current(index).value);
      end
    end
    foreach (words[index]) begin
      upset(words[index], 3 + 11 * index, -1);
      fixed_at[index] = -1;
    end
    slowest = SCRUB_INTERVAL > 8 ? int'(SCRUB_INTERVAL) : 8;
    limit = (words[2] + 2) * slowest + 20;
    scrub_en = 1'b1;
    enabled_at = cycle;
    pending = 1;
    while (pending && cycle - enabled_at < limit) begin
      @(posedge clk);
      #1;
      pending = 0;
      foreach (words[index]) begin
        if (fixed_at[index] < 0 && peek(words[index]) == encode(current(words[index]).value)) begin
          fixed_at[index] = cycle - enabled_at;
        end
        pending |= fixed_at[index] < 0;
      end
    end
    scrub_en = 1'b0;
    $display("  interval %0d: words %0d, %0d, %0d corrected %0d, %0d, %0d cycles after the enable",
             SCRUB_INTERVAL, words[0], words[1], words[2], fixed_at[0], fixed_at[1], fixed_at[2]);
    check(fixed_at[0] >= 0 && fixed_at[1] >= 0 && fixed_at[2] >= 0, $sformatf(
          "upsets not all corrected within %0d cycles", limit));
    // a step that writes back can be longer than the others, so below 8 cycles we only
    // compare the two gaps
    gap = fixed_at[1] - fixed_at[0];
    check(fixed_at[2] - fixed_at[1] == gap, $sformatf(
          "corrections %0d and %0d cycles apart for %0d words each, not a steady pace", gap,
          fixed_at[2] - fixed_at[1], words[1] - words[0]));
    check(gap >= spacing * int'(SCRUB_INTERVAL) && gap <= spacing * slowest, $sformatf(
          "%0d words scrubbed in %0d cycles at interval %0d", spacing, gap, SCRUB_INTERVAL));
    if (SCRUB_INTERVAL >= 8) begin
      check(gap == spacing * int'(SCRUB_INTERVAL), $sformatf(
            "%0d words scrubbed in %0d cycles, expected %0d", spacing, gap,
            spacing * int'(SCRUB_INTERVAL)));
      check(fixed_at[0] >= words[0] * int'(SCRUB_INTERVAL) &&
            fixed_at[0] <= words[0] * int'(SCRUB_INTERVAL) + 20, $sformatf(
            "word %0d corrected %0d cycles after the enable", words[0], fixed_at[0]));
    end
    foreach (words[index]) begin
      if (peek(words[index]) == encode(current(words[index]).value)) begin
        record(words[index], 2 * longint'(cycle), current(words[index]).value, 0);
      end
    end
    drain();
  endtask

  task automatic test_event_flood();
    int start;
    begin_test("event flood");
    new_hot_words();
    for (int index = 0; index < 8; index++) begin
      if (current(hot_words[index]).errs == 0) begin
        upset(hot_words[index], index, index + 20);
      end
    end
    start = event_log.size();
    fetch_flagged = 0;
    dma_flagged = 0;
    reports = 0;
    p_hot = 100;
    p_fetch = 100;
    p_drop = 0;
    p_dma = 80;
    p_dma_write = 0;
    random_on = 1;
    wait_cycles(300);
    random_on = 0;
    drain();
    check(event_log.size() - start == reports + dma_flagged, $sformatf(
          "%0d events for %0d fault reports and %0d DMA reads of double upsets",
          event_log.size() - start, reports, dma_flagged));
    check(fetch_flagged > 100, $sformatf("only %0d flagged fetches", fetch_flagged));
    p_drop = 10;
    p_dma_write = 50;
    for (int index = 0; index < 8; index++) begin
      fresh_word(hot_words[index], 32'(index));
    end
  endtask

  task automatic test_random(int cycles, int flip_rate);
    begin_test($sformatf("random flips %0d", flip_rate));
    p_flip = flip_rate;
    for (int phase = 0; phase < cycles / 500; phase++) begin
      new_hot_words();
      p_hot = phase % 3 == 0 ? 0 : phase % 3 == 1 ? 50 : 90;
      p_fetch = 40 + $urandom_range(60);
      p_dma = 10 + $urandom_range(50);
      random_on = 1;
      wait_cycles(500);
    end
    random_on = 0;
    p_flip = 0;
    drain();
    check_memory();
  endtask

  task automatic test_reset();
    begin_test("reset");
    for (int round = 0; round < 6; round++) begin
      new_hot_words();
      p_hot = 60;
      p_flip = 5;
      scrub_en = round % 2 == 1;
      random_on = 1;
      wait_cycles(150 + $urandom_range(200));
      reset_cycles = 1 + $urandom_range(3);
      push_fetch(0, hot_words[0]);
      push_dma(0, 1'b0, hot_words[1], 32'h0, 4'hF);
      reset_request = 1;
      while (reset_request) @(posedge clk);
      wait_cycles(100);
    end
    random_on = 0;
    p_flip = 0;
    scrub_en = 1'b0;
    drain();
    check_memory();
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    #1 rst_n = 1'b0;
    new_hot_words();
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    test_basic();
    test_starvation();
    test_ecc();
    test_read_ahead();
    test_writeback_cancel();
    test_event_flood();
    test_scrub_cancel();
    test_scrub_pacing();
    test_random(6000, 0);
    test_random(6000, 40);
    test_reset();
    test_scrub();
    begin
      int kinds[8];
      kinds = '{default: 0};
      foreach (event_log[index]) kinds[event_log[index].kind]++;
      $display("events: %0d corrected, %0d fetch, %0d DMA, %0d scrubber", kinds[ErrCorrected],
               kinds[ErrUncorrected], kinds[ErrDma], kinds[ErrScrub]);
      check(kinds[ErrCorrected] > 0 && kinds[ErrUncorrected] > 0 && kinds[ErrDma] > 0 &&
            kinds[ErrScrub] > 0, "an event kind of some reader was never seen");
    end
    $display("tb_itcm ITCM_WORDS=%0d SCRUB_INTERVAL=%0d", ITCM_WORDS, SCRUB_INTERVAL);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_itcm failed");
    end
    $finish;
  end

  initial begin
    #(64'd200_000_000);
    $fatal(1, "tb_itcm timed out");
  end

endmodule
