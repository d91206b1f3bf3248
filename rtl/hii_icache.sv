// Two-way instruction cache with SECDED-checked tags and words, refilled over AXI.
`include "hii_assert.svh"

module hii_icache
  import hii_pkg::*;
  import hii_axi_pkg::*;
#(
    parameter int unsigned ICACHE_KB = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ram_rst_ni, // early reset, for the RAM enable gates only

    // fetch, a hit answers two cycles after the grant like the ITCM
    input  ifetch_req_t fetch_req_i,
    input  logic        fetch_user_i,
    output logic        fetch_gnt_o,
    output ifetch_rsp_t fetch_rsp_o,
    input  logic        fetch_cancel_i,  // drop every word granted before this cycle
    output logic        fetch_wait_o,    // the oldest word waits for its refill

    input logic inval_i,  // isync, in the cycle of its redirect

    // ICCTRL, read data in the cycle of the request
    input  mmr_req_t mmr_req_i,
    output mmr_rsp_t mmr_rsp_o,

    // refill through the AXI master
    output axi_refill_req_t refill_req_o,
    input  logic            refill_ready_i,
    input  axi_refill_rsp_t refill_rsp_i,

    output err_event_t err_event_o,
    output err_event_t cfg_event_o   // ICCTRL parity
);

  localparam int unsigned Ways = 2;
  localparam int unsigned LineWords = 4;
  localparam int unsigned Sets = ICACHE_KB * 1024 / (Ways * LineWords * 4);
  localparam int unsigned IndexWidth = $clog2(Sets);
  localparam int unsigned OffsetWidth = $clog2(LineWords);
  localparam int unsigned WordAddrWidth = PcWidth - 2;
  localparam int unsigned TagWidth = WordAddrWidth - IndexWidth - OffsetWidth;
  localparam int unsigned EntryWidth = TagWidth + 1;
  localparam int unsigned EntryCheckWidth = 6;
  localparam int unsigned EntryCodeWidth = EntryWidth + EntryCheckWidth;
  localparam int unsigned DataCheckWidth = ImemCheckWidth;
  localparam int unsigned DataCodeWidth = 32 + DataCheckWidth;
  localparam int unsigned RowWidth = IndexWidth + OffsetWidth;
  localparam int unsigned SyndromeWidth = 7;

  localparam logic [3:0] RegIcctrl = 4'h0;
  localparam int unsigned CtrlLock = 0;
  localparam int unsigned CtrlEnable = 1;

  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [EntryCodeWidth-1:0] entry_code_t;
  typedef logic [DataCodeWidth-1:0] data_code_t;

  typedef enum logic [1:0] {
    StSweep,  // invalidating every set, no lookups
    StRun,
    StRefill  // a line on the bus, then written in free cycles
  } state_e;

  // What the oldest word waiting behind a refill is held for
  typedef enum logic [1:0] {
    HoldNone,  // only an older word
    HoldData,  // a beat of the line being refilled
    HoldWrite  // the line written
  } hold_e;

  localparam int unsigned ReplayDepth = 2;

  // ---------------------------------------------------------------------------
  // ICCTRL
  // ---------------------------------------------------------------------------
  logic [1:0] ctrl_q;
  logic ctrl_par_q;
  logic ctrl_bad;
  logic ctrl_selected;
  logic ctrl_write;
  logic lock;
  logic enable;

  assign ctrl_selected = mmr_req_i.valid && mmr_req_i.addr[15:4] == MmrCacheBase[15:4] &&
      mmr_req_i.addr[3:0] == RegIcctrl;

  // Privilege is checked by the MPU, and a pair finds nothing above ICCTRL
  logic unused_user;

  assign unused_user = ^{mmr_req_i.user, mmr_req_i.pair, mmr_req_i.wdata_hi};

  always_comb begin
    mmr_rsp_o = '0;
    if (ctrl_selected) begin
      mmr_rsp_o.rdata = word_t'(ctrl_q);
    end
  end

  assign ctrl_write = ctrl_selected && mmr_req_i.write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q     <= '0;
      ctrl_par_q <= 1'b0;
    end else if (ctrl_write) begin
      ctrl_q     <= mmr_req_i.wdata[1:0];
      ctrl_par_q <= ^mmr_req_i.wdata[1:0];
    end
  end

  hii_cfg_check #(
      .ENTRIES(1),
      .ARRAY  (ArrIcctrl),
      .BASE   (MmrCacheBase)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .parity_error_i(config_parity_error(word_t'(ctrl_q), ctrl_par_q)),
      .write_i       (ctrl_write),
      .bad_o         (ctrl_bad),
      .event_o       (cfg_event_o)
  );

  // A bad ICCTRL acts as disabled and unlocked
  assign lock   = ctrl_q[CtrlLock] && !ctrl_bad;
  assign enable = ctrl_q[CtrlEnable] && !ctrl_bad;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  state_e state_q, state_d;
  index_t sweep_index_q, sweep_index_d;
  logic inval_pending_q, inval_pending_d;

  // lookup pipeline
  logic lookup_open_q, lookup_open_d;  // lookups may be granted
  logic s1_valid_q;
  logic s1_replay_q;  // the lookup is a waiting word made again
  logic s1_reported_q;  // and it has reported a code error already
  logic s1_redo_q;  // the lookup refetches a reported code error, no answer
  word_addr_t s1_addr_q;
  logic s1_user_q;
  logic [ReplayDepth-1:0] replay_valid_q, replay_valid_d;  // entry 0 oldest
  word_addr_t [ReplayDepth-1:0] replay_addr_q, replay_addr_d;
  logic [ReplayDepth-1:0] replay_user_q, replay_user_d;
  logic [ReplayDepth-1:0] replay_reported_q, replay_reported_d;  // its code error reported
  hold_e replay_hold_q, replay_hold_d;  // of entry 0
  ifetch_rsp_t rsp_q, rsp_d;
  err_event_t event_q, event_d;

  // miss and refill
  word_addr_t miss_addr_q, miss_addr_d;
  logic miss_user_q, miss_user_d;
  logic victim_q, victim_d;
  logic owed_q, owed_d;  // the missed word is to be answered from the first beat
  entry_code_t [Ways-1:0] clean_code_q, clean_code_d;  // entries as read, broken ones invalid
  logic install_q, install_d;
  logic req_pending_q, req_pending_d;
  logic [1:0] beats_q, beats_d;
  logic [LineWords-1:0] word_pending_q, word_pending_d;
  logic [LineWords-1:0][31:0] line_q, line_d;
  logic line_err_q, line_err_d;
  logic victim_last_q, victim_last_d;  // the refilled line is the latest use of its set
  logic [Ways-1:0] miss_tag_bad_q, miss_tag_bad_d;  // tag errors of the set already reported
  logic [Sets-1:0] lru_q, lru_d;  // way to replace next

  // code error reported beside a refill, still to be refetched
  logic redo_valid_q, redo_valid_d;
  logic redo_tag_q, redo_tag_d;  // a tag error, held by the whole set
  word_addr_t redo_addr_q, redo_addr_d;
  logic redo_user_q, redo_user_d;

  // ---------------------------------------------------------------------------
  // LOOKUP ISSUE
  // ---------------------------------------------------------------------------
  // Words that wait beside a refill are made again in grant order before fetch is granted
  // again, each once the cause of its wait is gone. A cancel drops them and every answer
  // still due, and a cancelled word that misses starts no refill. Fetch is granted beside a
  // refill whenever its missed word is not owed.
  //
  // A code error reported beside a refill is looked up once more in the run state after the
  // replays, without an answer, because fetch may cancel the word that found it. That lookup
  // refetches the line if the error is still there.
  logic held_free;
  logic replay_ready;
  logic issue_redo;
  logic issue_fetch;
  logic issue_replay;
  logic lookup;
  word_addr_t lookup_addr;
  logic lookup_user;
  logic sweep_start;

  always_comb begin
    unique case (replay_hold_q)
      HoldNone: held_free = 1'b1;
      HoldData: held_free = beats_q == 2'd2;
      default:  held_free = 1'b0;
    endcase
  end

  assign replay_ready = replay_valid_q[0] && !s1_valid_q &&
      (state_q == StRun || state_q == StRefill && !owed_q && held_free);
  assign issue_redo = state_q == StRun && redo_valid_q && !s1_redo_q && !replay_valid_q[0] &&
      !inval_pending_q;
  assign fetch_gnt_o = lookup_open_q && !replay_valid_q[0] && !issue_redo && !inval_pending_q &&
      !inval_i;
  assign issue_fetch = fetch_gnt_o && fetch_req_i.valid;
  assign issue_replay = replay_ready && !fetch_cancel_i;
  assign lookup = issue_fetch || issue_replay || issue_redo;
  assign sweep_start = state_q == StRun && inval_pending_q && !s1_valid_q && !replay_valid_q[0];
  // A word left to be made again after the line write still holds up every younger one, so
  // fetch is told until its lookup, also in the run state
  assign fetch_wait_o = state_q == StRefill && owed_q || replay_valid_q[0];

  always_comb begin
    lookup_addr = fetch_req_i.addr[PcWidth-1:2];
    lookup_user = fetch_user_i;
    if (issue_replay) begin
      lookup_addr = replay_addr_q[0];
      lookup_user = replay_user_q[0];
    end else if (issue_redo) begin
      lookup_addr = redo_addr_q;
      lookup_user = redo_user_q;
    end
  end

  index_t s1_index;
  tag_t   s1_tag;
  index_t miss_index;
  tag_t   miss_tag;

  assign s1_index = s1_addr_q[OffsetWidth+:IndexWidth];
  assign s1_tag = s1_addr_q[WordAddrWidth-1-:TagWidth];
  assign miss_index = miss_addr_q[OffsetWidth+:IndexWidth];
  assign miss_tag = miss_addr_q[WordAddrWidth-1-:TagWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q    <= 1'b0;
      s1_replay_q   <= 1'b0;
      s1_reported_q <= 1'b0;
      s1_redo_q     <= 1'b0;
    end else begin
      s1_valid_q    <= lookup;
      s1_replay_q   <= issue_replay;
      s1_reported_q <= issue_replay && replay_reported_q[0];
      s1_redo_q     <= issue_redo;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup) begin
      s1_addr_q <= lookup_addr;
      s1_user_q <= lookup_user;
    end
  end

  // ---------------------------------------------------------------------------
  // ARRAYS
  // ---------------------------------------------------------------------------
  // One tag row holds both ways' entries, so every tag write gives both
  logic tag_req;
  logic tag_we;
  index_t tag_addr;
  logic [Ways-1:0][EntryCodeWidth-1:0] tag_wdata;
  logic [Ways-1:0][EntryCodeWidth-1:0] tag_rdata;
  logic [Ways-1:0] data_req;
  logic [Ways-1:0] data_we;
  logic [RowWidth-1:0] data_addr;
  data_code_t data_wdata;
  data_code_t [Ways-1:0] data_rdata;

  hii_sram_sp #(
      .DEPTH(Sets),
      .WIDTH(Ways * EntryCodeWidth)
  ) u_tag (
      .clk_i     (clk_i),
      .ram_rst_ni(ram_rst_ni),
      .req_i     (tag_req),
      .we_i      (tag_we),
      .addr_i    (tag_addr),
      .wdata_i   (tag_wdata),
      .rdata_o   (tag_rdata)
  );

  for (genvar way = 0; way < Ways; way++) begin : gen_way
    hii_sram_sp #(
        .DEPTH(Sets * LineWords),
        .WIDTH(DataCodeWidth)
    ) u_data (
        .clk_i     (clk_i),
        .ram_rst_ni(ram_rst_ni),
        .req_i     (data_req[way]),
        .we_i      (data_we[way]),
        .addr_i    (data_addr),
        .wdata_i   (data_wdata),
        .rdata_o   (data_rdata[way])
    );
  end

  // ---------------------------------------------------------------------------
  // LOOKUP CHECK
  // ---------------------------------------------------------------------------
  logic [Ways-1:0] tag_bad;
  logic [Ways-1:0] match;
  logic hit_way;
  logic data_fault;
  logic lookup_hit;
  logic code_error;
  logic evaluate;
  logic victim;
  logic [SyndromeWidth-1:0] tag_syndrome;
  logic [SyndromeWidth-1:0] data_syndrome;

  hii_icache_check #(
      .TAG_WIDTH        (TagWidth),
      .ENTRY_CHECK_WIDTH(EntryCheckWidth),
      .DATA_CHECK_WIDTH (DataCheckWidth),
      .SYNDROME_WIDTH   (SyndromeWidth)
  ) u_lookup_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (s1_valid_q),
      .tag_rdata_i    (tag_rdata),
      .data_rdata_i   (data_rdata),
      .tag_i          (s1_tag),
      .enable_i       (enable),
      .lock_i         (lock),
      .lru_i          (lru_q[s1_index]),
      .tag_bad_o      (tag_bad),
      .match_o        (match),
      .hit_way_o      (hit_way),
      .data_fault_o   (data_fault),
      .lookup_hit_o   (lookup_hit),
      .code_error_o   (code_error),
      .victim_o       (victim),
      .tag_syndrome_o (tag_syndrome),
      .data_syndrome_o(data_syndrome)
  );

  assign evaluate = s1_valid_q && state_q == StRun;

  // ---------------------------------------------------------------------------
  // LOOKUP BESIDE A REFILL
  // ---------------------------------------------------------------------------
  // A word of the line is answered from the refill's own data once its beat has arrived and
  // every beat so far answered OKAY. The missed word looked up again before the first beat
  // is owed once more. A hit in the victim way of the set may read a half-written line, so
  // it waits for the line like a miss or a code error, and only a lookup in the run state
  // starts a refill.
  logic beside;
  logic s1_in_line;
  logic s1_arrived;
  logic older_waits;
  logic claim;
  logic from_line;
  logic victim_hit;
  logic beside_hit;
  logic array_hit;  // answered from the arrays

  assign beside = s1_valid_q && !s1_redo_q && state_q == StRefill;
  assign s1_in_line = s1_addr_q[WordAddrWidth-1:OffsetWidth] ==
      miss_addr_q[WordAddrWidth-1:OffsetWidth];
  assign s1_arrived = s1_addr_q[1] == miss_addr_q[1] ? beats_q != 2'd0 : beats_q == 2'd2;
  assign older_waits = owed_q || !s1_replay_q && replay_valid_q[0];
  assign claim = beside && s1_addr_q == miss_addr_q && beats_q == 2'd0 && !older_waits &&
      !fetch_cancel_i;
  assign from_line = beside && s1_in_line && s1_arrived && install_q && enable && !line_err_q &&
      !older_waits;
  assign victim_hit = s1_index == miss_index && match[victim_q];
  assign beside_hit = beside && !s1_in_line && lookup_hit && !victim_hit && !older_waits;
  assign array_hit = evaluate && lookup_hit || beside_hit;

  // Every lookup reports the code error it finds, also one beside a refill that waits for the
  // line, which may be cancelled or find its entry overwritten by the line write before it is
  // made again. The word made again does not report it a second time. A word that waits only
  // behind an older one reports on its second lookup, after the older word has refetched the
  // line, except for a tag error of the set being refilled, which the line write overwrites
  // and which is reported once per refill.
  //
  // An error that the line write does not mend is held for the lookup after the refill, one
  // at a time. While one is held, a word beside the refill that finds another error waits
  // unreported and reports on its second lookup, and every lookup of the held error reports
  // nothing.
  logic in_miss_set;
  logic [Ways-1:0] new_tag_bad;
  logic redo_match;
  logic overwritten;
  logic redo_room;
  logic report_tag;
  logic report_data;
  logic hold_redo;

  assign in_miss_set = s1_index == miss_index;
  assign new_tag_bad = tag_bad & ~(in_miss_set ? miss_tag_bad_q : '0);
  assign redo_match = redo_valid_q && (redo_tag_q ?
      s1_index == redo_addr_q[OffsetWidth+:IndexWidth] : s1_addr_q == redo_addr_q);
  assign overwritten = install_q && in_miss_set && (|tag_bad || match[victim_q]);
  assign redo_room = !redo_valid_q || overwritten;
  assign report_tag = enable && !s1_reported_q && !redo_match && (evaluate && |tag_bad ||
      beside && |new_tag_bad && (in_miss_set || !older_waits && redo_room));
  assign report_data = enable && !s1_reported_q && !redo_match && !(|tag_bad) && data_fault &&
      (evaluate || beside && !s1_in_line && !older_waits && redo_room);

  // The tag write mends a tag error of its set even after an error response, the line write
  // a victim word only when the line is installed.
  assign hold_redo = beside && (report_tag || report_data) && !redo_valid_q &&
      !(install_q && in_miss_set && |tag_bad);

  hold_e s1_hold;

  always_comb begin
    if (older_waits) begin
      s1_hold = HoldNone;
    end else if (s1_in_line && !s1_arrived && install_q && enable && !line_err_q) begin
      s1_hold = HoldData;
    end else begin
      s1_hold = HoldWrite;
    end
  end

  // ---------------------------------------------------------------------------
  // REFILL
  // ---------------------------------------------------------------------------
  // The burst starts at the half holding the missed word. A line without error responses
  // is written one word per free cycle once both beats are in, and its tag with the last
  // word. After an error the row is written back as read, with broken entries invalid. No
  // lookup beside the refill reads the victim way of the set, so the order of these writes
  // is free, and until they are done the line answers from its own data.
  logic beat;
  logic first_beat;
  logic beat_half;
  logic array_free;
  logic data_write;
  logic last_write;  // no word or one word left to write
  offset_t write_word;
  logic line_done;
  logic tag_install;
  entry_code_t new_code;
  entry_code_t victim_code;

  assign beat = refill_rsp_i.valid;
  assign first_beat = beats_q == 2'd0;
  assign beat_half = first_beat ? miss_addr_q[1] : !miss_addr_q[1];
  assign array_free = !issue_fetch && !replay_ready;
  assign data_write = state_q == StRefill && |word_pending_q && array_free;
  assign last_write = (word_pending_q & (word_pending_q - LineWords'(1))) == '0;
  assign line_done = state_q == StRefill && beats_q == 2'd2 && last_write && array_free &&
      !s1_valid_q;
  assign tag_install = line_done && install_q;

  always_comb begin
    write_word = '0;
    for (int word = LineWords - 1; word >= 0; word--) begin
      if (word_pending_q[word]) begin
        write_word = offset_t'(word);
      end
    end
  end

  hii_secded_enc #(
      .DATA_WIDTH (EntryWidth),
      .CHECK_WIDTH(EntryCheckWidth)
  ) u_new_enc (
      .data_i({1'b1, miss_tag}),
      .code_o(new_code)
  );

  hii_secded_enc #(
      .DATA_WIDTH (32),
      .CHECK_WIDTH(DataCheckWidth)
  ) u_write_enc (
      .data_i(line_q[write_word]),
      .code_o(data_wdata)
  );

  assign victim_code = line_err_q ? clean_code_q[victim_q] : new_code;

  always_comb begin
    tag_wdata = '0;
    if (state_q == StRefill) begin
      tag_wdata[victim_q]  = victim_code;
      tag_wdata[!victim_q] = clean_code_q[!victim_q];
    end
  end

  assign refill_req_o = '{
          valid: state_q == StRefill && req_pending_q,
          addr: AxiProgBase | axi_addr_t'({miss_addr_q[WordAddrWidth-1:1], 3'b000}),
          user: miss_user_q
      };

  // ---------------------------------------------------------------------------
  // ARRAY PORTS
  // ---------------------------------------------------------------------------
  // Only the grant and the request valid steer the fetch address onto the arrays. Writes take
  // the cycles that no lookup uses.
  index_t held_index;
  logic [RowWidth-1:0] held_row;

  always_comb begin
    held_index = miss_index;
    held_row   = {miss_index, write_word};
    if (replay_ready) begin
      held_index = replay_addr_q[0][OffsetWidth+:IndexWidth];
      held_row   = replay_addr_q[0][RowWidth-1:0];
    end else if (issue_redo) begin
      held_index = redo_addr_q[OffsetWidth+:IndexWidth];
      held_row   = redo_addr_q[RowWidth-1:0];
    end else if (state_q == StSweep) begin
      held_index = sweep_index_q;
    end
  end

  always_comb begin
    tag_req   = lookup || state_q == StSweep || tag_install;
    tag_we    = state_q == StSweep || tag_install;
    tag_addr  = issue_fetch ? fetch_req_i.addr[2+OffsetWidth+:IndexWidth] : held_index;
    data_addr = issue_fetch ? fetch_req_i.addr[2+:RowWidth] : held_row;
    for (int way = 0; way < Ways; way++) begin
      data_we[way]  = data_write && victim_q == 1'(way);
      data_req[way] = lookup || data_we[way];
    end
  end

  // ---------------------------------------------------------------------------
  // NEXT STATE
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d           = state_q;
    sweep_index_d     = sweep_index_q;
    inval_pending_d   = state_q != StSweep && !sweep_start && (inval_pending_q || inval_i);
    replay_valid_d    = fetch_cancel_i ? '0 : replay_valid_q;
    replay_addr_d     = replay_addr_q;
    replay_user_d     = replay_user_q;
    replay_reported_d = replay_reported_q;
    replay_hold_d     = fetch_cancel_i ? HoldNone : replay_hold_q;
    rsp_d             = '0;
    event_d           = '0;
    miss_addr_d       = miss_addr_q;
    miss_user_d       = miss_user_q;
    victim_d          = victim_q;
    owed_d            = owed_q && !fetch_cancel_i;
    clean_code_d      = clean_code_q;
    install_d         = install_q;
    req_pending_d     = req_pending_q;
    beats_d           = beats_q;
    word_pending_d    = word_pending_q;
    line_d            = line_q;
    line_err_d        = line_err_q;
    victim_last_d     = victim_last_q;
    miss_tag_bad_d    = miss_tag_bad_q;
    lru_d             = lru_q;
    redo_valid_d      = redo_valid_q;
    redo_tag_d        = redo_tag_q;
    redo_addr_d       = redo_addr_q;
    redo_user_d       = redo_user_q;

    if (issue_replay) begin
      replay_valid_d   = {1'b0, replay_valid_q[ReplayDepth-1:1]};
      replay_addr_d[0] = replay_addr_q[1];
      replay_user_d[0] = replay_user_q[1];
      replay_reported_d[0] = replay_reported_q[1];
      replay_hold_d    = HoldNone;
    end

    unique case (state_q)
      StSweep: begin
        sweep_index_d = sweep_index_q + index_t'(1);
        if (32'(sweep_index_q) == Sets - 1) begin
          state_d = StRun;
        end
      end

      StRun: begin
        if (sweep_start) begin
          state_d = StSweep;
          sweep_index_d = '0;
        end
        if (evaluate && !lookup_hit && (!fetch_cancel_i && !s1_redo_q || code_error)) begin
          state_d     = StRefill;
          miss_addr_d = s1_addr_q;
          miss_user_d = s1_user_q;
          victim_d    = victim;
          for (int way = 0; way < Ways; way++) begin
            clean_code_d[way] = tag_bad[way] ? '0 : tag_rdata[way];
          end
          owed_d         = !fetch_cancel_i && !s1_redo_q;
          install_d      = enable;
          req_pending_d  = 1'b1;
          beats_d        = '0;
          word_pending_d = '0;
          line_err_d     = 1'b0;
          victim_last_d  = 1'b1;
          miss_tag_bad_d = tag_bad;
        end
      end
      StRefill: begin
        if (beside && in_miss_set) begin
          miss_tag_bad_d = miss_tag_bad_q | tag_bad;
        end
        // a waiting word made again goes back to the head, a new one to the tail
        if (from_line) begin
          rsp_d = '{
              valid: !fetch_cancel_i,
              data: line_q[s1_addr_q[OffsetWidth-1:0]],
              err: FetchOk
          };
          victim_last_d = 1'b1;
        end else if (beside_hit) begin
          if (s1_index == miss_index) begin
            victim_last_d = 1'b0;
          end
        end else if (claim) begin
          owed_d = 1'b1;
          victim_last_d = 1'b1;
        end else if (beside && !fetch_cancel_i && s1_replay_q) begin
          replay_valid_d   = {replay_valid_q[0], 1'b1};
          replay_addr_d[1] = replay_addr_q[0];
          replay_user_d[1] = replay_user_q[0];
          replay_reported_d[1] = replay_reported_q[0];
          replay_addr_d[0] = s1_addr_q;
          replay_user_d[0] = s1_user_q;
          replay_reported_d[0] = s1_reported_q || report_tag || report_data;
          replay_hold_d    = s1_hold;
        end else if (beside && !fetch_cancel_i) begin
          replay_valid_d[replay_valid_q[0]] = 1'b1;
          replay_addr_d[replay_valid_q[0]] = s1_addr_q;
          replay_user_d[replay_valid_q[0]] = s1_user_q;
          replay_reported_d[replay_valid_q[0]] = s1_reported_q || report_tag || report_data;
          if (!replay_valid_q[0]) begin
            replay_hold_d = s1_hold;
          end
        end
        if (refill_req_o.valid && refill_ready_i) begin
          req_pending_d = 1'b0;
        end
        if (data_write) begin
          word_pending_d[write_word] = 1'b0;
        end
        if (beat) begin
          beats_d = beats_q + 2'd1;
          line_d[{beat_half, 1'b0}] = refill_rsp_i.data[31:0];
          line_d[{beat_half, 1'b1}] = refill_rsp_i.data[63:32];
          line_err_d = line_err_q || refill_rsp_i.err;
          if (!first_beat && install_q && !line_err_d) begin
            word_pending_d = '1;
          end
        end
        if (beat && first_beat) begin
          owed_d = 1'b0;
        end
        if (beat && first_beat && (owed_q || claim)) begin
          rsp_d = '{
              valid: !fetch_cancel_i,
              data: miss_addr_q[0] ? refill_rsp_i.data[63:32] : refill_rsp_i.data[31:0],
              err: refill_rsp_i.err ? FetchBus : FetchOk
          };
        end
        if (line_done) begin
          state_d = StRun;
          if (install_q && !line_err_q && victim_last_q) begin
            lru_d[miss_index] = !victim_q;
          end
        end
      end

      default: state_d = StSweep;
    endcase

    if (array_hit && !s1_redo_q) begin
      rsp_d = '{valid: !fetch_cancel_i, data: data_rdata[hit_way][31:0], err: FetchOk};
      lru_d[s1_index] = !hit_way;
    end

    // a lookup of the held error in the run state refetches it if it is still there
    if (hold_redo) begin
      redo_valid_d = 1'b1;
      redo_tag_d   = report_tag;
      redo_addr_d  = s1_addr_q;
      redo_user_d  = s1_user_q;
    end else if (evaluate && redo_match || sweep_start) begin
      redo_valid_d = 1'b0;
    end
    if (report_tag) begin
      event_d = '{
          valid: 1'b1,
          array: ArrTag,
          kind: ErrCorrected,
          bank: '0,
          addr: {s1_addr_q, 2'b00},
          syndrome: tag_syndrome
      };
    end else if (report_data) begin
      event_d = '{
          valid: 1'b1,
          array: ArrData,
          kind: ErrCorrected,
          bank: '0,
          addr: {s1_addr_q, 2'b00},
          syndrome: data_syndrome
      };
    end

    lookup_open_d = state_d == StRun || state_d == StRefill && !owed_d;
  end

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= StSweep;
      sweep_index_q     <= '0;
      inval_pending_q   <= 1'b0;
      lookup_open_q     <= 1'b0;
      replay_valid_q    <= '0;
      replay_reported_q <= '0;
      replay_hold_q     <= HoldNone;
      rsp_q             <= '0;
      event_q           <= '0;
      owed_q            <= 1'b0;
      install_q         <= 1'b0;
      req_pending_q     <= 1'b0;
      beats_q           <= '0;
      word_pending_q    <= '0;
      line_err_q        <= 1'b0;
      victim_last_q     <= 1'b0;
      miss_tag_bad_q    <= '0;
      lru_q             <= '0;
      redo_valid_q      <= 1'b0;
    end else begin
      state_q           <= state_d;
      sweep_index_q     <= sweep_index_d;
      inval_pending_q   <= inval_pending_d;
      lookup_open_q     <= lookup_open_d;
      replay_valid_q    <= replay_valid_d;
      replay_reported_q <= replay_reported_d;
      replay_hold_q     <= replay_hold_d;
      rsp_q             <= rsp_d;
      event_q           <= event_d;
      owed_q            <= owed_d;
      install_q         <= install_d;
      req_pending_q     <= req_pending_d;
      beats_q           <= beats_d;
      word_pending_q    <= word_pending_d;
      line_err_q        <= line_err_d;
      victim_last_q     <= victim_last_d;
      miss_tag_bad_q    <= miss_tag_bad_d;
      lru_q             <= lru_d;
      redo_valid_q      <= redo_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    replay_addr_q <= replay_addr_d;
    replay_user_q <= replay_user_d;
    miss_addr_q   <= miss_addr_d;
    miss_user_q   <= miss_user_d;
    victim_q      <= victim_d;
    clean_code_q  <= clean_code_d;
    line_q        <= line_d;
    redo_tag_q    <= redo_tag_d;
    redo_addr_q   <= redo_addr_d;
    redo_user_q   <= redo_user_d;
  end

  assign fetch_rsp_o = rsp_q;
  assign err_event_o = event_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic unused_fetch_addr;

  assign unused_fetch_addr = ^fetch_req_i.addr[1:0];

  `HII_ASSERT_INIT(SizeSupported_A,
                   ICACHE_KB >= 4 && ICACHE_KB <= 16 && (ICACHE_KB & (ICACHE_KB - 1)) == 0)
  `HII_ASSERT(FetchInRange_A, issue_fetch |-> fetch_req_i.addr >= ExtProgBase, clk_i, rst_ni)
  `HII_ASSERT(NoLookupOutsideRun_A, lookup |-> state_q == StRun || state_q == StRefill && !owed_q,
              clk_i, rst_ni)
  `HII_ASSERT(WriteInFreeCycle_A, data_write || tag_install |-> !lookup, clk_i, rst_ni)
  `HII_ASSERT(WriteAfterLine_A, |word_pending_q |-> beats_q == 2'd2 && install_q && !line_err_q,
              clk_i, rst_ni)
  `HII_ASSERT(OwedBeforeBeat_A, owed_q |-> state_q == StRefill && beats_q == 2'd0, clk_i, rst_ni)
  `HII_ASSERT(RunLookupFresh_A, evaluate |-> !replay_valid_q[0] || s1_replay_q, clk_i, rst_ni)
  `HII_ASSERT(ReplayOrder_A, replay_valid_q[1] |-> replay_valid_q[0], clk_i, rst_ni)
  `HII_ASSERT(NoLookupBehindReplay_A, issue_replay |-> !s1_valid_q, clk_i, rst_ni)
  `HII_ASSERT(BeatExpected_A, beat |-> state_q == StRefill && !req_pending_q && beats_q < 2'd2,
              clk_i, rst_ni)
  `HII_ASSERT(BeatLast_A, beat |-> refill_rsp_i.last == (beats_q == 2'd1), clk_i, rst_ni)
  `HII_ASSERT(RefillHold_A, refill_req_o.valid && !refill_ready_i |=> refill_req_o.valid && $stable
                            (refill_req_o), clk_i, rst_ni)
  `HII_ASSERT(OneAnswer_A, $onehot0({from_line, beside_hit, beat && first_beat && owed_q, claim}),
              clk_i, rst_ni)
  `HII_ASSERT(ReplayRoom_A, s1_valid_q && state_q == StRefill |-> !replay_valid_q[1], clk_i, rst_ni)
  `HII_ASSERT(NoGrantWhileSweeping_A, state_q == StSweep |-> !fetch_gnt_o, clk_i, rst_ni)
  `HII_ASSERT(WriteProgress_A,
              state_q == StRefill && replay_valid_q[0] && replay_hold_q == HoldWrite |-> array_free,
              clk_i, rst_ni)
  `HII_ASSERT(InvalNoGrant_A, inval_pending_q |-> !issue_fetch, clk_i, rst_ni)
  `HII_ASSERT(RedoAlone_A, issue_redo |-> !issue_fetch && !issue_replay, clk_i, rst_ni)
  `HII_ASSERT(RedoSilent_A,
              s1_redo_q && state_q == StRun |=> !fetch_rsp_o.valid && !err_event_o.valid, clk_i,
              rst_ni)
  `HII_ASSERT_KNOWN(GrantKnown_A, {fetch_gnt_o, fetch_rsp_o.valid, refill_req_o.valid}, clk_i,
                    rst_ni)
  `HII_COVER(Replay_C, issue_replay, clk_i, rst_ni)
  `HII_COVER(TagError_C, event_q.valid && event_q.array == ArrTag, clk_i, rst_ni)
  `HII_COVER(DataError_C, event_q.valid && event_q.array == ArrData, clk_i, rst_ni)
  `HII_COVER(RefillError_C, line_done && line_err_q, clk_i, rst_ni)
  `HII_COVER(InvalDuringRefill_C, inval_i && state_q == StRefill, clk_i, rst_ni)
  `HII_COVER(CancelOwed_C, fetch_cancel_i && fetch_wait_o, clk_i, rst_ni)
  `HII_COVER(BesideHit_C, beside_hit && !fetch_cancel_i, clk_i, rst_ni)
  `HII_COVER(FromLine_C, from_line && !fetch_cancel_i, clk_i, rst_ni)
  `HII_COVER(Claim_C, claim, clk_i, rst_ni)
  `HII_COVER(VictimWait_C, beside && victim_hit && !s1_in_line, clk_i, rst_ni)
  `HII_COVER(WriteDeferred_C, data_write && $past(lookup), clk_i, rst_ni)
  `HII_COVER(TwoReplays_C, replay_valid_q[1], clk_i, rst_ni)
  `HII_COVER(RedoRefill_C, evaluate && s1_redo_q && code_error, clk_i, rst_ni)
  `HII_COVER(RedoFull_C, beside && code_error && redo_valid_q && !redo_match, clk_i, rst_ni)

endmodule
