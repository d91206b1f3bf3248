// Fetch unit: F0 to F2, alternate-path buffers, loop-end prediction and the queue.
`include "hii_assert.svh"

module hii_fetch
  import hii_pkg::*;
#(
    parameter int unsigned ItcmBytes  = 32768,
    parameter int unsigned BtbEntries = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // ITCM fetch port, response two cycles after the grant
    output ifetch_req_t itcm_req_o,
    input  logic        itcm_gnt_i,
    input  ifetch_rsp_t itcm_rsp_i,

    // cache port, responses in request order at least one cycle after the grant
    output ifetch_req_t icache_req_o,
    output logic        icache_user_o,    // mode the request is fetched under
    input  logic        icache_gnt_i,
    input  ifetch_rsp_t icache_rsp_i,
    output logic        icache_cancel_o,  // drop every cache word in flight
    input  logic        icache_wait_i,    // the oldest cache word waits for its refill

    output logic fetch_alt_o,  // the request is an alternate-path fill
    input  logic itcm_ext_i,   // a slave or debug access to the ITCM is present

    // MPU check of the word in F2
    output pc_t  mpu_addr_o,
    output logic mpu_user_o,
    input  logic mpu_fetch_ok_i,
    input  logic mpu_fetch_parity_i, // the check read a region with bad parity

    // program flow
    input  redirect_t              redirect_i,
    input  alt_fill_t              alt_fill_i,
    output logic        [1:0]      alt_free_o,
    output logic        [1:0]      alt_done_o,
    output logic        [1:0][1:0] alt_left_o,     // words each fill has still to request
    output logic                   alt_older_o,    // buffer whose fill goes first
    input  logic        [1:0]      alt_release_i,
    input  loop_level_t [1:0]      loop_i,
    input  logic                   loop_load_i,
    output logic                   loop_back_o,
    input  btb_update_t            btb_update_i,

    // decode
    output iq_window_t       window_o,
    input  logic             consume_i,
    input  logic       [3:0] consume_len_i
);

  localparam int unsigned WordAddrWidth = PcWidth - 2;
  localparam int unsigned QueueEntries = 16;
  localparam int unsigned QueueCountWidth = $clog2(QueueEntries + 1);
  localparam int unsigned RetainBytes = 56;
  localparam int unsigned AltWords = 3;
  localparam int unsigned WriteSettle = 16;  // cycles for a partial ITCM write to land
  localparam int unsigned FlightDepth = 4;
  localparam int unsigned FlightIndexWidth = $clog2(FlightDepth);
  localparam int unsigned FlightPtrWidth = FlightIndexWidth + 1;
  localparam pc_t ItcmEnd = pc_t'(ItcmBytes);
  localparam pc_t RetainSpan = pc_t'(RetainBytes - MaxPacketBytes);
  localparam pc_t PacketTail = pc_t'(MaxPacketBytes - 1);

  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [FlightIndexWidth-1:0] flight_index_t;
  typedef logic [FlightPtrWidth-1:0] flight_ptr_t;
  typedef logic [$clog2(WriteSettle+1)-1:0] settle_t;

  typedef enum logic [1:0] {
    SrcItcm  = 2'd0,
    SrcHole  = 2'd1,  // no memory, bytes tagged FetchAccess
    SrcCache = 2'd2
  } source_e;

  // Word between F0 and the queue
  typedef struct packed {
    logic       live;          // cleared when its path is dropped
    logic       to_alt;
    logic       tag;
    logic [1:0] slot;
    source_e    source;
    word_addr_t word;
    logic [1:0] first;
    logic       taken;
    logic [1:0] taken_offset;
    logic       user;
    logic [1:0] passed_last;   // loop-end state before the word, restored by a rewind
    logic [1:0] loop_jumped;   // the word's loop jump decremented this level
    logic [1:0] loop_ended;    // the word ended this level
  } flight_t;

  // A fill ends early at a word with a predicted-taken branch
  typedef struct packed {
    logic       busy;
    logic [1:0] issued;
    logic [1:0] done;
    logic [1:0] words;
    pc_t        target;
    pc_t        after;   // fetch address behind the fill
    logic       user;
  } alt_state_t;

  typedef struct packed {
    logic       active;
    pc_t        start;
    pc_t        last;
    word_addr_t end_word;  // word holding last + 5
    word_t      count;
  } fetch_loop_t;

  // STATE
  pc_t pc_q;
  logic [1:0] passed_last_q;  // sequential path from last to pc_q
  logic user_q;
  logic running_q;
  fetch_loop_t [1:0] loop_q;
  flight_t [FlightDepth-1:0] flight_q;
  flight_ptr_t head_q;
  flight_ptr_t tail_q;
  logic [1:0] hole_q;
  alt_state_t [1:0] alt_q;
  logic older_q;  // buffer whose fill began first
  logic [1:0][AltWords-1:0][31:0] alt_data_q;
  fetch_err_e [1:0][AltWords-1:0] alt_err_q;
  logic [1:0][AltWords-1:0] alt_mark_q;
  logic [1:0][AltWords-1:0][1:0] alt_mark_offset_q;

  pc_t pc_d;
  logic [1:0] passed_last_d;
  logic user_d;
  logic running_d;
  fetch_loop_t [1:0] loop_d;
  flight_t [FlightDepth-1:0] flight_d;
  flight_ptr_t head_d;
  flight_ptr_t tail_d;
  logic [1:0] hole_d;
  alt_state_t [1:0] alt_d;
  logic older_d;

  // QUEUE AND BTB
  logic iq_hit;
  logic alt_ready;
  logic [QueueCountWidth-1:0] iq_free;
  logic [QueueCountWidth-1:0] queue_in_flight;
  logic fill_valid;
  flight_t head_entry;
  logic [31:0] rsp_data;
  fetch_err_e rsp_err;
  logic [AltWords-1:0] restart_valid;
  logic [AltWords-1:0][31:0] restart_data;
  fetch_err_e [AltWords-1:0] restart_err;
  logic [AltWords-1:0] restart_mark;
  logic [AltWords-1:0][1:0] restart_mark_offset;

  pc_t f0_pc;
  logic btb_predict;
  logic [1:0] btb_offset;
  pc_t btb_target;
  logic btb_flush;
  logic btb_change;
  pc_t btb_change_byte;
  logic btb_evict;
  pc_t btb_evict_byte;

  assign btb_flush = redirect_i.valid && redirect_i.kind == RedirSync;

  hii_btb #(
      .Entries(BtbEntries)
  ) u_btb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (btb_flush),
      .lookup_pc_i     (f0_pc),
      .predict_o       (btb_predict),
      .predict_offset_o(btb_offset),
      .predict_target_o(btb_target),
      .update_i        (btb_update_i),
      .change_o        (btb_change),
      .change_byte_o   (btb_change_byte),
      .evict_o         (btb_evict),
      .evict_byte_o    (btb_evict_byte)
  );

  hii_iq #(
      .Entries    (QueueEntries),
      .RetainBytes(RetainBytes)
  ) u_iq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .fill_valid_i       (fill_valid),
      .fill_word_i        (head_entry.word),
      .fill_data_i        (rsp_data),
      .fill_err_i         (rsp_err),
      .fill_user_i        (head_entry.user),
      .fill_first_i       (head_entry.first),
      .fill_taken_i       (head_entry.taken),
      .fill_taken_offset_i(head_entry.taken_offset),
      .alt_valid_i        (restart_valid),
      .alt_data_i         (restart_data),
      .alt_err_i          (restart_err),
      .alt_taken_i        (restart_mark),
      .alt_taken_offset_i (restart_mark_offset),
      .redirect_i         (redirect_i),
      .alt_whole_i        (alt_ready),
      .redirect_hit_o     (iq_hit),
      .loop_i             (loop_i),
      .loop_back_o        (loop_back_o),
      .window_o           (window_o),
      .consume_i          (consume_i),
      .consume_len_i      (consume_len_i),
      .in_flight_i        (queue_in_flight),
      .free_o             (iq_free)
  );

  // WORDS IN FLIGHT
  flight_ptr_t flight_count;
  logic flight_full;
  flight_index_t flight_rel;
  logic [FlightDepth-1:0] in_flight;
  logic fixed_busy;
  logic cache_busy;
  logic live_any;
  logic live_alt;

  always_comb begin
    flight_count = tail_q - head_q;
    flight_full = flight_count == flight_ptr_t'(FlightDepth);
    fixed_busy = 1'b0;
    cache_busy = 1'b0;
    live_any = 1'b0;
    live_alt = 1'b0;
    queue_in_flight = '0;
    for (int e = 0; e < FlightDepth; e++) begin
      flight_rel   = flight_index_t'(e) - flight_index_t'(head_q);
      in_flight[e] = {1'b0, flight_rel} < flight_count;
      if (in_flight[e]) begin
        if (flight_q[e].source == SrcCache) begin
          cache_busy = 1'b1;
        end else begin
          fixed_busy = 1'b1;
        end
        if (flight_q[e].live) begin
          live_any = 1'b1;
        end
        if (flight_q[e].live && flight_q[e].to_alt) begin
          live_alt = 1'b1;
        end
        if (flight_q[e].live && !flight_q[e].to_alt) begin
          queue_in_flight = queue_in_flight + QueueCountWidth'(1);
        end
      end
    end
    head_entry = flight_q[flight_index_t'(head_q)];
  end

  // The head's fill gives its request to the sequential path when it has one to spare and
  // fewer than PathWords words have been requested since the last restart, because the queue
  // then holds too little of the predicted path for the packets after the branch.
  localparam int unsigned PathWords = 4;
  localparam int unsigned PathCountWidth = $clog2(PathWords + 1);

  logic       [PathCountWidth-1:0] path_words_q;
  logic       [PathCountWidth-1:0] path_words_d;
  logic                            fill_yield;

  // F0 SELECTION
  // A redirect the queue misses restarts fetch first, then alternate fills, then the
  // sequential path. A use_alt redirect continues after the words its buffer fetched.
  alt_state_t [               1:0] alt_now;
  logic       [               1:0] fill_kill;
  logic       [               1:0] fill_pending;
  logic                            older_now;
  logic                            fill_tag;
  logic                            restart;
  logic                            alt_taken;
  logic                            use_alt;
  logic                            alt_tag;
  logic                            want;
  logic                            to_alt;
  logic                            f0_user;
  logic       [               1:0] f0_slot;
  source_e                         f0_source;
  logic                            blocked;
  logic                            granted;
  logic                            issue;

  // KEPT WORDS
  // A buffer keeps its words after its branch has left. A new fill of the same path takes
  // the words that have landed from either buffer and requests only the rest, instead of
  // fetching them again, which is what a loop branch does on every pass. The match stays off
  // the path to the fetch port: the fill's first request is made anyway and dropped. Words
  // still in flight for the buffer that is reused are dropped and requested again. A fill is
  // kept with its BTB marks, and with its length and after address when a mark ended it.
  // isync drops it. A slave or debug access to the ITCM drops it too, and no fill is kept that
  // starts before a partial write has had time to land, so that kept words are never older
  // than the words a redirect outside the queue fetches.
  settle_t                         quiet_q;
  settle_t                         quiet_d;
  logic       [               1:0] kept_q;
  logic       [               1:0] kept_d;
  logic                            quiet;
  logic       [               1:0] alt_keep;
  logic       [               1:0] alt_match;
  logic                            reuse;
  logic                            reuse_from;

  assign quiet = 32'(quiet_q) == WriteSettle && !itcm_ext_i;

  // BTB LEARNING IN KEPT WORDS
  // Kept words carry the marks of the look-ups made when they were fetched. A change of the
  // BTB's answer for a branch that ends inside a buffer's words drops its keep, so that the
  // next fill fetches them again with the answer the BTB gives now. The BTB registers the
  // change, which is compared with the buffers a cycle later, off the look-up path. Look-ups
  // see the change from that cycle too, so the keep of a fill that starts in the cycle of the
  // update is dropped as well, and a fill that starts a cycle later looks up the new answer.
  localparam int unsigned AltBytes = AltWords * 4;

  pc_t  [1:0] change_offset;
  pc_t  [1:0] evict_offset;
  logic [1:0] learn_stale;  // the BTB's answer changed for a branch ending in this buffer

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      change_offset[g] = btb_change_byte - alt_q[g].target;
      evict_offset[g] = btb_evict_byte - alt_q[g].target;
      learn_stale[g] =
          (btb_change && change_offset[g] < pc_t'(AltBytes) - pc_t'(alt_q[g].target[1:0])) ||
          (btb_evict && evict_offset[g] < pc_t'(AltBytes) - pc_t'(alt_q[g].target[1:0]));
    end
  end

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      alt_keep[g] = kept_q[g] && !learn_stale[g] && alt_q[g].done != 2'd0;
      alt_match[g] = alt_keep[g] && alt_q[g].target == alt_fill_i.target &&
          alt_q[g].user == alt_fill_i.user;
    end
    reuse = alt_fill_i.valid && |alt_match;
    reuse_from = alt_match[alt_fill_i.tag] ? alt_fill_i.tag : !alt_fill_i.tag;
  end

  // CACHE CANCEL
  // Cache words are dropped all at once, so that a redirect never waits for a refill
  // that nothing uses: when every word in flight is dead, when the cache's oldest word
  // waits for its refill and is dead or holds up an alternate fill, and at a restart that
  // leaves a word in flight without a use or that the cache holds up. A restart does not
  // cancel while the buffer it continues waits for its head word. The word answered in the
  // cancel cycle is still taken, and dropped alternate fill words are fetched again from the
  // buffer's first missing word, from the cancel cycle on. Dropped sequential words rewind
  // the path to the oldest of them, which is fetched again after the fill. The condition
  // leaves out the restart itself, which is late.
  logic answer;
  logic [1:0] head_alt;
  logic [1:0] restart_kill;  // a restart leaves this buffer's words without a use
  logic [FlightDepth-1:0] restart_dead;
  logic restart_drop;
  logic [1:0] alt_drop;  // a restart continuing this buffer cancels
  logic cancel_dead;
  localparam int unsigned LineOffsetWidth = 2;  // word offset in a cache line

  logic [WordAddrWidth-1:LineOffsetWidth] wait_line;
  word_addr_t [1:0] fill_word;  // last word of each fill
  logic fill_waiting;  // a fill has words left to request in another line
  logic alt_elsewhere;  // a live fill word in flight lies in another line
  logic cancel_stuck;  // the waiting word holds up a fill or is dead
  logic cancel_restart;
  logic cancel;
  logic rewind;

  assign answer = itcm_rsp_i.valid || icache_rsp_i.valid || hole_q[1];

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      head_alt[g] = head_entry.live && head_entry.to_alt && head_entry.tag == 1'(g);
      if (alt_taken && alt_tag == 1'(g)) begin
        restart_kill[g] = !alt_q[g].busy;
      end else begin
        restart_kill[g] = alt_fill_i.valid && alt_fill_i.tag == 1'(g);
      end
    end
    for (int e = 0; e < FlightDepth; e++) begin
      restart_dead[e] = in_flight[e] && flight_q[e].source == SrcCache &&
          !(flight_index_t'(e) == flight_index_t'(head_q) && answer) &&
          !(flight_q[e].live && flight_q[e].to_alt && !restart_kill[flight_q[e].tag]);
    end
    restart_drop = |restart_dead || (cache_busy && (icache_wait_i || !live_alt));
    for (int g = 0; g < 2; g++) begin
      alt_drop[g] = restart_drop && !(head_alt[g] && !answer);
    end
    cancel_dead = cache_busy && !live_any;
    // A fill with a word in the waiting word's line needs that refill too, and its path is
    // the one fetched sequentially, as after the body of a kept loop
    wait_line = head_entry.word[WordAddrWidth-1:LineOffsetWidth];
    fill_waiting = 1'b0;
    for (int g = 0; g < 2; g++) begin
      fill_word[g] = alt_q[g].target[PcWidth-1:2] + word_addr_t'(2'(alt_q[g].words - 2'd1));
      fill_waiting |= alt_q[g].busy && alt_q[g].issued != alt_q[g].words &&
          alt_q[g].target[PcWidth-1:2+LineOffsetWidth] != wait_line &&
          fill_word[g][WordAddrWidth-1:LineOffsetWidth] != wait_line;
    end
    alt_elsewhere = 1'b0;
    for (int e = 0; e < FlightDepth; e++) begin
      alt_elsewhere |= in_flight[e] && flight_q[e].live && flight_q[e].to_alt &&
          flight_q[e].word[WordAddrWidth-1:LineOffsetWidth] != wait_line;
    end
    cancel_stuck = cache_busy && icache_wait_i && !head_alt[0] && !head_alt[1] &&
        (fill_waiting || alt_elsewhere || !head_entry.live && live_any);
    cancel_restart = restart && (use_alt ? alt_drop[alt_tag] : restart_drop);
    cancel = cancel_dead || cancel_stuck || cancel_restart;
    rewind = cancel_stuck || cancel_restart;
  end

  assign icache_cancel_o = cancel;

  // A cancel cycle goes to the fill, because the sequential path waits for its rewind
  assign fill_yield = alt_fill_i.spare && running_q && 32'(path_words_q) < PathWords &&
      iq_free > queue_in_flight && !cancel_stuck;

  // Sequential words that a cancel without a restart drops
  logic [FlightDepth-1:0] path_dropped;
  logic path_rewind;
  pc_t path_pc;  // oldest dropped word and the state before it
  logic [1:0] path_passed_last;
  logic path_user;
  flight_ptr_t [1:0] loop_back_jumps;
  logic [1:0] loop_back_active;
  logic [1:0][1:0] fill_next;  // next word of each fill to request

  always_comb begin
    path_pc = pc_q;
    path_passed_last = passed_last_q;
    path_user = user_q;
    path_rewind = 1'b0;
    loop_back_jumps = '0;
    loop_back_active = '0;
    for (int e = 0; e < FlightDepth; e++) begin
      path_dropped[e] = cancel_stuck && in_flight[e] && flight_q[e].live && !flight_q[e].to_alt &&
          !(flight_index_t'(e) == flight_index_t'(head_q) && answer);
      for (int l = 0; l < 2; l++) begin
        loop_back_jumps[l] += flight_ptr_t'(path_dropped[e] && flight_q[e].loop_jumped[l]);
        loop_back_active[l] |= path_dropped[e] && flight_q[e].loop_ended[l];
      end
    end
    for (int k = FlightDepth - 1; k >= 0; k--) begin
      if (path_dropped[flight_index_t'(head_q)+flight_index_t'(k)]) begin
        path_pc = {
          flight_q[flight_index_t'(head_q)+flight_index_t'(k)].word,
          flight_q[flight_index_t'(head_q)+flight_index_t'(k)].first
        };
        path_passed_last = flight_q[flight_index_t'(head_q)+flight_index_t'(k)].passed_last;
        path_user = flight_q[flight_index_t'(head_q)+flight_index_t'(k)].user;
        path_rewind = 1'b1;
      end
    end
  end

  // A rewind reads these fields of every entry, never through the head
  logic unused_head_rewind;
  assign unused_head_rewind = ^{
      head_entry.passed_last, head_entry.loop_jumped, head_entry.loop_ended
  };

  `HII_COVER(FetchRewindPath, path_rewind && !restart, clk_i, rst_ni)
  `HII_COVER(FetchRewindLoop, path_rewind && !restart && |loop_back_jumps, clk_i, rst_ni)
  `HII_COVER(FetchCancelFillIssue, cancel_stuck && !restart && to_alt && issue, clk_i, rst_ni)

  // A restart that cancels fetches the buffer's dropped words again
  logic [1:0][1:0] alt_resume;

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      if (alt_drop[g]) begin
        alt_resume[g] = alt_q[g].done + 2'(answer && head_alt[g]);
      end else begin
        alt_resume[g] = alt_q[g].issued;
      end
    end
  end

  always_comb begin
    restart   = redirect_i.valid && !iq_hit;
    alt_tag   = redirect_i.alt_tag;
    alt_taken = redirect_i.valid && redirect_i.use_alt;
    use_alt   = restart && alt_taken && alt_q[alt_tag].busy;

    older_now = older_q;
    for (int g = 0; g < 2; g++) begin
      alt_now[g]   = alt_q[g];
      fill_kill[g] = 1'b0;
      // A released buffer stops requesting, and its words in flight still land, so that it
      // can be kept
      if (alt_release_i[g]) begin
        alt_now[g].busy = 1'b0;
      end
      if (alt_fill_i.valid && alt_fill_i.tag == 1'(g)) begin
        alt_now[g] = '{
            busy: 1'b1,
            issued: 2'd0,
            done: 2'd0,
            words: 2'(AltWords),
            target: alt_fill_i.target,
            after: {alt_fill_i.target[PcWidth-1:2] + word_addr_t'(AltWords), 2'b00},
            user: alt_fill_i.user
        };
        fill_kill[g] = 1'b1;
      end
      // A use_alt redirect frees its buffer, also when the queue holds the target
      if (alt_taken && alt_tag == 1'(g)) begin
        alt_now[g].busy = 1'b0;
        fill_kill[g] = !use_alt;
      end
    end
    for (int g = 0; g < 2; g++) begin
      fill_next[g] = cancel_stuck ? alt_now[g].done : alt_now[g].issued;
      fill_pending[g] = alt_now[g].busy && fill_next[g] != alt_now[g].words;
    end
    if (alt_fill_i.valid) begin
      older_now = fill_pending[!alt_fill_i.tag] ? !alt_fill_i.tag : alt_fill_i.tag;
    end
    fill_tag = fill_pending[older_now] ? older_now : !older_now;

    to_alt   = 1'b0;
    f0_slot  = '0;
    if (restart) begin
      want = 1'b1;
      f0_user = redirect_i.user;
      if (use_alt && alt_resume[alt_tag] == alt_q[alt_tag].words) begin
        f0_pc = alt_q[alt_tag].after;
      end else if (use_alt) begin
        f0_pc = {
          alt_q[alt_tag].target[PcWidth-1:2] + word_addr_t'(alt_resume[alt_tag]),
          alt_resume[alt_tag] == 2'd0 ? alt_q[alt_tag].target[1:0] : 2'd0
        };
      end else begin
        f0_pc = redirect_i.target;
      end
    end else if (|fill_pending && !fill_yield) begin
      want = 1'b1;
      to_alt = 1'b1;
      f0_user = alt_now[fill_tag].user;
      f0_slot = fill_next[fill_tag];
      f0_pc = {
        alt_now[fill_tag].target[PcWidth-1:2] + word_addr_t'(fill_next[fill_tag]),
        fill_next[fill_tag] == 2'd0 ? alt_now[fill_tag].target[1:0] : 2'd0
      };
    end else begin
      want = running_q;
      f0_user = user_q;
      f0_pc = pc_q;
    end

    if (f0_pc < ItcmEnd) begin
      f0_source = SrcItcm;
    end else if (f0_pc >= ExtProgBase) begin
      f0_source = SrcCache;
    end else begin
      f0_source = SrcHole;
    end

    // Latency classes never share the flight buffer, so responses stay in order. Every cache
    // word is dropped in a cancel cycle, so a fill can go to either memory then. The
    // sequential path waits a cycle for its rewind.
    blocked = (flight_full && !cancel_stuck) ||
        (f0_source == SrcCache ? fixed_busy : cache_busy && !cancel_stuck) ||
        (cancel_stuck && !restart && !to_alt) ||
        (!to_alt && !restart && iq_free <= queue_in_flight);

    unique case (f0_source)
      SrcItcm:  granted = itcm_gnt_i;
      SrcCache: granted = icache_gnt_i;
      default:  granted = 1'b1;
    endcase
    issue = want && !blocked && granted;
  end

  always_comb begin
    itcm_req_o = '{
        valid: want && !blocked && f0_source == SrcItcm,
        addr: {f0_pc[PcWidth-1:2], 2'b00}
    };
    icache_req_o = '{
        valid: want && !blocked && f0_source == SrcCache,
        addr: {f0_pc[PcWidth-1:2], 2'b00}
    };
    icache_user_o = f0_user;
    fetch_alt_o = to_alt;
  end

  // LOOP-END PREDICTION
  // Fetch keeps the word that can hold the last packet's final byte, then jumps to start.
  // The jump needs a sequential fetch path through the last packet's first byte, which can
  // lie up to two words before the jump. A restart past it (D already beyond the body) must
  // not cut the bytes there, or D would refetch them forever.
  logic [1:0] f0_passed_last;
  logic [1:0] f0_holds_last;
  logic [1:0] loop_end_hit;
  logic [1:0] loop_jump;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      f0_passed_last[l] = !restart && passed_last_q[l];
      f0_holds_last[l] = loop_q[l].last[PcWidth-1:2] == f0_pc[PcWidth-1:2] &&
          f0_pc <= loop_q[l].last;
      loop_end_hit[l] = loop_q[l].active && loop_q[l].end_word == f0_pc[PcWidth-1:2] &&
          (loop_q[l].end_word == loop_q[l].last[PcWidth-1:2] ? f0_holds_last[l] :
                                                              f0_passed_last[l]);
    end
    loop_jump[1] = loop_end_hit[1] && loop_q[1].count != '0;
    loop_jump[0] = !loop_jump[1] && loop_end_hit[0] && loop_q[0].count != '0;
  end

  // NEXT FETCH ADDRESS AND FLIGHT ENTRY
  flight_t issued_entry;

  always_comb begin
    pc_d = pc_q;
    passed_last_d = passed_last_q;
    user_d = user_q;
    running_d = running_q || redirect_i.valid;
    loop_d = loop_q;

    issued_entry = '{
        live: 1'b1,
        to_alt: to_alt,
        tag: fill_tag,
        slot: f0_slot,
        source: f0_source,
        word: f0_pc[PcWidth-1:2],
        first: f0_pc[1:0],
        taken: 1'b0,
        taken_offset: 2'd0,
        user: f0_user,
        passed_last: f0_passed_last,
        loop_jumped: '0,
        loop_ended: '0
    };

    if (issue && to_alt && btb_predict) begin
      issued_entry.taken = 1'b1;
      issued_entry.taken_offset = btb_offset;
    end

    if (want && !to_alt) begin
      user_d = f0_user;
      passed_last_d = '0;
      if (!issue) begin
        pc_d = f0_pc;
        passed_last_d = f0_passed_last;
      end else if (btb_predict) begin
        pc_d = btb_target;
        issued_entry.taken = 1'b1;
        issued_entry.taken_offset = btb_offset;
      end else if (|loop_jump) begin
        pc_d = loop_jump[1] ? loop_q[1].start : loop_q[0].start;
        issued_entry.taken = 1'b1;
        issued_entry.taken_offset = 2'd3;
      end else begin
        pc_d = {f0_pc[PcWidth-1:2] + word_addr_t'(1), 2'b00};
        passed_last_d = f0_holds_last | f0_passed_last;
      end
    end

    path_words_d = restart ? '0 : path_words_q;
    if (issue && !to_alt && 32'(path_words_d) < PathWords) begin
      path_words_d = path_words_d + PathCountWidth'(1);
    end

    if (issue && !to_alt && !btb_predict) begin
      for (int l = 0; l < 2; l++) begin
        if (loop_jump[l]) begin
          loop_d[l].count = loop_q[l].count - word_t'(1);
          issued_entry.loop_jumped[l] = 1'b1;
        end else if (loop_end_hit[l] && loop_q[l].count == '0) begin
          loop_d[l].active = 1'b0;
          issued_entry.loop_ended[l] = 1'b1;
        end
      end
    end

    // A rewind takes back what the dropped sequential words changed
    if (path_rewind && !restart) begin
      pc_d = path_pc;
      passed_last_d = path_passed_last;
      user_d = path_user;
      for (int l = 0; l < 2; l++) begin
        loop_d[l].count = loop_q[l].count + word_t'(loop_back_jumps[l]);
        if (loop_back_active[l]) begin
          loop_d[l].active = 1'b1;
        end
      end
    end

    // Only bodies too long for queue retention are predicted here
    if (loop_load_i) begin
      passed_last_d = '0;
      for (int l = 0; l < 2; l++) begin
        loop_d[l] = '{
            active:
            loop_i[l].active
            &&
            loop_i[l].last
            >=
            loop_i[l].start
            &&
            loop_i[l].last
            -
            loop_i[l].start
            >
            RetainSpan,
            start: loop_i[l].start,
            last: loop_i[l].last,
            end_word: word_addr_t'((loop_i[l].last + PacketTail) >> 2),
            count: loop_i[l].count
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_words_q <= '0;
    end else begin
      path_words_q <= path_words_d;
    end
  end

  `HII_COVER(FetchFillYield, fill_yield && |fill_pending && !restart && issue, clk_i, rst_ni)

  // F2 RESPONSE
  logic pop;

  always_comb begin
    pop = answer;
    mpu_addr_o = {head_entry.word, 2'b00};
    mpu_user_o = head_entry.user;

    unique case (head_entry.source)
      SrcItcm:  rsp_data = itcm_rsp_i.data;
      SrcCache: rsp_data = icache_rsp_i.data;
      default:  rsp_data = '0;
    endcase

    // The MPU outranks code and bus errors on a word it forbids
    if (head_entry.source == SrcHole) begin
      rsp_err = FetchAccess;
    end else if (mpu_fetch_parity_i) begin
      rsp_err = FetchParity;
    end else if (!mpu_fetch_ok_i) begin
      rsp_err = FetchMpu;
    end else if (head_entry.source == SrcCache) begin
      rsp_err = icache_rsp_i.err;
    end else begin
      rsp_err = itcm_rsp_i.err;
    end

    fill_valid = pop && head_entry.live && !head_entry.to_alt && !restart;

    // Restart words: the buffer's finished words, then the word arriving now
    restart_valid = '0;
    restart_data = alt_data_q[alt_tag];
    restart_err = alt_err_q[alt_tag];
    restart_mark = alt_mark_q[alt_tag];
    restart_mark_offset = alt_mark_offset_q[alt_tag];
    if (use_alt) begin
      for (int k = 0; k < AltWords; k++) begin
        restart_valid[k] = 2'(k) < alt_q[alt_tag].done;
      end
      if (pop && head_alt[alt_tag]) begin
        restart_valid[head_entry.slot] = 1'b1;
        restart_data[head_entry.slot] = rsp_data;
        restart_err[head_entry.slot] = rsp_err;
        restart_mark[head_entry.slot] = head_entry.taken;
        restart_mark_offset[head_entry.slot] = head_entry.taken_offset;
      end
    end
  end

  // The buffer of a mispredict holds its whole path once the word arriving now has landed.
  // Only inputs and registers are read here, because the queue's redirect search uses it.
  logic       redirect_alt_busy;
  logic [1:0] redirect_alt_done;
  logic [1:0] redirect_alt_words;
  logic       redirect_alt_word;

  always_comb begin
    redirect_alt_busy = alt_q[redirect_i.alt_tag].busy;
    redirect_alt_done = alt_q[redirect_i.alt_tag].done;
    redirect_alt_words = alt_q[redirect_i.alt_tag].words;
    redirect_alt_word = answer && head_alt[redirect_i.alt_tag];
    alt_ready = redirect_alt_busy && (redirect_alt_done == redirect_alt_words ||
        (redirect_alt_done + 2'd1 == redirect_alt_words && redirect_alt_word));
  end

  // FLIGHT BUFFER AND ALTERNATE BUFFERS
  always_comb begin
    flight_d = flight_q;
    head_d = cancel ? tail_q : head_q + flight_ptr_t'(pop);
    tail_d = tail_q + flight_ptr_t'(issue);
    hole_d = {hole_q[0], issue && f0_source == SrcHole};
    alt_d = alt_now;
    older_d = older_now;

    // Drop the old path, move the used buffer's late words to the queue
    for (int e = 0; e < FlightDepth; e++) begin
      if (restart && !flight_q[e].to_alt) begin
        flight_d[e].live = 1'b0;
      end
      if (use_alt && flight_q[e].to_alt && flight_q[e].tag == alt_tag) begin
        flight_d[e].to_alt = 1'b0;
      end
      if (flight_q[e].to_alt && fill_kill[flight_q[e].tag]) begin
        flight_d[e].live = 1'b0;
      end
    end
    if (issue) begin
      flight_d[flight_index_t'(tail_q)] = issued_entry;
      if (to_alt && reuse && fill_tag == alt_fill_i.tag) begin
        flight_d[flight_index_t'(tail_q)].live = 1'b0;
      end
    end

    if (pop && head_entry.live && head_entry.to_alt && !fill_kill[head_entry.tag]) begin
      alt_d[head_entry.tag].done = alt_now[head_entry.tag].done + 2'd1;
    end
    if (rewind) begin
      for (int g = 0; g < 2; g++) begin
        alt_d[g].issued = alt_d[g].done;
      end
    end
    // A word fetched again after a cancel can lose the mark that ended the fill, and the fill
    // then goes on to its full length
    if (issue && to_alt) begin
      alt_d[fill_tag].issued = f0_slot + 2'd1;
      if (btb_predict) begin
        alt_d[fill_tag].words = f0_slot + 2'd1;
        alt_d[fill_tag].after = btb_target;
      end else if (f0_slot + 2'd1 == alt_now[fill_tag].words) begin
        alt_d[fill_tag].words = 2'(AltWords);
        alt_d[fill_tag].after = {
          alt_now[fill_tag].target[PcWidth-1:2] + word_addr_t'(AltWords), 2'b00
        };
      end
    end
    if (reuse) begin
      alt_d[alt_fill_i.tag] = alt_q[reuse_from];
      alt_d[alt_fill_i.tag].busy = 1'b1;
      alt_d[alt_fill_i.tag].issued = alt_q[reuse_from].done;
    end

    quiet_d = itcm_ext_i ? '0 : quiet_q + (32'(quiet_q) != WriteSettle);
    for (int g = 0; g < 2; g++) begin
      kept_d[g] = kept_q[g] && !learn_stale[g] && quiet && !btb_flush;
      if (alt_fill_i.valid && alt_fill_i.tag == 1'(g)) begin
        kept_d[g] = (reuse ? kept_q[reuse_from] : 1'b1) && quiet && !btb_flush;
      end
    end
  end

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      alt_free_o[g] = !alt_q[g].busy;
      alt_done_o[g] = alt_q[g].busy && alt_q[g].done == alt_q[g].words;
      alt_left_o[g] = alt_q[g].busy ? alt_q[g].words - alt_q[g].issued : 2'd0;
    end
  end

  assign alt_older_o = older_q;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q          <= '0;
      passed_last_q <= '0;
      user_q        <= 1'b0;
      running_q     <= 1'b0;
      loop_q        <= '0;
      flight_q      <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      hole_q        <= '0;
      alt_q         <= '0;
      older_q       <= 1'b0;
      quiet_q       <= '0;
      kept_q        <= '0;
    end else begin
      pc_q          <= pc_d;
      passed_last_q <= passed_last_d;
      user_q        <= user_d;
      running_q     <= running_d;
      loop_q        <= loop_d;
      flight_q      <= flight_d;
      head_q        <= head_d;
      tail_q        <= tail_d;
      hole_q        <= hole_d;
      alt_q         <= alt_d;
      older_q       <= older_d;
      quiet_q       <= quiet_d;
      kept_q        <= kept_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reuse && reuse_from != alt_fill_i.tag) begin
      alt_data_q[alt_fill_i.tag] <= alt_data_q[reuse_from];
      alt_err_q[alt_fill_i.tag] <= alt_err_q[reuse_from];
      alt_mark_q[alt_fill_i.tag] <= alt_mark_q[reuse_from];
      alt_mark_offset_q[alt_fill_i.tag] <= alt_mark_offset_q[reuse_from];
    end
    if (pop && head_entry.live && head_entry.to_alt && !fill_kill[head_entry.tag]) begin
      alt_data_q[head_entry.tag][head_entry.slot] <= rsp_data;
      alt_err_q[head_entry.tag][head_entry.slot] <= rsp_err;
      alt_mark_q[head_entry.tag][head_entry.slot] <= head_entry.taken;
      alt_mark_offset_q[head_entry.tag][head_entry.slot] <= head_entry.taken_offset;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic flight_empty;
  logic alt_matches;
  assign flight_empty = flight_count == '0;
  assign alt_matches = alt_q[alt_tag].target == redirect_i.target &&
      alt_q[alt_tag].user == redirect_i.user;
`endif
  `HII_ASSERT(FetchItcmInOrder, itcm_rsp_i.valid |-> !flight_empty && head_entry.source == SrcItcm,
              clk_i, rst_ni)
  `HII_ASSERT(FetchHoleInOrder, hole_q[1] |-> !flight_empty && head_entry.source == SrcHole, clk_i,
              rst_ni)
  `HII_ASSERT(FetchCacheInOrder,
              icache_rsp_i.valid |-> !flight_empty && head_entry.source == SrcCache, clk_i, rst_ni)
  `HII_ASSERT(FetchOneResponse, $onehot0({itcm_rsp_i.valid, icache_rsp_i.valid, hole_q[1]}), clk_i,
              rst_ni)
  `HII_ASSERT(FetchFlightBound, flight_count <= flight_ptr_t'(FlightDepth), clk_i, rst_ni)
  `HII_ASSERT(FetchQueueRoom, iq_free >= queue_in_flight, clk_i, rst_ni)
  `HII_ASSERT(FetchFillOnFreeBuffer,
              alt_fill_i.valid |-> !alt_q[alt_fill_i.tag].busy || alt_release_i[alt_fill_i.tag],
              clk_i, rst_ni)
  `HII_ASSERT(FetchAltTarget, use_alt |-> alt_matches, clk_i, rst_ni)
  `HII_ASSERT(FetchItcmAddress, itcm_req_o.valid |-> itcm_req_o.addr < ItcmEnd, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(FetchItcmValidKnown, itcm_req_o.valid, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(FetchCacheValidKnown, icache_req_o.valid, clk_i, rst_ni)
  `HII_COVER(FetchUseAltWithLateWord, use_alt && alt_q[alt_tag].done != alt_q[alt_tag].words,
             clk_i, rst_ni)
  `HII_COVER(FetchAltReuse, reuse, clk_i, rst_ni)
  `HII_COVER(FetchAltReuseOther, reuse && reuse_from != alt_fill_i.tag, clk_i, rst_ni)
  `HII_COVER(FetchLoopJump, issue && |loop_jump && !btb_predict, clk_i, rst_ni)
  `HII_COVER(FetchCancelStuck, cancel_stuck, clk_i, rst_ni)
  `HII_COVER(FetchCancelRestart, cancel_restart && icache_wait_i, clk_i, rst_ni)
  `HII_COVER(FetchCancelUseAlt, cancel_restart && use_alt, clk_i, rst_ni)

endmodule
