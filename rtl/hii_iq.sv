// Instruction queue of fetched words with the decode window at its head.
`include "hii_assert.svh"

module hii_iq
  import hii_pkg::*;
#(
    parameter int unsigned Entries = 16,  // 4-byte words
    parameter int unsigned RetainBytes = 56,
    localparam int unsigned CountWidth = $clog2(Entries + 1),
    localparam int unsigned WordAddrWidth = PcWidth - 2,
    localparam int unsigned AltWords = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // word from F2
    input logic                           fill_valid_i,
    input logic       [WordAddrWidth-1:0] fill_word_i,
    input logic       [             31:0] fill_data_i,
    input fetch_err_e                     fill_err_i,
    input logic                           fill_user_i,
    input logic       [              1:0] fill_first_i,
    input logic                           fill_taken_i,
    input logic       [              1:0] fill_taken_offset_i,

    // alternate-path words that restart the queue on a redirect it misses
    input logic       [AltWords-1:0]       alt_valid_i,
    input logic       [AltWords-1:0][31:0] alt_data_i,
    input fetch_err_e [AltWords-1:0]       alt_err_i,
    input logic       [AltWords-1:0]       alt_taken_i,
    input logic       [AltWords-1:0][ 1:0] alt_taken_offset_i,

    // The alternate-buffer fields are for fetch
    /* verilator lint_off UNUSEDSIGNAL */
    input  redirect_t redirect_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      alt_whole_i,    // the redirect's buffer holds its path with this cycle's word
    output logic      redirect_hit_o,

    input  loop_level_t [1:0] loop_i,
    output logic              loop_back_o, // the head packet is followed by the held start

    // decode
    output iq_window_t       window_o,
    input  logic             consume_i,
    input  logic       [3:0] consume_len_i,

    input  logic [CountWidth-1:0] in_flight_i,  // words requested for the queue, not yet here
    output logic [CountWidth-1:0] free_o
);

  localparam int unsigned IndexWidth = $clog2(Entries);
  localparam int unsigned PtrWidth = IndexWidth + 1;
  localparam int unsigned HeadWords = 3;
  localparam int unsigned HeadBytes = 4 * HeadWords;
  localparam int unsigned CandWords = 6;
  localparam pc_t RetainSpan = pc_t'(RetainBytes - MaxPacketBytes);
  localparam pc_t PacketTail = pc_t'(MaxPacketBytes - 1);
  localparam int unsigned DecideBytes = MaxPacketBytes + 1;  // a packet and the next pair bit

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [PtrWidth-1:0] ptr_t;

  typedef struct packed {
    logic [WordAddrWidth-1:0] word;
    logic [31:0]              data;
    fetch_err_e               err;
    logic                     user;
    logic [1:0]               first;         // first byte on the fetched path
    logic                     taken;
    logic [1:0]               taken_offset;  // fetch left the path after this byte
  } entry_t;

  // STATE
  entry_t entry_q[Entries];
  ptr_t wr_q;
  ptr_t rd_q;
  ptr_t base_q;  // oldest byte kept
  ptr_t hist_q;  // oldest passed word a predicted branch can find
  logic [1:0] offset_q;
  pc_t pc_q;
  logic pending_q;  // head is the first byte of the next word to arrive
  logic overrun_q;
  logic retain_q;
  logic retain_level_q;
  pc_t retain_start_q;
  iq_byte_t [HeadBytes-1:0] head_q;  // copy of the three words from rd_q
  logic [1:0] mark_q;  // start of each level kept at mark_ptr_q
  ptr_t mark_ptr_q[2];
  pc_t mark_start_q[2];
  logic branch_q;  // a loop closed by a predicted branch is kept
  ptr_t branch_ptr_q;  // its start
  pc_t branch_start_q;
  pc_t branch_pc_q;  // the packet that closes it
  logic jump_q;  // the head has just followed a taken mark or a predicted branch
  pc_t jump_pc_q;  // from this packet
  logic jump_predict_q;  // a branch predicted in D, not a mark
  logic branch_predict_q;  // the kept loop's branch is predicted in D

  ptr_t wr_d;
  ptr_t rd_d;
  ptr_t base_d;
  ptr_t hist_d;
  logic [1:0] offset_d;
  pc_t pc_d;
  logic pending_d;
  logic overrun_d;
  logic retain_d;
  logic retain_level_d;
  pc_t retain_start_d;
  iq_byte_t [HeadBytes-1:0] head_d;
  logic [1:0] mark_d;
  ptr_t mark_ptr_d[2];
  pc_t mark_start_d[2];
  logic branch_d;
  ptr_t branch_ptr_d;
  pc_t branch_start_d;
  pc_t branch_pc_d;
  logic jump_d;
  pc_t jump_pc_d;
  logic jump_predict_d;
  logic branch_predict_d;

  ptr_t ahead;
  ptr_t live;
  ptr_t hist_floor;
  entry_t fill_entry;

  assign ahead = wr_q - rd_q;
  assign live = wr_q - base_q;
  assign free_o = CountWidth'(Entries) - CountWidth'(live);

  assign fill_entry = '{
          word: fill_word_i,
          data: fill_data_i,
          err: fill_err_i,
          user: fill_user_i,
          first: fill_first_i,
          taken: fill_taken_i,
          taken_offset: fill_taken_offset_i
      };

  // WINDOW
  // A register read and one rotate by the head offset
  logic [3:0] window_count;
  logic window_ends_taken;

  always_comb begin
    window_o.pc = pc_q;
    for (int i = 0; i < WindowBytes; i++) begin
      window_o.bytes[i] = head_q[32'(offset_q)+i];
    end

    window_count = '0;
    window_ends_taken = 1'b0;
    for (int i = 0; i < WindowBytes; i++) begin
      if (window_o.bytes[i].valid) begin
        window_count = 4'(i + 1);
        window_ends_taken = window_o.bytes[i].btb_taken;
      end
    end
  end

  // CANDIDATE HEAD WORDS
  // Words rd_q to rd_q + 5 with this cycle's fill, so that a consume only picks among them
  entry_t cand      [CandWords];
  logic   cand_valid[CandWords];

  always_comb begin
    for (int m = 0; m < CandWords; m++) begin
      cand[m] = entry_q[index_t'(rd_q+ptr_t'(m))];
      cand_valid[m] = ptr_t'(m) < ahead;
      if (fill_valid_i && ahead == ptr_t'(m)) begin
        cand[m] = fill_entry;
        cand_valid[m] = 1'b1;
      end
    end
  end

  // REDIRECT SEARCH
  // The oldest kept word holding the target on a contiguous path, under the same mode and
  // without a fetch error. Corrections made in D and isync always refetch, so that a stale
  // btb_taken mark is never found again. A branch predicted in D also finds the words the
  // head has passed, from hist_q on. A mispredict whose alternate buffer holds its whole path
  // only takes a copy here that is whole as well, because the buffer hands over every word at
  // once and the queue's missing words can still be in flight.
  index_t base_rel;
  ptr_t copy_words;
  logic [Entries-1:0] copy_whole;
  logic [Entries-1:0] match;
  logic kind_hits;
  logic predict;
  logic prefer_alt;
  ptr_t search_base;
  ptr_t search_live;
  logic hit;
  ptr_t hit_ptr;
  logic [1:0] target_offset;

  always_comb begin
    target_offset = redirect_i.target[1:0];
    kind_hits = redirect_i.kind inside {RedirLoop, RedirMispred, RedirFlush, RedirPredict};
    predict = redirect_i.kind == RedirPredict;
    prefer_alt = redirect_i.kind == RedirMispred && redirect_i.use_alt && alt_whole_i;
    search_base = predict ? hist_q : base_q;
    search_live = wr_q - search_base;
    for (int i = 0; i < Entries; i++) begin
      base_rel = index_t'(i) - index_t'(search_base);
      copy_words = search_live - {1'b0, base_rel};
      copy_whole[i] = copy_words >= ptr_t'(AltWords) || entry_q[i].taken ||
          copy_words == ptr_t'(AltWords - 1) && entry_q[index_t'(i+1)].taken;
      match[i] = kind_hits && {1'b0, base_rel} < search_live && (!prefer_alt || copy_whole[i]) &&
          entry_q[i].word == redirect_i.target[PcWidth-1:2] &&
          entry_q[i].first <= target_offset &&
          (!entry_q[i].taken || entry_q[i].taken_offset >= target_offset) &&
          entry_q[i].user == redirect_i.user && entry_q[i].err == FetchOk;
    end

    hit_ptr = search_base;
    for (int j = Entries - 1; j >= 0; j--) begin
      if (match[index_t'(search_base)+index_t'(j)]) begin
        hit_ptr = search_base + ptr_t'(j);
      end
    end
    hit = redirect_i.valid && |match;
  end

  assign redirect_hit_o = hit;

  // CONSUME
  logic consume;
  logic overrun_now;
  logic jump;
  logic [4:0] consume_end;
  logic [1:0] advance;  // words, up to 3 when the consume is not an overrun

  always_comb begin
    consume = consume_i && !overrun_q;
    overrun_now = consume && consume_len_i > window_count;
    jump = consume && !overrun_now && consume_len_i == window_count && window_ends_taken;
    consume_end = 5'(offset_q) + 5'(consume_len_i);
    if (jump) begin
      advance = 2'((consume_end - 5'd1) >> 2) + 2'd1;
    end else begin
      advance = 2'(consume_end >> 2);
    end
  end

  // RETENTION
  // A short level is kept from its start, the outer one when both start at the head.
  // Retention ends with the level, when the head leaves the body, or when the queue is full
  // and the window is too short for D to size the next packet, which only a predicted path
  // that leaves and re-enters the body can cause.
  logic [1:0] level_short;
  logic [1:0] level_active;
  logic arm_level;
  logic arm;
  logic release_retain;
  logic held_active;
  pc_t held_start;
  pc_t held_last;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      level_active[l] = loop_i[l].active;
      level_short[l] = loop_i[l].active && loop_i[l].last >= loop_i[l].start &&
          loop_i[l].last - loop_i[l].start <= RetainSpan;
    end
    arm_level = !(level_short[0] && pc_q == loop_i[0].start);
    arm = !retain_q && level_short[arm_level] && pc_q == loop_i[arm_level].start &&
        !pending_q && !overrun_q && !(hit && predict);

    held_active = loop_i[retain_level_q].active;
    held_start = loop_i[retain_level_q].start;
    held_last = loop_i[retain_level_q].last;
    release_retain = retain_q && (!held_active || held_start != retain_start_q ||
        (!pending_q && (pc_q < held_start || pc_q > held_last + PacketTail)) ||
        (live == ptr_t'(Entries) && window_count < 4'(DecideBytes) && !window_ends_taken));
  end

  // LOOP-BACK
  // Each level's start is marked in the queue when the head passes it while the body is
  // kept. When D consumes the last packet of a level that loops back, the head restarts at
  // the mark in the same cycle, so that a kept body loses no cycle to a redirect.
  logic [1:0] level_back;
  logic back_level;
  logic level_ready;
  logic loop_back;
  ptr_t back_ptr;
  pc_t back_start;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      level_back[l] = loop_i[l].active && pc_q == loop_i[l].last && loop_i[l].count != '0;
    end
    back_level = level_back[1];
    back_ptr = mark_ptr_q[back_level];
    back_start = mark_start_q[back_level];
    level_ready = |level_back && mark_q[back_level] &&
        back_start == loop_i[back_level].start && !pending_q && !overrun_q;
    loop_back = level_ready && consume && !overrun_now;
  end

  // BRANCH LOOP
  // A backward taken branch predicted by the BTB makes fetch follow the loop, so each pass
  // arrives as a new copy of the body. A branch predicted in D whose target the queue holds
  // moves the head back instead. Once the head has followed such a branch to a start at most
  // RetainSpan bytes back and holds the word there, the body is kept and marked, also when that
  // word arrives some cycles after the branch was consumed, and from the next pass
  // on the head returns to the mark as D consumes the branch, in the same cycle, and D makes
  // no redirect for it. Fetch meanwhile fills the queue and then waits. The retention ends
  // when the head leaves the body, when a block-repeat level is active, or on the same
  // full-queue condition as a block-repeat body. A loop whose branch the head follows inside
  // a kept body takes the retention over, because fetch alone cannot keep up with an inner
  // body that spans more words than it has packets.
  logic branch_arm;
  logic branch_ready;
  logic branch_back;
  logic branch_release;

  always_comb begin
    branch_arm = jump_q && !retain_q && (!branch_q || jump_pc_q != branch_pc_q) &&
        !(|level_active) && !pending_q &&
        !overrun_q && window_o.bytes[0].valid && window_o.bytes[0].err == FetchOk &&
        pc_q <= jump_pc_q && jump_pc_q - pc_q <= RetainSpan;
    branch_ready = branch_q && branch_predict_q && !(|level_active) && pc_q == branch_pc_q &&
        !pending_q && !overrun_q;
    branch_back = branch_q && consume && pc_q == branch_pc_q &&
        (jump || (branch_ready && !overrun_now));
    branch_release = branch_q && (|level_active ||
        (!pending_q && !overrun_q && (pc_q < branch_start_q || pc_q > branch_pc_q)) ||
        (live == ptr_t'(Entries) && window_count < 4'(DecideBytes) && !window_ends_taken));
  end

  assign loop_back_o = level_ready || branch_ready;

  // NEXT HEAD
  entry_t next_word[HeadWords];
  logic next_valid[HeadWords];
  logic restart;
  logic [AltWords-1:0] alt_load;

  always_comb begin
    restart = redirect_i.valid && !hit;
    alt_load = restart ? alt_valid_i : '0;

    wr_d = restart ? '0 : wr_q + ptr_t'(fill_valid_i);
    rd_d = rd_q;
    offset_d = offset_q;
    pc_d = pc_q;
    pending_d = pending_q;
    overrun_d = overrun_q;

    for (int j = 0; j < HeadWords; j++) begin
      next_word[j]  = cand[j];
      next_valid[j] = cand_valid[j];
    end

    if (restart) begin
      for (int k = 0; k < AltWords; k++) begin
        wr_d = wr_d + ptr_t'(alt_load[k]);
      end
      rd_d = '0;
      offset_d = target_offset;
      pc_d = redirect_i.target;
      pending_d = 1'b0;
      overrun_d = 1'b0;
      for (int j = 0; j < HeadWords; j++) begin
        next_word[j] = '{
            word: redirect_i.target[PcWidth-1:2] + WordAddrWidth'(j),
            data: alt_data_i[j],
            err: alt_err_i[j],
            user: redirect_i.user,
            first: j == 0 ? target_offset : 2'd0,
            taken: alt_taken_i[j],
            taken_offset: alt_taken_offset_i[j]
        };
        next_valid[j] = alt_load[j];
      end
    end else if (hit) begin
      rd_d = hit_ptr;
      offset_d = target_offset;
      pc_d = redirect_i.target;
      pending_d = 1'b0;
      overrun_d = 1'b0;
      for (int j = 0; j < HeadWords; j++) begin
        next_word[j]  = entry_q[index_t'(hit_ptr+ptr_t'(j))];
        next_valid[j] = ptr_t'(j) < wr_q - hit_ptr;
        if (fill_valid_i && wr_q - hit_ptr == ptr_t'(j)) begin
          next_word[j]  = fill_entry;
          next_valid[j] = 1'b1;
        end
      end
    end else if (loop_back) begin
      rd_d = back_ptr;
      offset_d = back_start[1:0];
      pc_d = back_start;
      for (int j = 0; j < HeadWords; j++) begin
        next_word[j]  = entry_q[index_t'(back_ptr+ptr_t'(j))];
        next_valid[j] = ptr_t'(j) < wr_q - back_ptr;
        if (fill_valid_i && wr_q - back_ptr == ptr_t'(j)) begin
          next_word[j]  = fill_entry;
          next_valid[j] = 1'b1;
        end
      end
    end else if (branch_back) begin
      rd_d = branch_ptr_q;
      offset_d = branch_start_q[1:0];
      pc_d = branch_start_q;
      for (int j = 0; j < HeadWords; j++) begin
        next_word[j]  = entry_q[index_t'(branch_ptr_q+ptr_t'(j))];
        next_valid[j] = ptr_t'(j) < wr_q - branch_ptr_q;
        if (fill_valid_i && wr_q - branch_ptr_q == ptr_t'(j)) begin
          next_word[j]  = fill_entry;
          next_valid[j] = 1'b1;
        end
      end
    end else if (overrun_now) begin
      overrun_d = 1'b1;
    end else if (consume) begin
      rd_d = rd_q + ptr_t'(advance);
      for (int j = 0; j < HeadWords; j++) begin
        next_word[j]  = cand[32'(advance)+j];
        next_valid[j] = cand_valid[32'(advance)+j];
      end
      if (!jump) begin
        offset_d = consume_end[1:0];
        pc_d = pc_q + pc_t'(consume_len_i);
      end else if (cand_valid[32'(advance)]) begin
        offset_d = cand[32'(advance)].first;
        pc_d = {cand[32'(advance)].word, cand[32'(advance)].first};
      end else begin
        pending_d = 1'b1;
      end
    end else if (pending_q && fill_valid_i) begin
      offset_d = fill_first_i;
      pc_d = {fill_word_i, fill_first_i};
      pending_d = 1'b0;
    end

    retain_d = !restart && (arm || (retain_q && !release_retain));
    retain_level_d = arm ? arm_level : retain_level_q;
    retain_start_d = arm ? loop_i[arm_level].start : retain_start_q;
    branch_d = !restart && !hit && !loop_back && (branch_arm || (branch_q && !branch_release));
    branch_ptr_d = branch_arm ? rd_q : branch_ptr_q;
    branch_start_d = branch_arm ? pc_q : branch_start_q;
    branch_pc_d = branch_arm ? jump_pc_q : branch_pc_q;
    // A jump whose target word is still on its way is kept until the word arrives
    jump_d = (consume && jump && !restart && !hit && !loop_back && !branch_back) ||
        (hit && predict) || (jump_q && pending_q && !restart && !hit);
    // The predicted branch is consumed with its redirect or in the cycle before
    jump_pc_d = hit && predict && !consume_i ? jump_pc_q : pc_q;
    jump_predict_d = hit && predict || (jump_q && pending_q && !restart && !hit && jump_predict_q);
    branch_predict_d = branch_arm ? jump_predict_q : branch_predict_q;

    // A body is kept from the head that arms it
    if (!retain_d && !branch_d) begin
      base_d = rd_d;
    end else if (arm || branch_arm) begin
      base_d = rd_q;
    end else begin
      base_d = base_q;
    end

    // Passed words stay searchable while a hit there cannot overflow the queue with the words
    // in flight and one more request, and until a restart. They are not searched while a
    // body is kept.
    hist_floor = wr_d - ptr_t'(Entries - 2) + ptr_t'(in_flight_i);
    hist_d = restart ? '0 : hist_q;
    if (wr_d - hist_d > wr_d - hist_floor) begin
      hist_d = hist_floor;
    end
    if (retain_d || branch_d || wr_d - hist_d < wr_d - base_d) begin
      hist_d = base_d;
    end

    // A mark lasts while the kept bytes do
    for (int l = 0; l < 2; l++) begin
      mark_d[l] = retain_d && mark_q[l];
      mark_ptr_d[l] = mark_ptr_q[l];
      mark_start_d[l] = mark_start_q[l];
      if (retain_d && level_short[l] && pc_q == loop_i[l].start && !pending_q && !overrun_q &&
          window_o.bytes[0].valid && window_o.bytes[0].err == FetchOk) begin
        mark_d[l] = 1'b1;
        mark_ptr_d[l] = rd_q;
        mark_start_d[l] = pc_q;
      end
    end

    // Byte flags: valid up to and including the first taken byte
    for (int p = 0; p < HeadBytes; p++) begin
      head_d[p].data = next_word[p/4].data[8*(p%4)+:8];
      head_d[p].err = next_word[p/4].err;
      head_d[p].user = next_word[p/4].user;
      head_d[p].btb_taken = next_word[p/4].taken && next_word[p/4].taken_offset == 2'(p % 4);
      head_d[p].valid = next_valid[p/4] && !overrun_d && !pending_d;
      for (int q = 0; q < p; q++) begin
        if (next_word[q/4].taken && next_word[q/4].taken_offset == 2'(q % 4)) begin
          head_d[p].valid = 1'b0;
        end
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q           <= '0;
      rd_q           <= '0;
      base_q         <= '0;
      offset_q       <= '0;
      pc_q           <= '0;
      pending_q      <= 1'b0;
      overrun_q      <= 1'b0;
      retain_q       <= 1'b0;
      retain_level_q <= 1'b0;
      retain_start_q <= '0;
      head_q         <= '0;
      mark_q         <= '0;
      mark_ptr_q     <= '{default: '0};
      mark_start_q   <= '{default: '0};
      branch_q       <= 1'b0;
      branch_ptr_q   <= '0;
      branch_start_q <= '0;
      branch_pc_q    <= '0;
      jump_q         <= 1'b0;
      jump_pc_q      <= '0;
    end else begin
      wr_q           <= wr_d;
      rd_q           <= rd_d;
      base_q         <= base_d;
      offset_q       <= offset_d;
      pc_q           <= pc_d;
      pending_q      <= pending_d;
      overrun_q      <= overrun_d;
      retain_q       <= retain_d;
      retain_level_q <= retain_level_d;
      retain_start_q <= retain_start_d;
      head_q         <= head_d;
      mark_q         <= mark_d;
      mark_ptr_q     <= mark_ptr_d;
      mark_start_q   <= mark_start_d;
      branch_q       <= branch_d;
      branch_ptr_q   <= branch_ptr_d;
      branch_start_q <= branch_start_d;
      branch_pc_q    <= branch_pc_d;
      jump_q         <= jump_d;
      jump_pc_q      <= jump_pc_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q <= '0;
      jump_predict_q <= 1'b0;
      branch_predict_q <= 1'b0;
    end else begin
      hist_q <= hist_d;
      jump_predict_q <= jump_predict_d;
      branch_predict_q <= branch_predict_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (restart) begin
      for (int k = 0; k < AltWords; k++) begin
        if (alt_load[k]) begin
          entry_q[k] <= next_word[k];
        end
      end
    end else if (fill_valid_i) begin
      entry_q[index_t'(wr_q)] <= fill_entry;
    end
  end

  // ASSERTIONS
  `HII_ASSERT_INIT(IqEntriesPow2, Entries >= 4 && (Entries & (Entries - 1)) == 0)
  `HII_ASSERT_INIT(IqRetainFits, RetainBytes + 8 <= 4 * Entries)
  `HII_ASSERT(IqNoOverflow, fill_valid_i && !restart |-> live < ptr_t'(Entries), clk_i, rst_ni)
  `HII_ASSERT(IqNoFillOnRestart, restart |-> !fill_valid_i, clk_i, rst_ni)
  `HII_ASSERT(IqReadInside, rd_q - base_q <= wr_q - base_q, clk_i, rst_ni)
  `HII_ASSERT(IqBaseFollowsRead, !retain_q && !branch_q |-> base_q == rd_q, clk_i, rst_ni)
  `HII_ASSERT(IqHistBehindBase, base_q - hist_q <= wr_q - hist_q, clk_i, rst_ni)
  `HII_ASSERT(IqHistRoom,
              hist_q == base_q || 32'(ptr_t'(wr_q - hist_q)) + 32'(in_flight_i) < Entries, clk_i,
              rst_ni)
  `HII_COVER(IqPredictPassed, hit && predict && hit_ptr - hist_q < base_q - hist_q, clk_i, rst_ni)
  `HII_ASSERT(IqBranchOne, !(branch_q && retain_q), clk_i, rst_ni)
  `HII_ASSERT(IqBranchInside, branch_q |-> branch_ptr_q - base_q < wr_q - base_q, clk_i, rst_ni)
  `HII_COVER(IqBranchBack, branch_back, clk_i, rst_ni)
  `HII_ASSERT(IqPendingEmpty, pending_q |-> wr_q == rd_q, clk_i, rst_ni)
  `HII_ASSERT(IqConsumeLength, consume_i |-> consume_len_i inside {[4'd1 : 4'd12]}, clk_i, rst_ni)
  `HII_ASSERT(IqAltPrefix, alt_valid_i inside {3'b000, 3'b001, 3'b011, 3'b111}, clk_i, rst_ni)
`ifndef SYNTHESIS
  logic mark_behind;
  always_comb begin
    mark_behind = 1'b0;
    for (int p = 0; p < 3; p++) begin
      if (2'(p) < offset_q && head_q[p].valid && head_q[p].btb_taken) begin
        mark_behind = 1'b1;
      end
    end
  end
`endif
  `HII_ASSERT(IqNoMarkBehindHead, !pending_q |-> !mark_behind, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(IqWindowValidKnown, window_count, clk_i, rst_ni)

endmodule
