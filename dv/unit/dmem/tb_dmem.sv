// DTCM unit test against a word-history model of the memory.
module tb_dmem #(
    parameter int unsigned DTCM_WORDS = 32768,
    parameter int unsigned BANKS      = 16
);

  import hii_pkg::*;

  localparam int unsigned AddrWidth = $clog2(DTCM_WORDS);
  localparam int unsigned BankWidth = $clog2(BANKS);
  localparam int unsigned RowWidth = AddrWidth - BankWidth;
  localparam int unsigned CodeWidth = 22;
  localparam int unsigned Window = 400;  // cycles of history kept per word

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  dm_read_t rd_b, rd_c, rd_d;
  logic ac1_valid, ac1_advance, ac1_hold, ac2_advance, r_advance, flush;
  dm_rdata_t rdata_b, rdata_c, rdata_d;
  dm_write_t wr_e, wr_f;
  logic w_hold;
  logic w_force;
  tcm_req_t ext_req;
  logic ext_ready;
  tcm_rsp_t ext_rsp;
  logic ext_keep;
  mmr_req_t mmr_req;
  mmr_rsp_t mmr_rsp;
  logic itcm_scrub_en;
  err_event_t err_event;

  always #5 clk = ~clk;

  hii_pkg::err_event_t cfg_event;

  hii_dmem #(
      .DTCM_WORDS(DTCM_WORDS),
      .BANKS     (BANKS)
  ) u_dut (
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
      .flush_i        (flush),
      .rdata_b_o      (rdata_b),
      .rdata_c_o      (rdata_c),
      .rdata_d_o      (rdata_d),
      .wr_e_i         (wr_e),
      .wr_f_i         (wr_f),
      .w_hold_o       (w_hold),
      .w_force_o      (w_force),
      .ext_req_i      (ext_req),
      .ext_ready_o    (ext_ready),
      .ext_rsp_o      (ext_rsp),
      .ext_keep_i     (ext_keep),
      .mmr_req_i      (mmr_req),
      .mmr_rsp_o      (mmr_rsp),
      .itcm_scrub_en_o(itcm_scrub_en),
      .err_event_o    (err_event),
      .cfg_event_o    (cfg_event)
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

  // ---------------------------------------------------------------------------
  // CODE AND MAPPING (from the specification)
  // ---------------------------------------------------------------------------
  localparam hii_secded_pkg::rows_t Rows = hii_secded_pkg::rows(16, 6);

  function automatic logic [CodeWidth-1:0] encode(logic [15:0] data);
    logic [5:0] check_bits;
    for (int row = 0; row < 6; row++) begin
      check_bits[row] = ^(data & Rows[row][15:0]);
    end
    return {check_bits, data};
  endfunction

  function automatic int bank_of(int word);
    return ((word >> (RowWidth + 1)) << 1) | (word & 1);
  endfunction

  function automatic int row_of(int word);
    return (word >> 1) & ((1 << RowWidth) - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // BACKDOOR
  // ---------------------------------------------------------------------------
  // Bank arrays are reached through generate blocks, so each block serves requests for its
  // own bank. A snapshot copies every bank at once.
  localparam int unsigned BankRows = DTCM_WORDS / BANKS;

  int bd_op, bd_bank, bd_row, bd_bit;
  int bd_served;
  logic [CodeWidth-1:0] bd_value;
  logic [CodeWidth-1:0] image[BANKS][BankRows];
  event bd_go;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_backdoor
    always begin
      @(bd_go);
      if (bd_op == 3) begin
        for (int row = 0; row < BankRows; row++) begin
          image[bank][row] = u_dut.gen_bank[bank].u_sram.peek(row[RowWidth-1:0]);
        end
        bd_served++;
      end else if (bd_bank == bank) begin
        case (bd_op)
          0: bd_value = u_dut.gen_bank[bank].u_sram.peek(bd_row[RowWidth-1:0]);
          1: u_dut.gen_bank[bank].u_sram.flip_bit(bd_row[RowWidth-1:0], bd_bit);
          default: u_dut.gen_bank[bank].u_sram.poke(bd_row[RowWidth-1:0], bd_value);
        endcase
        bd_served++;
      end
    end
  end

  task automatic backdoor(int op, int count);
    bd_served = 0;
    bd_op = op;
    ->bd_go;
    wait (bd_served == count);
  endtask

  task automatic peek(int word, output logic [CodeWidth-1:0] value);
    bd_bank = bank_of(word);
    bd_row = row_of(word);
    backdoor(0, 1);
    value = bd_value;
  endtask

  task automatic flip(int word, int bit_index);
    bd_bank = bank_of(word);
    bd_row = row_of(word);
    bd_bit = bit_index;
    backdoor(1, 1);
  endtask

  // ---------------------------------------------------------------------------
  // MEMORY MODEL
  // ---------------------------------------------------------------------------
  // A data write in cycle c takes stamp 2c+1. A bit flip made during cycle c takes stamp 2c,
  // so the read sampled at the end of cycle c sees both.
  typedef struct {
    longint      stamp;
    logic [15:0] value;
    int          errs;
  } hist_t;

  hist_t hist[DTCM_WORDS][$];
  bit ever_flipped[DTCM_WORDS];
  bit ever_double[DTCM_WORDS];

  function automatic hist_t state_at(int word, longint stamp_limit);
    for (int index = hist[word].size() - 1; index >= 0; index--) begin
      if (hist[word][index].stamp < stamp_limit) begin
        return hist[word][index];
      end
    end
    return '{stamp: -1, value: 16'h0000, errs: 0};
  endfunction

  function automatic hist_t current(int word);
    return state_at(word, 64'h7FFF_FFFF_FFFF_FFFF);
  endfunction

  function automatic void record(int word, longint stamp, logic [15:0] value, int errs);
    hist[word].push_back('{stamp: stamp, value: value, errs: errs});
    while (hist[word].size() > 2 && hist[word][1].stamp < 2 * (longint'(cycle) - longint'(Window))) begin
      void'(hist[word].pop_front());
    end
  endfunction

  // Does a read sampled at the end of cycle c fit this result?
  function automatic bit read_fits(dm_read_t rd, dm_rdata_t result, int at_cycle);
    int words;
    int base;
    words = rd.wide ? 2 : 1;
    base  = rd.wide ? (int'(rd.addr) & ~1) : int'(rd.addr);
    for (int half = 0; half < words; half++) begin
      hist_t state;
      state = state_at(base + half, 2 * longint'(at_cycle) + 1);
      if (state.errs == 0) begin
        if (result.data[16*half+:16] !== state.value || result.corr[half] || result.uncorr[half]) begin
          return 1'b0;
        end
      end else if (state.errs == 1) begin
        if (result.data[16*half+:16] !== state.value || result.uncorr[half]) begin
          return 1'b0;
        end
      end else if (!result.uncorr[half]) begin
        return 1'b0;
      end
    end
    if (!rd.wide && (result.data[31:16] !== 16'h0 || result.corr[1] || result.uncorr[1])) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          valid;
    int          at;         // not before this cycle
    dm_read_t    rd[3];
    int          t_first;    // first cycle the reads could go
    int          t_last;     // cycle it left AC1
    bit          expect_on;  // exact expected data on port C
    logic [31:0] expect_c;
    int          id;
  } pkt_t;

  typedef struct {
    int        at;
    dm_write_t e;
    dm_write_t f;
  } store_t;

  typedef struct {
    int       at;
    tcm_req_t req;
  } dma_t;

  typedef struct {
    int          due;
    bit          read;
    bit          error;
    bit          error_free;  // either answer allowed
    bit [1:0]    check_half;
    logic [31:0] data;
  } dma_rsp_t;

  pkt_t pkt_q[$];
  store_t store_q[$];
  dma_t dma_q[$];
  dma_rsp_t rsp_q[$];
  err_event_t event_log[$];

  // random traffic knobs, in percent
  bit random_on = 0;
  int p_pkt = 70, p_read = 60, p_wide = 30, p_store = 40, p_dma = 30, p_hold = 15;
  int p_dma_write = 50;
  int p_raw = 10, p_flush = 2, p_flip = 0, p_hot = 50, p_split = 10;
  int hot_words                                                 [8];
  int hold_until = -1;  // R held up to and including this cycle
  bit reset_request = 0;
  int reset_cycles = 0;

  // engine state
  pkt_t ac1, ac2, rs;
  store_t w_cur;
  bit w_cur_valid = 0;
  bit w_hold_prev = 0;
  bit [1:0][1:0] w_done = '0;  // [port][half] written while W held its packet
  bit w_split_done = 0;
  int w_force_count = 0;
  dma_t dma_cur;
  bit dma_cur_valid = 0;
  int dma_wait = 0;
  int last_dma_wait = 0;
  bit keep_on = 0;  // a due request behind the presented one keeps the starvation count
  int ac1_hold_count = 0;
  bit rs_first = 0;
  int core_flagged = 0;  // words flagged in the first cycle of R
  int dma_flagged = 0;   // DMA halves read with two upsets
  int core_uncorr_open[int];  // uncorrectable core reads per word still to be reported
  int dma_uncorr_open[int];  // the same for DMA reads
  bit scrub_on = 0;  // SCRUB_CTRL bit 0 as last written
  int scrub_last = -1000;  // last cycle the scrubber was enabled
  localparam int unsigned ScrubEventDelay = 40;  // scrubber read to event, queue included
  int w_hold_count = 0;
  int next_id = 0;
  int last_dma_accept = -1;

  function automatic int pick_word();
    if ($urandom_range(99) < p_hot) begin
      return hot_words[$urandom_range(7)];
    end
    return $urandom_range(DTCM_WORDS - 1);
  endfunction

  function automatic dm_read_t random_read();
    dm_read_t rd;
    rd = '0;
    if ($urandom_range(99) < p_read) begin
      rd.valid = 1'b1;
      rd.wide  = $urandom_range(99) < p_wide;
      rd.addr  = daddr_t'(pick_word());
    end
    return rd;
  endfunction

  function automatic dm_write_t random_write();
    dm_write_t wr;
    wr.valid = 1'b1;
    wr.wide  = $urandom_range(99) < p_wide;
    wr.addr  = daddr_t'(pick_word());
    wr.data  = $urandom();
    return wr;
  endfunction

  function automatic tcm_req_t random_dma();
    tcm_req_t req;
    logic [3:0] strobes[8] = '{4'hF, 4'hF, 4'h3, 4'hC, 4'h0, 4'h1, 4'h8, 4'h7};
    req = '0;
    req.valid = 1'b1;
    req.write = $urandom_range(99) < p_dma_write;
    req.addr = 24'(pick_word());
    if ($urandom_range(99) < 3) begin
      req.addr = 24'(DTCM_WORDS + $urandom_range(100));
    end
    req.wdata = $urandom();
    req.strb  = strobes[$urandom_range(7)];
    return req;
  endfunction

  function automatic void new_hot_words();
    int block;
    int row;
    block = $urandom_range(BANKS / 2 - 1);
    row   = $urandom_range((1 << RowWidth) - 4);
    for (int index = 0; index < 8; index++) begin
      // two rows of two blocks, so words share banks, rows and pairs
      hot_words[index] = ((index < 4 ? block : (block + 1) % (BANKS / 2)) << (RowWidth + 1)) |
          ((row + (index >> 1) % 2) << 1) | (index & 1);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // DMA MODEL
  // ---------------------------------------------------------------------------
  task automatic dma_accepted(tcm_req_t req);
    dma_rsp_t rsp;
    int base;
    bit reject;
    rsp = '{
        due: cycle + 2,
        read: !req.write,
        error: 0,
        error_free: 0,
        check_half: 2'b00,
        data: 32'h0
    };
    base = int'(req.addr) & ~1;
    reject = int'(req.addr) >= DTCM_WORDS;
    if (req.write && (^req.strb[1:0] || ^req.strb[3:2])) begin
      reject = 1'b1;
    end
    if (reject) begin
      rsp.error = 1'b1;
    end else if (req.write) begin
      for (int half = 0; half < 2; half++) begin
        if (&req.strb[2*half+:2]) begin
          record(base + half, 2 * longint'(cycle) + 1, req.wdata[16*half+:16], 0);
        end
      end
    end else begin
      for (int half = 0; half < 2; half++) begin
        hist_t state;
        state = state_at(base + half, 2 * longint'(cycle) + 1);
        if (state.errs >= 2) begin
          rsp.error = 1'b1;
          dma_flagged++;
          dma_uncorr_open[base+half]++;
        end else begin
          rsp.check_half[half]  = 1'b1;
          rsp.data[16*half+:16] = state.value;
        end
      end
    end
    rsp_q.push_back(rsp);
  endtask

  // ---------------------------------------------------------------------------
  // ENGINE
  // ---------------------------------------------------------------------------
  task automatic drive_idle();
    rd_b = '0;
    rd_c = '0;
    rd_d = '0;
    ac1_valid = 1'b0;
    ac1_advance = 1'b0;
    ac2_advance = 1'b0;
    r_advance = 1'b0;
    flush = 1'b0;
    wr_e = '0;
    wr_f = '0;
    ext_req = '0;
    ext_keep = 1'b0;
  endtask

  task automatic engine_clear();
    ac1.valid = 0;
    ac2.valid = 0;
    rs.valid = 0;
    w_cur_valid = 0;
    w_hold_prev = 0;
    w_done = '0;
    w_split_done = 0;
    dma_cur_valid = 0;
    dma_wait = 0;
    rsp_q.delete();
    core_uncorr_open.delete();
    dma_uncorr_open.delete();
    scrub_on = 0;
  endtask

  task automatic check_packet(pkt_t pkt, dm_rdata_t result[3]);
    string names[3] = '{"B", "C", "D"};
    for (int port = 0; port < 3; port++) begin
      bit fits;
      if (!pkt.rd[port].valid) begin
        continue;
      end
      fits = 1'b0;
      for (int at = pkt.t_first; at <= pkt.t_last && !fits; at++) begin
        fits = read_fits(pkt.rd[port], result[port], at);
      end
      check(pkt.t_first >= 0 && fits, $sformatf(
            "packet %0d port %s addr %h wide %0d: data %h corr %b uncorr %b, window %0d..%0d",
            pkt.id,
            names[port],
            pkt.rd[port].addr,
            pkt.rd[port].wide,
            result[port].data,
            result[port].corr,
            result[port].uncorr,
            pkt.t_first,
            pkt.t_last
            ));
    end
    if (pkt.expect_on) begin
      check(result[1].data === pkt.expect_c, $sformatf(
            "packet %0d port C %h, expected %h", pkt.id, result[1].data, pkt.expect_c));
    end
  endtask

  task automatic check_event(err_event_t event_in);
    int word;
    word = int'(event_in.addr);
    check(event_in.array == ArrDtcm && word < DTCM_WORDS && int'(event_in.bank) == bank_of(word),
          $sformatf("event fields %p", event_in));
    if (word < DTCM_WORDS) begin
      check(ever_flipped[word], $sformatf("event on word %h that was never upset", word));
      if (err_uncorrectable(event_in.kind)) begin
        check(ever_double[word], $sformatf("uncorrectable event on word %h", word));
      end
      check(event_in.syndrome != 0, "event without syndrome");
      // the kind names the reader
      case (event_in.kind)
        ErrCorrected: ;
        ErrUncorrected: begin
          check(core_uncorr_open.exists(word) && core_uncorr_open[word] > 0, $sformatf(
                "core-read event on word %h that no core port flagged", word));
          if (core_uncorr_open.exists(word)) core_uncorr_open[word]--;
        end
        ErrDma: begin
          check(dma_uncorr_open.exists(word) && dma_uncorr_open[word] > 0, $sformatf(
                "DMA event on word %h that no DMA read found uncorrectable", word));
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
    int open_core;
    int open_dma;
    open_core = 0;
    open_dma  = 0;
    foreach (core_uncorr_open[word]) open_core += core_uncorr_open[word];
    foreach (dma_uncorr_open[word]) open_dma += dma_uncorr_open[word];
    check(open_core == 0 && open_dma == 0, $sformatf(
          "%0d core and %0d DMA uncorrectable reads without an event", open_core, open_dma));
  endtask

  task automatic random_flip();
    int word;
    int first;
    int second;
    hist_t state;
    word  = pick_word();
    state = current(word);
    if (state.errs != 0) begin
      return;
    end
    first = $urandom_range(CodeWidth - 1);
    flip(word, first);
    ever_flipped[word] = 1'b1;
    if ($urandom_range(99) < 25) begin
      second = (first + 1 + $urandom_range(CodeWidth - 2)) % CodeWidth;
      flip(word, second);
      ever_double[word] = 1'b1;
      record(word, 2 * longint'(cycle), state.value, 2);
    end else begin
      record(word, 2 * longint'(cycle), state.value, 1);
    end
  endtask

  initial begin : engine
    drive_idle();
    mmr_req = '0;
    engine_clear();
    forever begin
      bit hold_r;
      dm_rdata_t result[3];

      @(negedge clk);

      // RESET
      if (reset_request) begin
        rst_n = 1'b0;
        drive_idle();
        engine_clear();
        for (int index = 0; index < reset_cycles; index++) begin
          @(posedge clk);
          cycle++;
          @(negedge clk);
        end
        rst_n = 1'b1;
        reset_request = 0;
      end

      // AC1 PACKET
      if (!ac1.valid) begin
        if (pkt_q.size() != 0 && pkt_q[0].at <= cycle) begin
          ac1 = pkt_q.pop_front();
          ac1.valid = 1;
        end else if (random_on && $urandom_range(99) < p_pkt) begin
          ac1 = '{
              valid: 1,
              at: cycle,
              rd: '{random_read(), random_read(), random_read()},
              t_first: -1,
              t_last: -1,
              expect_on: 0,
              expect_c: 0,
              id: 0
          };
        end
        if (ac1.valid) begin
          ac1.t_first = -1;
          ac1.id = next_id++;
        end
      end
      ac1_valid = ac1.valid && !(random_on && $urandom_range(99) < p_raw);
      rd_b = ac1.valid ? ac1.rd[0] : '0;
      rd_c = ac1.valid ? ac1.rd[1] : '0;
      rd_d = ac1.valid ? ac1.rd[2] : '0;
      if (ac1_valid && ac1.t_first < 0) begin
        ac1.t_first = cycle;
      end

      // W STORES
      if (!w_hold_prev) begin
        w_cur_valid = 0;
        if (store_q.size() != 0 && store_q[0].at <= cycle) begin
          w_cur = store_q.pop_front();
          w_cur_valid = 1;
        end else if (random_on && $urandom_range(99) < p_store) begin
          w_cur.e = random_write();
          w_cur.f = $urandom_range(99) < 40 ? random_write() : '0;
          if ($urandom_range(99) < 50) begin
            w_cur.e.valid = 1'b0;
          end
          if ($urandom_range(99) < p_split && w_cur.e.valid && w_cur.f.valid) begin
            w_cur.f.addr = w_cur.e.addr ^ daddr_t'($urandom_range(1) << 1);
          end
          w_cur_valid = 1;
        end
      end
      wr_e = w_cur_valid ? w_cur.e : '0;
      wr_f = w_cur_valid ? w_cur.f : '0;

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
      ext_req  = dma_cur_valid ? dma_cur.req : '0;
      ext_keep = keep_on && dma_cur_valid && dma_q.size() != 0 && dma_q[0].at <= cycle;

      // UPSETS
      if (random_on && p_flip != 0 && $urandom_range(999) < p_flip) begin
        random_flip();
      end

      // HOLDS AND FLUSH
      hold_r = cycle <= hold_until || (random_on && $urandom_range(99) < p_hold);
      flush  = random_on && $urandom_range(999) < 10 * p_flush;
      #1;
      ac2_advance = !(w_hold || hold_r);
      r_advance   = ac2_advance;
      ac1_advance = ac1.valid && ac1_valid && !ac1_hold && ac2_advance && !flush;
      #1;

      // SAMPLE
      result = '{rdata_b, rdata_c, rdata_d};
      if (rs.valid && r_advance && !flush) begin
        check_packet(rs, result);
      end
      if (rs.valid && rs_first) begin
        for (int port = 0; port < 3; port++) begin
          core_flagged += $countones(result[port].corr | result[port].uncorr);
          for (int half = 0; half < 2; half++) begin
            if (result[port].uncorr[half]) begin
              core_uncorr_open[(rs.rd[port].wide ? int'(rs.rd[port].addr) & ~1 :
                                int'(rs.rd[port].addr)) + half]++;
            end
          end
        end
      end
      if (scrub_on) scrub_last = cycle;
      rs_first = 0;
      if (ac1_hold) ac1_hold_count++;
      if (w_hold) w_hold_count++;

      // A forced request goes ahead of W, which writes nothing and holds. A store to a word of
      // a forced DMA write counts as written just before it. Otherwise E goes first and F
      // waits one cycle when the two share a bank.
      if (w_force) w_force_count++;
      check(w_hold == (w_force ? wr_e.valid || wr_f.valid :
                       stores_meet(wr_e, wr_f) && !w_split_done), "W hold");
      for (int port = 0; port < 2; port++) begin
        dm_write_t wr;
        int base;
        wr   = port == 0 ? wr_e : wr_f;
        base = wr.wide ? int'(wr.addr) & ~1 : int'(wr.addr);
        for (int half = 0; half < (wr.wide ? 2 : 1); half++) begin
          bit written;
          if (!wr.valid || w_done[port][half]) begin
            written = 0;
          end else if (w_force) begin
            written = ext_req.valid && ext_ready && ext_req.write &&
                (base + half) >> 1 == int'(ext_req.addr) >> 1 &&
                &ext_req.strb[2*((base+half)&1)+:2];
          end else begin
            written = port == 0 || !w_hold;
          end
          if (written) begin
            record(base + half, 2 * longint'(cycle) + 1, wr.data[16*half+:16], 0);
            w_done[port][half] = 1;
          end
        end
      end
      if (w_hold) begin
        w_split_done |= !w_force;
      end else begin
        w_done = '0;
        w_split_done = 0;
      end
      w_hold_prev = w_hold;

      if (ext_req.valid && ext_ready) begin
        dma_accepted(ext_req);
        dma_cur_valid   = 0;
        last_dma_wait   = dma_wait;
        last_dma_accept = cycle;
      end else if (ext_req.valid) begin
        dma_wait++;
      end
      check(!ext_ready || ext_req.valid, "ready without a request");

      if (ext_rsp.valid) begin
        if (rsp_q.size() == 0) begin
          check(0, "DMA response without a request");
        end else begin
          dma_rsp_t rsp;
          rsp = rsp_q.pop_front();
          check(rsp.due == cycle, $sformatf("DMA response at %0d, expected %0d", cycle, rsp.due));
          check(ext_rsp.error == rsp.error, $sformatf(
                "DMA error %0d, expected %0d", ext_rsp.error, rsp.error));
          for (int half = 0; half < 2; half++) begin
            if (rsp.check_half[half] && !rsp.error) begin
              check(ext_rsp.rdata[16*half+:16] === rsp.data[16*half+:16], $sformatf(
                    "DMA read %h, expected %h", ext_rsp.rdata, rsp.data));
            end
          end
        end
      end
      check(rsp_q.size() == 0 || rsp_q[0].due >= cycle, "DMA response missing");

      if (err_event.valid) begin
        event_log.push_back(err_event);
        check_event(err_event);
      end

      // STAGES
      if (flush) begin
        ac1.valid = 0;
        ac2.valid = 0;
        rs.valid  = 0;
      end else begin
        if (r_advance) begin
          rs.valid = 0;
        end
        if (ac2_advance) begin
          rs = ac2;
          rs_first = ac2.valid;
          ac2.valid = 0;
        end
        if (ac1_advance) begin
          ac1.t_last = cycle;
          ac2 = ac1;
          ac1.valid = 0;
        end
      end

      @(posedge clk);
      cycle++;
    end
  end

  // ---------------------------------------------------------------------------
  // TEST HELPERS
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    random_on = 0;
    while (pkt_q.size() != 0 || store_q.size() != 0 || dma_q.size() != 0 || ac1.valid ||
           ac2.valid || rs.valid || dma_cur_valid || w_cur_valid || rsp_q.size() != 0) begin
      @(posedge clk);
    end
    wait_cycles(40);
    check_open_events();
  endtask

  function automatic dm_read_t read_of(int word, bit wide);
    return '{valid: 1'b1, addr: daddr_t'(word), wide: wide};
  endfunction

  function automatic dm_write_t write_of(int word, bit wide, logic [31:0] data);
    return '{valid: 1'b1, addr: daddr_t'(word), wide: wide, data: data};
  endfunction

  // Queues stay sorted by start cycle, in push order for equal cycles
  task automatic insert_packet(pkt_t pkt);
    int index;
    index = pkt_q.size();
    while (index > 0 && pkt_q[index-1].at > pkt.at) index--;
    pkt_q.insert(index, pkt);
  endtask

  task automatic push_packet(int at, dm_read_t b, dm_read_t c, dm_read_t d);
    insert_packet('{valid: 1, at: at, rd: '{b, c, d}, t_first: -1, t_last: -1, expect_on: 0,
                  expect_c: 0, id: 0});
  endtask

  task automatic push_store(int at, dm_write_t e, dm_write_t f);
    int index;
    index = store_q.size();
    while (index > 0 && store_q[index-1].at > at) index--;
    store_q.insert(index, '{at: at, e: e, f: f});
  endtask

  task automatic push_dma(int at, bit write, int word, logic [31:0] data, logic [3:0] strb);
    int index;
    index = dma_q.size();
    while (index > 0 && dma_q[index-1].at > at) index--;
    dma_q.insert(index,
                 '{
                     at: at,
                     req: '{
                         valid: 1'b1,
                         write: write,
                         addr: 24'(word),
                         wdata: data,
                         strb: strb
                     }
                 });
  endtask

  task automatic mmr_access(bit write, int offset, logic [15:0] wdata, output logic [15:0] rdata);
    @(negedge clk);
    if (write && offset == 0) begin
      scrub_on = wdata[0];
    end
    mmr_req = '{
        valid: 1'b1,
        write: write,
        pair: 1'b0,
        addr: MmrDmemBase + daddr_t'(offset),
        wdata: wdata,
        wdata_hi: '0,
        user: 1'b0
    };
    #3;
    rdata = mmr_rsp.rdata;
    @(posedge clk);
    #1;
    mmr_req = '0;
  endtask

  task automatic mmr_write(int offset, logic [15:0] wdata);
    logic [15:0] unused;
    mmr_access(1'b1, offset, wdata, unused);
  endtask

  task automatic mmr_read(int offset, output logic [15:0] rdata);
    mmr_access(1'b0, offset, 16'h0, rdata);
  endtask

  // Final check: every word decodes to its model value with the upsets the model allows
  task automatic check_memory(int first, int last);
    int bad;
    bad = 0;
    backdoor(3, BANKS);
    for (int word = first; word <= last; word++) begin
      logic [CodeWidth-1:0] raw;
      hist_t state;
      int distance;
      raw = image[bank_of(word)][row_of(word)];
      state = current(word);
      distance = $countones(raw ^ encode(state.value));
      if (!(state.errs == 0 ? distance == 0 : state.errs == 1 ? distance <= 1 : distance == 2)) begin
        bad++;
        if (bad <= 10) begin
          $display("  word %h raw %h model %h errs %0d distance %0d", word, raw, state.value,
                   state.errs, distance);
        end
      end
    end
    check(bad == 0, $sformatf("%0d words differ from the model in %0d..%0d", bad, first, last));
  endtask

  // Word of a bank and row; banks past the last wrap around
  function automatic bit stores_meet(dm_write_t e, dm_write_t f);
    if (!e.valid || !f.valid) begin
      return 0;
    end
    if (e.wide || f.wide) begin
      return bank_of(int'(e.addr) | 1) == bank_of(int'(f.addr) | 1);
    end
    return bank_of(int'(e.addr)) == bank_of(int'(f.addr));
  endfunction

  function automatic int word_at(int bank, int row);
    int wrapped;
    wrapped = bank % BANKS;
    return ((wrapped >> 1) << (RowWidth + 1)) | ((row % (1 << RowWidth)) << 1) | (wrapped & 1);
  endfunction

  task automatic begin_test(string name);
    test_name = name;
    $display("cycle %0d: %s", cycle, name);
  endtask

  task automatic fresh_word(int word, logic [15:0] value);
    push_dma(cycle, 1'b1, word & ~1, {value, value}, word[0] ? 4'hC : 4'h3);
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic test_registers();
    logic [15:0] value;
    begin_test("registers");
    mmr_read(0, value);
    check(value == 16'h0000, $sformatf("SCRUB_CTRL reset %h", value));
    mmr_read(1, value);
    check(value == 16'h0100, $sformatf("SCRUB_RATE reset %h", value));
    mmr_read(2, value);
    check(value == 16'h0000, $sformatf("SCRUB_ADDR reset %h", value));
    mmr_read(3, value);
    check(value == 16'h0000, $sformatf("SCRUB_FIXED reset %h", value));
    check(!itcm_scrub_en, "ITCM scrub enabled after reset");
    mmr_write(0, 16'h0002);
    mmr_read(0, value);
    check(value == 16'h0002 && itcm_scrub_en, "ITCM scrub enable bit");
    mmr_write(0, 16'h0000);
    mmr_write(1, 16'h1234);
    mmr_read(1, value);
    check(value == 16'h1234, "SCRUB_RATE write");
    mmr_write(1, 16'h0100);
    mmr_write(2, 16'h5555);
    mmr_read(2, value);
    check(value == 16'h0000, "SCRUB_ADDR is read only");
    mmr_read(7, value);
    check(value == 16'h0000 && !mmr_rsp.error, "unused offset reads zero");
  endtask

  task automatic test_basic();
    begin_test("basic");
    // stores, narrow and wide, then reads on every port
    for (int index = 0; index < 16; index++) begin
      int word;
      word = word_at(index % BANKS, index * 7);
      push_store(cycle, write_of(word, 1'b0, 32'hA000 + index), '0);
      push_store(cycle, '0, write_of(
                 word_at(
                     (index + 2) % BANKS, index
                 ) & ~1,
                 1'b1,
                 {
                   16'hB000 + 16'(index), 16'hC000 + 16'(index)
                 }
                 ));
    end
    drain();
    for (int index = 0; index < 16; index++) begin
      int word;
      word = word_at(index % BANKS, index * 7);
      push_packet(cycle, read_of(word, 1'b0), read_of(word_at((index + 2) % BANKS, index), 1'b1),
                  read_of(word ^ 1, 1'b0));
    end
    // DMA halves, a single byte strobe and an address past the end
    push_dma(cycle, 1'b1, 100, 32'h1111_2222, 4'hF);
    push_dma(cycle, 1'b1, 102, 32'h3333_4444, 4'h3);
    push_dma(cycle, 1'b1, 102, 32'h5555_6666, 4'hC);
    push_dma(cycle, 1'b1, 104, 32'h7777_8888, 4'h1);
    push_dma(cycle, 1'b0, 100, 32'h0, 4'hF);
    push_dma(cycle, 1'b0, 102, 32'h0, 4'h0);
    push_dma(cycle, 1'b0, 105, 32'h0, 4'hF);
    push_dma(cycle, 1'b0, DTCM_WORDS, 32'h0, 4'hF);
    push_dma(cycle, 1'b1, DTCM_WORDS + 4, 32'h0, 4'hF);
    drain();
    push_packet(cycle, read_of(100, 1'b1), read_of(102, 1'b1), read_of(105, 1'b0));
    drain();
    check(current(102).value == 16'h4444 && current(103).value == 16'h5555, "DMA halves");
    check(current(104).value == 16'h0000, "single byte strobe wrote nothing");
  endtask

  task automatic test_conflicts();
    int start_holds;
    int word;
    begin_test("conflicts");
    word = word_at(4, 10);
    // three reads of one bank: two hold cycles
    drain();
    start_holds = ac1_hold_count;
    push_packet(cycle, read_of(word, 1'b0), read_of(word_at(4, 11), 1'b0), read_of(
                word_at(4, 12), 1'b0));
    drain();
    check(ac1_hold_count - start_holds == 2, $sformatf(
          "three reads of one bank held %0d cycles", ac1_hold_count - start_holds));
    // a wide read and a narrow read of its odd bank
    start_holds = ac1_hold_count;
    push_packet(cycle, '0, read_of(word_at(4, 20), 1'b1), read_of(word_at(5, 21), 1'b0));
    drain();
    check(ac1_hold_count - start_holds == 1, "wide against narrow on one bank");
    // reads of different banks: no hold
    start_holds = ac1_hold_count;
    push_packet(cycle, read_of(word_at(0, 3), 1'b0), read_of(word_at(2, 3), 1'b1), read_of(
                word_at(5, 3), 1'b0));
    drain();
    check(ac1_hold_count == start_holds, "separate banks held");
    // a W store on the bank of a read: the read waits one cycle
    start_holds = ac1_hold_count;
    push_store(cycle + 1, write_of(word_at(6, 1), 1'b0, 32'h1234), '0);
    push_packet(cycle + 1, '0, read_of(word_at(6, 2), 1'b0), '0);
    drain();
    check(ac1_hold_count - start_holds == 1, "read against a store on one bank");
    // two stores of one bank: W takes two cycles, F is kept on a shared word
    start_holds = w_hold_count;
    push_store(cycle, write_of(word_at(7, 5), 1'b0, 32'h1111), write_of(
               word_at(7, 6), 1'b0, 32'h2222));
    push_store(cycle, write_of(word_at(8, 5), 1'b0, 32'h3333), write_of(
               word_at(8, 5), 1'b0, 32'h4444));
    push_store(cycle, write_of(word_at(8, 9) & ~1, 1'b1, 32'h5555_6666), write_of(
               word_at(8, 9) & ~1, 1'b1, 32'h7777_8888));
    push_store(cycle, write_of(word_at(10, 9), 1'b0, 32'h5555), write_of(
               word_at(11, 9), 1'b0, 32'h6666));
    drain();
    check(w_hold_count - start_holds == 3, $sformatf(
          "store splits %0d, expected 3", w_hold_count - start_holds));
    check(current(word_at(8, 5)).value == 16'h4444, "second store kept");
    check(current(word_at(8, 9) & ~1).value == 16'h8888 && current(word_at(8, 9) | 1
          ).value == 16'h7777, "second wide store kept");
    check_memory(word_at(8, 0), word_at(8, 0) + 64);
  endtask

  task automatic test_dma_race();
    int word;
    int start_holds;
    int at;
    begin_test("dma race");
    word = word_at(3, 40);
    fresh_word(word, 16'hAAAA);
    // same cycle: the core read wins and sees the old word, DMA lands after it
    at = cycle + 2;
    insert_packet('{valid: 1, at: at, rd: '{'0, read_of(word, 1'b0), '0}, t_first: -1,
                  t_last: -1, expect_on: 1, expect_c: 32'h0000_AAAA, id: 0});
    push_dma(at, 1'b1, word & ~1, {16'h5555, 16'h5555}, word[0] ? 4'hC : 4'h3);
    drain();
    check(last_dma_wait == 1, $sformatf("DMA waited %0d cycles behind the read", last_dma_wait));
    check(current(word).value == 16'h5555, "DMA write after the read");
    // wide DMA read against a wide core store in one cycle: the store goes first
    at = cycle + 2;
    push_store(at, write_of(word & ~1, 1'b1, 32'h1357_2468), '0);
    push_dma(at, 1'b0, word & ~1, 32'h0, 4'hF);
    drain();
    // starved DMA: reads of its bank every cycle; core reads yield once it has waited seven
    at = cycle + 2;
    for (int index = 0; index < 14; index++) begin
      push_packet(at, '0, read_of(word_at(3, 41 + index), 1'b0), '0);
    end
    push_dma(at, 1'b1, word & ~1, {16'h7E7E, 16'h7E7E}, word[0] ? 4'hC : 4'h3);
    start_holds = ac1_hold_count;
    drain();
    check(last_dma_wait == 7, $sformatf("starved DMA waited %0d cycles", last_dma_wait));
    check(ac1_hold_count - start_holds == 1, $sformatf(
          "core held %0d cycles by the DMA", ac1_hold_count - start_holds));
    check(current(word).value == 16'h7E7E, "starved DMA written");
    // the read that loses to the DMA sees the new word
    at = cycle + 2;
    for (int index = 0; index < 8; index++) begin
      push_packet(at, '0, read_of(word_at(3, 41 + index), 1'b0), '0);
    end
    insert_packet('{valid: 1, at: at, rd: '{'0, read_of(word, 1'b0), '0}, t_first: -1,
                  t_last: -1, expect_on: 1, expect_c: 32'h0000_0F0F, id: 0});
    push_dma(at, 1'b1, word & ~1, {16'h0F0F, 16'h0F0F}, word[0] ? 4'hC : 4'h3);
    drain();
    check(current(word).value == 16'h0F0F, "DMA write before the losing read");
  endtask

  // A debug access taken ahead of a waiting DMA request keeps the starvation count, so core
  // reads still yield to the DMA request in the next cycle instead of it waiting out the bound
  // again
  task automatic test_starve_kept();
    int word;
    int start_holds;
    int at;
    begin_test("starvation count kept");
    word = word_at(3, 40);
    fresh_word(word, 16'hAAAA);
    keep_on = 1;
    at = cycle + 2;
    for (int index = 0; index < 24; index++) begin
      push_packet(at, '0, read_of(word_at(3, 41 + index), 1'b0), '0);
    end
    push_dma(at, 1'b1, word & ~1, {16'h1111, 16'h1111}, word[0] ? 4'hC : 4'h3);
    push_dma(at, 1'b1, word & ~1, {16'h2222, 16'h2222}, word[0] ? 4'hC : 4'h3);
    start_holds = ac1_hold_count;
    drain();
    keep_on = 0;
    check(last_dma_accept - at == 8, $sformatf(
          "the request behind the first was taken %0d cycles after both arrived, expected 8",
          last_dma_accept - at
          ));
    check(ac1_hold_count - start_holds == 2, $sformatf(
          "core held %0d cycles by the two requests, expected 2", ac1_hold_count - start_holds));
    check(current(word).value == 16'h2222, "second request written last");
  endtask

  // A forced DMA request goes ahead of W stores to its bank, which hold for that cycle, and a
  // forced DMA write over a store of the same word keeps the DMA value
  task automatic test_starve_stores();
    int word;
    int start_forces;
    int at;
    begin_test("DMA starved by stores");
    word = word_at(5, 70);
    fresh_word(word, 16'h3030);
    at = cycle + 2;
    for (int index = 0; index < 14; index++) begin
      push_store(at, write_of(word_at(5, 71 + index), 1'b0, 32'(16'h5100 + index)), write_of(
                 word_at(4, 71 + index), 1'b1, {16'(16'h5200 + index), 16'(16'h5300 + index)}));
    end
    push_dma(at, 1'b1, word & ~1, {16'h7171, 16'h7171}, word[0] ? 4'hC : 4'h3);
    start_forces = w_force_count;
    drain();
    check(last_dma_wait == 8, $sformatf("DMA waited %0d cycles behind stores", last_dma_wait));
    check(w_force_count - start_forces == 1, $sformatf(
          "%0d forced cycles, expected 1", w_force_count - start_forces));
    check(current(word).value == 16'h7171, "DMA written behind stores");
    // F stores the DMA word in every cycle: the DMA write is forced over the ninth store
    at = cycle + 2;
    for (int index = 0; index < 9; index++) begin
      push_store(at, write_of(word_at(3, 71 + index), 1'b0, 32'(16'h6100 + index)), write_of(
                 word, 1'b0, 32'(16'h6200 + index)));
    end
    push_dma(at, 1'b1, word & ~1, {16'h7272, 16'h7272}, word[0] ? 4'hC : 4'h3);
    drain();
    check(last_dma_wait == 8, $sformatf("DMA waited %0d cycles behind stores", last_dma_wait));
    check(current(word).value == 16'h7272, "forced DMA value kept over the store of its word");
    check_memory(word & ~1, word | 1);
  endtask

  // Core and scrubber reads wait in the cycle after a DMA request has waited 7 cycles and while
  // it is forced. Against reads of its bank the DMA read then takes the bank in that cycle;
  // behind stores, core reads of other banks lose that cycle and the forced one.
  task automatic test_starve_read_holds();
    int word;
    int start_holds;
    int at;
    begin_test("starved DMA read holds core reads");
    word = word_at(5, 90);
    fresh_word(word, 16'h5A5A);
    at = cycle + 2;
    for (int index = 0; index < 14; index++) begin
      push_packet(at, '0, read_of(word_at(5, 91 + index), 1'b0), '0);
    end
    push_dma(at, 1'b0, word, 32'h0, 4'hF);
    start_holds = ac1_hold_count;
    drain();
    check(last_dma_wait == 7, $sformatf("DMA read waited %0d cycles, expected 7", last_dma_wait));
    check(ac1_hold_count - start_holds == 1, $sformatf(
          "core held %0d cycles by the DMA read, expected 1", ac1_hold_count - start_holds));
    at = cycle + 2;
    for (int index = 0; index < 14; index++) begin
      push_store(at, write_of(word_at(5, 91 + index), 1'b0, 32'(16'h5500 + index)), '0);
      push_packet(at, '0, read_of(word_at(3, 91 + index), 1'b0), '0);
    end
    push_dma(at, 1'b0, word, 32'h0, 4'hF);
    start_holds = ac1_hold_count;
    drain();
    check(last_dma_wait == 8, $sformatf("DMA read waited %0d cycles, expected 8", last_dma_wait));
    check(ac1_hold_count - start_holds == 2, $sformatf(
          "core reads of other banks held %0d cycles, expected 2", ac1_hold_count - start_holds));
  endtask

  // Core reads of words with two upsets fill the event queue, and a starved DMA read still
  // takes its bank within the bound
  task automatic test_starve_events();
    int word;
    int at;
    int start;
    begin_test("DMA starved by read errors");
    word = word_at(2, 60);
    fresh_word(word, 16'h2626);
    for (int index = 0; index < 14; index++) begin
      for (int pair = 1; pair < 4; pair++) begin
        for (int half = 0; half < 2; half++) begin
          int target;
          hist_t state;
          target = word_at(2 * pair + half, 61 + index);
          state = current(target);
          if (state.errs == 0) begin
            flip(target, 3);
            flip(target, 11);
            ever_flipped[target] = 1;
            ever_double[target] = 1;
            record(target, 2 * longint'(cycle), state.value, 2);
          end
        end
      end
    end
    start = event_log.size();
    at = cycle + 2;
    for (int index = 0; index < 14; index++) begin
      push_packet(at, read_of(word_at(2, 61 + index), 1'b1), read_of(word_at(4, 61 + index), 1'b1),
                  read_of(word_at(6, 61 + index), 1'b1));
    end
    push_dma(at, 1'b0, word, 32'h0, 4'hF);
    drain();
    check(last_dma_wait == 8, $sformatf("DMA read waited %0d cycles, expected 8", last_dma_wait));
    check(event_log.size() - start >= 14 * 6, $sformatf(
          "%0d events for %0d words with two upsets", event_log.size() - start, 14 * 6));
    for (int index = 0; index < 14; index++) begin
      for (int pair = 1; pair < 4; pair++) begin
        fresh_word(word_at(2 * pair, 61 + index), 16'h0);
        fresh_word(word_at(2 * pair + 1, 61 + index), 16'h0);
      end
    end
  endtask

  task automatic expect_events(int start, int count, int word, bit uncorr);
    bit ok;
    ok = event_log.size() - start == count;
    for (int index = start; index < event_log.size(); index++) begin
      ok &= int'(event_log[index].addr) == word && err_uncorrectable(event_log[index].kind) == uncorr;
    end
    check(
        ok, $sformatf(
        "%0d events, expected %0d on %h (uncorr %0d)", event_log.size() - start, count, word, uncorr
        ));
  endtask

  task automatic test_ecc();
    int word;
    int start;
    logic [CodeWidth-1:0] raw;
    begin_test("ecc");
    // every bit of a word, read by the core: corrected, counted, written back
    for (int bit_index = 0; bit_index < CodeWidth; bit_index++) begin
      word = word_at(bit_index % BANKS, 100 + bit_index);
      fresh_word(word, 16'(16'h1000 * bit_index + 16'h0123));
      flip(word, bit_index);
      ever_flipped[word] = 1;
      record(word, 2 * longint'(cycle), current(word).value, 1);
      start = event_log.size();
      push_packet(cycle, read_of(word, 1'b0), read_of(word ^ 2, 1'b1), '0);
      drain();
      expect_events(start, 1, word, 1'b0);
      peek(word, raw);
      check(raw == encode(current(word).value), $sformatf("bit %0d not written back", bit_index));
      record(word, 2 * longint'(cycle), current(word).value, 0);
    end
    // DMA read of a single error: corrected data, no error, written back
    word = word_at(9, 300);
    fresh_word(word, 16'h4242);
    flip(word, 3);
    ever_flipped[word] = 1;
    record(word, 2 * longint'(cycle), 16'h4242, 1);
    start = event_log.size();
    push_dma(cycle, 1'b0, word, 32'h0, 4'hF);
    drain();
    expect_events(start, 1, word, 1'b0);
    peek(word, raw);
    check(raw == encode(16'h4242), "DMA correction not written back");
    record(word, 2 * longint'(cycle), 16'h4242, 0);
    // two flipped bits: flagged on the core port and the DMA, never written
    word = word_at(10, 301);
    fresh_word(word, 16'h9999);
    flip(word, 0);
    flip(word, 20);
    ever_flipped[word] = 1;
    ever_double[word]  = 1;
    record(word, 2 * longint'(cycle), 16'h9999, 2);
    start = event_log.size();
    push_packet(cycle, '0, '0, read_of(word, 1'b1));
    push_dma(cycle + 10, 1'b0, word, 32'h0, 4'hF);
    drain();
    expect_events(start, 2, word, 1'b1);
    peek(word, raw);
    check($countones(raw ^ encode(16'h9999)) == 2, "double error word was written");
    fresh_word(word, 16'h9999);
  endtask

  // A flipped word is read by the core or DMA, and a store or DMA writes it k cycles later
  task automatic test_writeback_cancel();
    int word;
    int other;
    int at;
    logic [CodeWidth-1:0] raw;
    begin_test("write-back cancel");
    for (int writer = 0; writer < 3; writer++) begin
      for (int delay = 1; delay <= 12; delay++) begin
        word  = word_at(12, 500 + delay);
        other = word_at(12, 600 + delay);
        fresh_word(word, 16'h0BAD);
        flip(word, delay % CodeWidth);
        ever_flipped[word] = 1;
        record(word, 2 * longint'(cycle), 16'h0BAD, 1);
        at = cycle + 3;
        if (writer == 2) begin
          push_dma(at, 1'b0, word, 32'h0, 4'hF);
        end else begin
          push_packet(at, read_of(word, 1'b0), '0, '0);
          // freeze the read pipeline so the correction waits in AC1, AC2 or R
          hold_until = at + 1 + delay / 2;
        end
        // keep the bank busy with stores so a queued write-back waits too
        for (int index = 0; index < 8; index++) begin
          int busy_at;
          busy_at = (writer == 1 ? at + delay + 1 : at + 1) + index;
          if (busy_at != at + delay) begin
            push_store(busy_at, write_of(other + 2 * index, 1'b0, 32'h77), '0);
          end
        end
        if (writer == 1) begin
          push_dma(at + delay, 1'b1, word & ~1, {16'h600D, 16'h600D}, word[0] ? 4'hC : 4'h3);
        end else begin
          push_store(at + delay, write_of(word, 1'b0, 32'h600D), '0);
        end
        drain();
        peek(word, raw);
        check(raw == encode(16'h600D), $sformatf(
              "writer %0d delay %0d: word %h holds %h, new value lost", writer, delay, word, raw));
      end
    end
  endtask

  task automatic test_scrub();
    int words[$];
    int start;
    int corrected;
    logic [15:0] value;
    begin_test("scrubber");
    start = event_log.size();
    for (int index = 0; index < 24; index++) begin
      int word;
      word = $urandom_range(DTCM_WORDS - 1);
      if (current(word).errs != 0 || ever_double[word]) begin
        continue;
      end
      flip(word, $urandom_range(CodeWidth - 1));
      ever_flipped[word] = 1;
      record(word, 2 * longint'(cycle), current(word).value, 1);
      words.push_back(word);
    end
    begin
      int word;
      word = word_at(1, 7);
      fresh_word(word, 16'hD0D0);
      flip(word, 1);
      flip(word, 2);
      ever_flipped[word] = 1;
      ever_double[word]  = 1;
      record(word, 2 * longint'(cycle), 16'hD0D0, 2);
    end
    mmr_write(3, 16'h0);
    mmr_write(1, 16'h0001);
    mmr_write(0, 16'h0001);
    // one full pass with light core traffic
    random_on = 1;
    p_flip = 0;
    p_hot = 0;
    p_pkt = 20;
    p_store = 10;
    p_dma = 5;
    wait_cycles(DTCM_WORDS * 5 + 100);
    random_on = 0;
    drain();
    mmr_write(0, 16'h0000);
    wait_cycles(10);
    words.push_back(word_at(1, 7));
    for (int index = 0; index < words.size(); index++) begin
      logic [CodeWidth-1:0] raw;
      bit seen;
      hist_t state;
      state = current(words[index]);
      seen = 0;
      for (int entry = start; entry < event_log.size(); entry++) begin
        seen |= int'(event_log[entry].addr) == words[index];
      end
      check(seen || state.errs == 0, $sformatf("no event for upset word %h", words[index]));
      peek(words[index], raw);
      if (state.errs == 1) begin
        check(raw == encode(state.value), $sformatf("word %h not scrubbed", words[index]));
        record(words[index], 2 * longint'(cycle), state.value, 0);
      end
    end
    // the scrubber reports the word with two upsets as its own find
    begin
      bit seen_scrub;
      seen_scrub = 0;
      for (int entry = start; entry < event_log.size(); entry++) begin
        seen_scrub |= int'(event_log[entry].addr) == word_at(1, 7) &&
            event_log[entry].kind == ErrScrub;
      end
      check(seen_scrub || current(word_at(1, 7)).errs == 0, $sformatf(
            "no scrubber event for the double upset at %h", word_at(1, 7)));
    end
    mmr_read(3, value);
    corrected = int'(value);
    check(corrected >= 1, $sformatf("SCRUB_FIXED %0d for %0d new upsets", corrected,
                                     words.size() - 1));
    mmr_read(2, value);
    check(value != 16'h0, "SCRUB_ADDR did not move");
    fresh_word(word_at(1, 7), 16'hD0D0);
    check_memory(0, DTCM_WORDS - 1);
  endtask

  // Six flipped words in one packet, two in a DMA beat and the scrubber at once
  task automatic test_event_burst();
    int start;
    int words [8];
    begin_test("event burst");
    for (int index = 0; index < 8; index++) begin
      words[index] = word_at(index & ~1, 900) | (index & 1);
    end
    for (int round = 0; round < 3; round++) begin
      for (int index = 0; index < 8; index++) begin
        fresh_word(words[index], 16'(index + round));
      end
      for (int index = 0; index < 8; index++) begin
        flip(words[index], (index + round) % CodeWidth);
        ever_flipped[words[index]] = 1;
        record(words[index], 2 * longint'(cycle), current(words[index]).value, 1);
      end
      start = event_log.size();
      for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
        push_packet(cycle + 2 + repeat_index, read_of(words[0] & ~1, 1'b1), read_of(
                    words[2] & ~1, 1'b1), read_of(words[4] & ~1, 1'b1));
        push_dma(cycle + 2 + repeat_index, 1'b0, words[6] & ~1, 32'h0, 4'hF);
      end
      drain();
      for (int index = 0; index < 8; index++) begin
        int seen;
        seen = 0;
        for (int entry = start; entry < event_log.size(); entry++) begin
          seen += int'(int'(event_log[entry].addr) == words[index]);
        end
        check(seen >= 1, $sformatf("no event for word %h", words[index]));
      end
      for (int entry = start; entry < event_log.size(); entry++) begin
        bit known;
        known = 0;
        for (int index = 0; index < 8; index++) begin
          known |= int'(event_log[entry].addr) == words[index];
        end
        check(known, $sformatf("event on word %h outside the burst", event_log[entry].addr));
      end
      for (int index = 0; index < 8; index++) begin
        logic [CodeWidth-1:0] raw;
        peek(words[index], raw);
        check($countones(raw ^ encode(current(words[index]).value)) <= 1, "burst word damaged");
        if (raw == encode(current(words[index]).value)) begin
          record(words[index], 2 * longint'(cycle), current(words[index]).value, 0);
        end
      end
    end
  endtask

  // Words with two upsets read as fast as the ports allow: every read is reported once
  task automatic test_event_flood();
    int start;
    begin_test("event flood");
    new_hot_words();
    for (int index = 0; index < 8; index++) begin
      hist_t state;
      state = current(hot_words[index]);
      if (state.errs == 0) begin
        flip(hot_words[index], index);
        flip(hot_words[index], index + 8);
        ever_flipped[hot_words[index]] = 1;
        ever_double[hot_words[index]] = 1;
        record(hot_words[index], 2 * longint'(cycle), state.value, 2);
      end
    end
    start = event_log.size();
    core_flagged = 0;
    dma_flagged = 0;
    p_hot = 100;
    p_pkt = 100;
    p_read = 100;
    p_wide = 50;
    p_store = 0;
    p_dma = 80;
    p_dma_write = 0;
    p_hold = 10;
    p_raw = 0;
    p_flush = 1;
    random_on = 1;
    wait_cycles(400);
    random_on = 0;
    drain();
    check(event_log.size() - start == core_flagged + dma_flagged, $sformatf(
          "%0d events for %0d flagged core words and %0d DMA halves", event_log.size() - start,
          core_flagged, dma_flagged));
    check(core_flagged > 100, $sformatf("only %0d flagged core words", core_flagged));
    p_store = 40;
    p_dma_write = 50;
    p_read = 60;
    p_wide = 30;
    p_flush = 2;
    for (int index = 0; index < 8; index++) begin
      fresh_word(hot_words[index], 16'(index));
    end
  endtask

  // The scrubber starts at word 0 after reset: a store or DMA write to word 0 k cycles
  // after enabling it must survive the scrubber's correction of the old word
  task automatic test_scrub_cancel();
    logic [CodeWidth-1:0] raw;
    logic [15:0] value;
    int at;
    begin_test("scrubber cancel");
    for (int writer = 0; writer < 2; writer++) begin
      for (int delay = 0; delay <= 8; delay++) begin
        reset_cycles = 1;
        reset_request = 1;
        while (reset_request) @(posedge clk);
        fresh_word(0, 16'h1111);
        flip(0, 3 + delay);
        ever_flipped[0] = 1;
        record(0, 2 * longint'(cycle), 16'h1111, 1);
        mmr_write(1, 16'h0001);
        mmr_write(0, 16'h0001);
        at = cycle + delay;
        if (writer == 0) begin
          push_store(at, write_of(0, 1'b0, 32'h2222), '0);
        end else begin
          push_dma(at, 1'b1, 0, 32'h2222, 4'h3);
        end
        wait_cycles(12);
        mmr_write(0, 16'h0000);
        mmr_read(2, value);
        check(value >= 16'd2, $sformatf("scrubber stopped at word %0d", value));
        drain();
        peek(0, raw);
        check(raw == encode(16'h2222), $sformatf("writer %0d delay %0d: word 0 holds %h", writer,
                                                  delay, raw));
      end
    end
  endtask

  // Reset the block, then start the DTCM scrubber at one rate with no other traffic
  task automatic scrub_restart(logic [15:0] rate, output int enabled_at);
    reset_cycles = 1;
    reset_request = 1;
    while (reset_request) @(posedge clk);
    mmr_write(1, rate);
    mmr_write(0, 16'h0001);
    enabled_at = cycle;
  endtask

  // Sample SCRUB_ADDR every cycle and return the cycles in which it took a new value
  task automatic scrub_advances(int cycles, output int times[$], output bit steps_of_one);
    logic [15:0] value;
    logic [15:0] previous;
    times.delete();
    steps_of_one = 1;
    previous = 16'h0000;
    for (int index = 0; index < cycles; index++) begin
      int at;
      at = cycle;
      mmr_read(2, value);
      if (value != previous) begin
        steps_of_one &= value == previous + 16'd1;
        times.push_back(at);
      end
      previous = value;
    end
  endtask

  // SCRUB_RATE is the distance between the starts of two steps. We first measure the
  // back-to-back step at rate 1, then expect every rate to give max(rate, that length).
  task automatic test_scrub_pacing();
    int span = 64;  // words the scrubber may reach here
    int times[$];
    int enabled_at;
    int step;
    int period;
    int word;
    int fixed_at;
    bit steps_of_one;
    logic [15:0] value;
    logic [15:0] rates[4] = '{16'd0, 16'd4, 16'd9, 16'd2};
    logic [CodeWidth-1:0] raw;
    begin_test("scrubber pacing");
    drain();
    for (int index = 0; index < span; index++) begin
      if (current(index).errs != 0) begin
        fresh_word(index, current(index).value);
      end
    end

    // back-to-back step length
    scrub_restart(16'd1, enabled_at);
    scrub_advances(60, times, steps_of_one);
    step = times.size() >= 2 ? times[1] - times[0] : 0;
    check(times.size() >= 4 && steps_of_one, $sformatf(
          "rate 1: %0d advances of SCRUB_ADDR in 60 cycles", times.size()));
    for (int index = 2; index < times.size(); index++) begin
      if (times[index] - times[index-1] != step) begin
        check(0, $sformatf("rate 1: step at cycle %0d took %0d cycles, the first took %0d",
                           times[index], times[index] - times[index-1], step));
        break;
      end
    end
    check(step >= 1 && step < 9, $sformatf("back-to-back step takes %0d cycles", step));
    $display("  back-to-back step %0d cycles", step);

    // programmed rates
    foreach (rates[rate_index]) begin
      int rate;
      int expected;
      int bad;
      int first_at;
      int first_gap;
      rate = int'(rates[rate_index]);
      period = rate > step ? rate : step;
      scrub_restart(rates[rate_index], enabled_at);
      scrub_advances(20 * period, times, steps_of_one);
      expected = (20 * period - (period + step + 2)) / period;
      check(steps_of_one, $sformatf("rate %0d: SCRUB_ADDR skipped a word", rate));
      check(times.size() >= expected, $sformatf(
            "rate %0d: %0d advances in %0d cycles, expected at least %0d", rate, times.size(),
            20 * period, expected));
      if (times.size() != 0) begin
        // first step: the enable takes one cycle, then the timer may still run from reset
        check(times[0] - enabled_at <= period + step + 1, $sformatf(
              "rate %0d: first advance %0d cycles after the enable", rate,
              times[0] - enabled_at));
      end
      $display("  rate %0d: %0d advances, first %0d cycles after the enable", rate,
               times.size(), times.size() != 0 ? times[0] - enabled_at : -1);
      bad = 0;
      first_at = 0;
      first_gap = 0;
      for (int index = 1; index < times.size(); index++) begin
        if (times[index] - times[index-1] != period) begin
          if (bad == 0) begin
            first_at  = times[index];
            first_gap = times[index] - times[index-1];
          end
          bad++;
        end
      end
      check(bad == 0, $sformatf(
            "rate %0d: %0d of %0d steps not %0d cycles apart, first at cycle %0d after %0d cycles",
            rate, bad, times.size() - 1, period, first_at, first_gap));
    end

    // a single upset found after the words ahead of it at the programmed rate
    foreach (rates[rate_index]) begin
      int rate;
      int earliest;
      int latest;
      if (rates[rate_index] < 4) begin
        continue;
      end
      rate   = int'(rates[rate_index]);
      period = rate > step ? rate : step;
      word   = 21 + 2 * rate_index;
      flip(word, 5 + rate_index);
      ever_flipped[word] = 1;
      record(word, 2 * longint'(cycle), current(word).value, 1);
      scrub_restart(rates[rate_index], enabled_at);
      earliest = word * period;
      latest = word * period + 2 * step + 4;
      fixed_at = -1;
      while (fixed_at < 0 && cycle - enabled_at <= latest + 20) begin
        int at;
        at = cycle;
        mmr_read(3, value);
        if (value != 16'h0000) begin
          fixed_at = at;
        end
      end
      check(fixed_at >= 0 && value == 16'h0001, $sformatf(
            "rate %0d: SCRUB_FIXED %0d, word %0d not corrected within %0d cycles", rate, value,
            word, latest + 20));
      if (fixed_at >= 0) begin
        check(fixed_at - enabled_at >= earliest && fixed_at - enabled_at <= latest, $sformatf(
              "rate %0d: word %0d corrected %0d cycles after the enable, expected %0d..%0d",
              rate, word, fixed_at - enabled_at, earliest, latest));
      end
      $display("  rate %0d: word %0d corrected %0d cycles after the enable", rate, word,
               fixed_at - enabled_at);
      mmr_write(0, 16'h0000);
      peek(word, raw);
      check(raw == encode(current(word).value), $sformatf(
            "rate %0d: word %0d holds %h after the scrubber", rate, word, raw));
      if (raw == encode(current(word).value)) begin
        record(word, 2 * longint'(cycle), current(word).value, 0);
      end
    end
    drain();
    check_memory(0, span - 1);
  endtask

  // SCRUB_CTRL and SCRUB_RATE upsets: one event each at cycle c + 2, the reset rate or no
  // step while bad, and a write that makes the entry good again
  task automatic expect_setup_event(daddr_t addr, string what);
    @(posedge clk);
    #1;
    check(!cfg_event.valid, $sformatf("%s: event in the cycle after the upset", what));
    @(posedge clk);
    #1;
    check(cfg_event.valid && cfg_event.array == ArrScrub && cfg_event.kind == ErrParity &&
          cfg_event.addr == 24'(addr) && cfg_event.syndrome == '0 && cfg_event.bank == '0,
          $sformatf("%s: event %p, expected kind 2 of source 13 at %h", what, cfg_event, addr));
  endtask

  task automatic expect_no_setup_event(int cycles, string what);
    int seen;
    seen = 0;
    repeat (cycles) begin
      @(posedge clk);
      #1;
      seen += int'(cfg_event.valid);
    end
    check(seen == 0, $sformatf("%s: %0d more events", what, seen));
  endtask

  task automatic test_scrub_setup_parity();
    int times[$];
    int enabled_at;
    bit steps_of_one;
    logic [15:0] value;
    begin_test("scrub setup parity");
    drain();
    for (int index = 0; index < 64; index++) begin
      if (current(index).errs != 0) begin
        fresh_word(index, current(index).value);
      end
    end

    // SCRUB_RATE: the reset rate while bad, back to the written rate after a write
    scrub_restart(16'd8, enabled_at);
    mmr_write(0, 16'h0003);
    check(itcm_scrub_en, "ITCM scrub enable off after SCRUB_CTRL 3");
    @(posedge clk);
    #1;
    u_dut.u_scrub.rate_q[2] = ~u_dut.u_scrub.rate_q[2];
    expect_setup_event(MmrDmemBase + 16'd1, "SCRUB_RATE bit 2");
    expect_no_setup_event(20, "SCRUB_RATE bit 2");
    mmr_read(1, value);
    check(value == 16'd12, $sformatf("SCRUB_RATE reads %h, the stored 000c expected", value));
    // the first sample counts as an advance from zero
    scrub_advances(3 * 256 + 20, times, steps_of_one);
    check(times.size() >= 4, $sformatf("%0d steps at the reset rate", times.size() - 1));
    for (int index = 2; index < times.size(); index++) begin
      check(times[index] - times[index-1] == 256, $sformatf(
            "step %0d cycles after the one before with SCRUB_RATE bad, 256 expected",
            times[index] - times[index-1]));
    end
    mmr_write(1, 16'd8);
    expect_no_setup_event(4, "SCRUB_RATE rewritten");
    scrub_advances(400, times, steps_of_one);
    check(times.size() >= 4 && times[times.size()-1] - times[times.size()-2] == 8, $sformatf(
          "%0d steps in 400 cycles after SCRUB_RATE was rewritten", times.size()));

    // SCRUB_CTRL: a stored bit and then the parity bit; no step starts and the ITCM scrubber
    // is off while bad
    for (int upset = 0; upset < 2; upset++) begin
      @(posedge clk);
      #1;
      if (upset == 0) u_dut.u_scrub.ctrl_q[1] = ~u_dut.u_scrub.ctrl_q[1];
      else u_dut.u_scrub.ctrl_par_q = ~u_dut.u_scrub.ctrl_par_q;
      @(posedge clk);
      #1;
      check(!itcm_scrub_en, "ITCM scrub enable still on the cycle after a SCRUB_CTRL upset");
      check(!cfg_event.valid, "SCRUB_CTRL: event in the cycle after the upset");
      @(posedge clk);
      #1;
      check(cfg_event.valid && cfg_event.array == ArrScrub && cfg_event.kind == ErrParity &&
            cfg_event.addr == 24'(MmrDmemBase), $sformatf("SCRUB_CTRL upset %0d: event %p",
                                                           upset, cfg_event));
      wait_cycles(20);
      begin
        logic [15:0] start_addr;
        mmr_read(2, start_addr);
        wait_cycles(100);
        mmr_read(2, value);
        check(value == start_addr, $sformatf(
              "SCRUB_ADDR moved from %h to %h with SCRUB_CTRL bad", start_addr, value));
      end
      check(!itcm_scrub_en, "ITCM scrub enable on with SCRUB_CTRL bad");
      mmr_write(0, 16'h0003);
      expect_no_setup_event(4, "SCRUB_CTRL rewritten");
      check(itcm_scrub_en, "ITCM scrub enable off after SCRUB_CTRL was rewritten");
      scrub_advances(100, times, steps_of_one);
      check(times.size() >= 8, $sformatf("%0d steps after SCRUB_CTRL was rewritten",
                                         times.size()));
    end

    // both entries in one cycle: the lower address first, the other a cycle later
    @(posedge clk);
    #1;
    u_dut.u_scrub.ctrl_par_q = ~u_dut.u_scrub.ctrl_par_q;
    u_dut.u_scrub.rate_par_q = ~u_dut.u_scrub.rate_par_q;
    expect_setup_event(MmrDmemBase, "both entries, SCRUB_CTRL");
    @(posedge clk);
    #1;
    check(cfg_event.valid && cfg_event.addr == 24'(MmrDmemBase + 16'd1), $sformatf(
          "both entries, SCRUB_RATE: event %p", cfg_event));
    expect_no_setup_event(10, "both entries");

    // a second upset of the same entry makes it good, and a third is reported again
    u_dut.u_scrub.rate_q[0] = ~u_dut.u_scrub.rate_q[0];
    expect_no_setup_event(4, "SCRUB_RATE back to good parity");
    u_dut.u_scrub.rate_q[0] = ~u_dut.u_scrub.rate_q[0];
    expect_setup_event(MmrDmemBase + 16'd1, "SCRUB_RATE bad again");
    mmr_write(0, 16'h0000);
    mmr_write(1, 16'h0100);
    expect_no_setup_event(4, "setup rewritten");
    drain();
    check_memory(0, 63);
  endtask

  task automatic test_random(int cycles, int flip_rate);
    begin_test($sformatf("random flips %0d", flip_rate));
    p_pkt = 70;
    p_store = 40;
    p_dma = 30;
    p_flip = flip_rate;
    for (int phase = 0; phase < cycles / 500; phase++) begin
      new_hot_words();
      p_hot = phase % 3 == 0 ? 0 : phase % 3 == 1 ? 50 : 90;
      p_hold = $urandom_range(30);
      p_raw = $urandom_range(20);
      p_flush = $urandom_range(3);
      p_wide = $urandom_range(60);
      random_on = 1;
      wait_cycles(500);
    end
    random_on = 0;
    p_flip = 0;
    drain();
    check_memory(0, DTCM_WORDS - 1);
  endtask

  task automatic test_reset();
    logic [15:0] value;
    begin_test("reset");
    for (int round = 0; round < 6; round++) begin
      new_hot_words();
      p_hot = 60;
      p_flip = 5;
      random_on = 1;
      wait_cycles(150 + $urandom_range(200));
      reset_cycles = 1 + $urandom_range(3);
      // an access in the first cycle after reset
      push_packet(0, read_of(hot_words[0], 1'b1), read_of(hot_words[1], 1'b0), read_of(
                  hot_words[2], 1'b0));
      push_dma(0, 1'b0, hot_words[3], 32'h0, 4'hF);
      push_store(0, write_of(hot_words[4], 1'b0, 32'hFACE), '0);
      reset_request = 1;
      while (reset_request) @(posedge clk);
      wait_cycles(100);
    end
    random_on = 0;
    p_flip = 0;
    drain();
    mmr_read(1, value);
    check(value == 16'h0100, "registers reset");
    check_memory(0, DTCM_WORDS - 1);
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
    test_registers();
    test_basic();
    test_conflicts();
    test_dma_race();
    test_starve_kept();
    test_starve_stores();
    test_starve_read_holds();
    test_starve_events();
    test_ecc();
    test_writeback_cancel();
    test_event_burst();
    test_event_flood();
    test_scrub_cancel();
    test_scrub_pacing();
    test_scrub_setup_parity();
    test_random(6000, 0);
    test_random(6000, 40);
    test_reset();
    test_scrub();
    begin
      int kinds[8];
      kinds = '{default: 0};
      foreach (event_log[index]) kinds[event_log[index].kind]++;
      $display("events: %0d corrected, %0d core port, %0d DMA, %0d scrubber", kinds[ErrCorrected],
               kinds[ErrUncorrected], kinds[ErrDma], kinds[ErrScrub]);
      check(kinds[ErrCorrected] > 0 && kinds[ErrUncorrected] > 0 && kinds[ErrDma] > 0 &&
            kinds[ErrScrub] > 0, "an event kind of some reader was never seen");
    end
    $display("tb_dmem DTCM_WORDS=%0d BANKS=%0d", DTCM_WORDS, BANKS);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_dmem failed");
    end
    $finish;
  end

  initial begin
    #(64'd200_000_000);
    $fatal(1, "tb_dmem timed out");
  end

endmodule
