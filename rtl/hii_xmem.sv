// External data unit: XPAGE, the posted-store buffer and external loads with kept responses.
`include "hii_assert.svh"

module hii_xmem
  import hii_pkg::*;
  import hii_axi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // register block 0x8300..0x830F, read data in the request's cycle
    input mmr_req_t mmr_req_i,
    output mmr_rsp_t mmr_rsp_o,
    // stores posted at W, port E first
    input xst_req_t [1:0] st_req_i,
    output logic [$clog2(WriteBufferEntries+1)-1:0] st_free_o,
    output logic idle_o,
    // load of the packet in R
    input xld_req_t ld_req_i,
    output xld_rsp_t ld_rsp_o,
    input logic ld_keep_i,  // the packet in R is flushed by an entry
    input logic [$clog2(KeptLevels)-1:0] ld_keep_level_i,
    input xld_commit_t ld_commit_i,
    // AXI master sources
    output axi_load_req_t load_req_o,
    input logic load_ready_i,
    input axi_load_rsp_t load_rsp_i,
    output axi_store_req_t store_req_o,
    input logic store_ready_i,
    input axi_store_rsp_t store_rsp_i,
    // error events: posted stores from the master, merged with the loads
    input err_event_t store_err_i,
    output err_event_t err_event_o,
    // XPAGE parity
    output logic page_bad_o,
    output err_event_t cfg_event_o
);

  localparam int unsigned FreeWidth = $clog2(WriteBufferEntries + 1);
  localparam int unsigned LevelWidth = $clog2(KeptLevels);
  localparam int unsigned PtrWidth = $clog2(WriteBufferEntries);
  localparam int unsigned OffsetWidth = DataAddrWidth - 2;  // word offset in the window
  localparam int unsigned EventAddrWidth = 24;
  localparam int unsigned DepthWidth = 4;

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [DepthWidth-1:0] depth_t;

  // AXI byte address of a window word, even for a pair
  function automatic axi_addr_t window_addr(input word_t page, input offset_t offset,
                                            input logic wide);
    return AxiDataBase + axi_addr_t'({page, offset[OffsetWidth-1:1], offset[0] && !wide, 1'b0});
  endfunction

  // ---------------------------------------------------------------------------
  // XPAGE
  // ---------------------------------------------------------------------------
  // Bit 15 is not kept, so that the window stays below the program space at 0x8000_0000
  localparam word_t PageMask = 16'h7FFF;

  logic  page_selected;
  logic  page_write;
  word_t page_q;
  logic  page_par_q;
  logic  page_bad;

  assign page_selected = mmr_req_i.valid && mmr_req_i.addr == MmrXmemBase;
  assign page_write = page_selected && mmr_req_i.write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_q     <= '0;
      page_par_q <= 1'b0;
    end else if (page_write) begin
      page_q     <= mmr_req_i.wdata & PageMask;
      page_par_q <= ^(mmr_req_i.wdata & PageMask);
    end
  end

  hii_cfg_check #(
      .ENTRIES(1),
      .ARRAY  (ArrXpage),
      .BASE   (MmrXmemBase)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .parity_error_i(config_parity_error(page_q, page_par_q)),
      .write_i       (page_write),
      .bad_o         (page_bad),
      .event_o       (cfg_event_o)
  );

  assign page_bad_o = page_bad;

  always_comb begin
    mmr_rsp_o = '0;
    if (page_selected && !mmr_req_i.write) begin
      mmr_rsp_o.rdata = page_q;
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE BUFFER
  // ---------------------------------------------------------------------------
  // The head entry stays until its write response, so an empty buffer means idle.
  axi_store_req_t [WriteBufferEntries-1:0] entry_q;
  ptr_t                                    head_q;
  ptr_t                                    tail_q;
  logic           [         FreeWidth-1:0] count_q;
  logic           [         FreeWidth-1:0] free_q;
  logic                                    issued_q;
  logic           [                   1:0] push;
  logic           [         FreeWidth-1:0] push_count;
  logic                                    pop;

  assign push[0]    = st_req_i[0].valid;
  assign push[1]    = st_req_i[1].valid;
  assign push_count = FreeWidth'(push[0]) + FreeWidth'(push[1]);
  assign pop        = store_rsp_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      tail_q   <= '0;
      count_q  <= '0;
      free_q   <= FreeWidth'(WriteBufferEntries);
      issued_q <= 1'b0;
    end else begin
      tail_q  <= tail_q + ptr_t'(push_count);
      count_q <= count_q + push_count - FreeWidth'(pop);
      free_q  <= free_q - push_count + FreeWidth'(pop);
      if (pop) begin
        head_q   <= head_q + ptr_t'(1);
        issued_q <= 1'b0;
      end else if (store_req_o.valid && store_ready_i) begin
        issued_q <= 1'b1;
      end
    end
  end

  // E takes the tail and F the entry after it, or the tail when E posts nothing
  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < 2; port++) begin
      if (push[port]) begin
        entry_q[tail_q+ptr_t'(port==1&&push[0])] <= '{
            valid: 1'b1,
            addr: window_addr(page_q, offset_t'(st_req_i[port].addr), st_req_i[port].wide),
            wide: st_req_i[port].wide,
            data: st_req_i[port].data,
            user: st_req_i[port].user
        };
      end
    end
  end

  always_comb begin
    store_req_o       = entry_q[head_q];
    store_req_o.valid = count_q != '0 && !issued_q;
  end

  assign st_free_o = free_q;
  assign idle_o    = count_q == '0;

  // ---------------------------------------------------------------------------
  // KEPT RESPONSES
  // ---------------------------------------------------------------------------
  // A kept answer records the entry depth of its packet. The reti that returns to that depth
  // arms it, a matching load of the replay takes it wherever it stands among the packet's
  // reads, and the next commit at that depth drops what was not taken. Entries and their
  // handlers run deeper, so they leave the armed answer alone.
  typedef struct packed {
    logic                      valid;
    depth_t                    depth;
    pc_t                       pc;
    word_t                     page;
    offset_t                   offset;
    logic                      wide;
    logic [EventAddrWidth-1:0] event_addr;
    logic [31:0]               data;
    logic                      err;
  } kept_t;

  kept_t  [    KeptLevels-1:0] kept_q;
  logic   [EventAddrWidth-1:0] kept_event_addr;
  logic   [              31:0] kept_data;
  logic                        kept_err;
  logic   [    KeptLevels-1:0] kept_match;
  logic   [    KeptLevels-1:0] kept_of_depth;
  logic                        kept_hit;
  logic                        keep_write;
  logic   [    LevelWidth-1:0] keep_level;
  kept_t                       keep_entry;
  depth_t                      depth_q;  // entries committed less retis committed
  logic                        arm_q;
  depth_t                      arm_depth_q;
  logic                        replay;
  logic                        replay_end;
  logic                        ld_accept;
  logic                        kept_take;

  assign replay = arm_q && arm_depth_q == depth_q;
  assign replay_end = replay && ld_commit_i.packet;
  assign kept_take = ld_accept && kept_hit;

  always_comb begin
    kept_hit = 1'b0;
    kept_event_addr = '0;
    kept_data = '0;
    kept_err = 1'b0;
    for (int unsigned level = 0; level < KeptLevels; level++) begin
      kept_of_depth[level] = kept_q[level].valid && kept_q[level].depth == depth_q;
      kept_match[level] = replay && kept_q[level].valid && kept_q[level].depth == depth_q &&
          kept_q[level].pc == ld_req_i.pc && kept_q[level].page == page_q && !page_bad &&
          kept_q[level].offset == offset_t'(ld_req_i.addr) && kept_q[level].wide == ld_req_i.wide;
      if (kept_match[level]) begin
        kept_hit = 1'b1;
        kept_event_addr = kept_q[level].event_addr;
        kept_data = kept_q[level].data;
        kept_err = kept_q[level].err;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_q     <= '0;
      arm_q       <= 1'b0;
      arm_depth_q <= '0;
    end else begin
      if (ld_commit_i.entry) begin
        depth_q <= depth_q + depth_t'(1);
      end else if (ld_commit_i.reti) begin
        depth_q <= depth_q - depth_t'(1);
      end
      if (ld_commit_i.reti) begin
        arm_q       <= 1'b1;
        arm_depth_q <= depth_q - depth_t'(1);
      end else if (replay_end) begin
        arm_q <= 1'b0;
      end
    end
  end

  // A replay flushed again keeps its read in flight next to the entry it has not reached yet,
  // so a keep leaves the other entries of its depth alone.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q <= '0;
    end else begin
      for (int unsigned level = 0; level < KeptLevels; level++) begin
        if (replay_end && kept_of_depth[level] || kept_take && kept_match[level]) begin
          kept_q[level].valid <= 1'b0;
        end
        if (keep_write && keep_level == LevelWidth'(level)) begin
          kept_q[level] <= keep_entry;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LOADS
  // ---------------------------------------------------------------------------
  // One load at a time. Its answer comes from the bus or, one cycle after acceptance, from
  // the kept entry it matched, and goes to the core or, when its packet was flushed, to the
  // kept entry of the flushing level.
  typedef struct packed {
    pc_t                       pc;
    word_t                     page;
    offset_t                   offset;
    logic                      wide;
    logic [EventAddrWidth-1:0] event_addr;
  } load_info_t;

  logic                           ld_busy_q;
  logic                           ld_from_kept_q;
  logic                           ld_refused_q;  // answered here for XPAGE parity
  logic                           ld_orphan_q;
  logic          [LevelWidth-1:0] ld_orphan_level_q;
  depth_t                         ld_orphan_depth_q;
  logic                           ld_orphan_drop_q;  // its replay did not come
  logic                           orphan_dropped;
  logic                           answer_flushed;
  load_info_t                     ld_info_q;
  logic          [          31:0] kept_data_q;
  logic                           kept_err_q;
  axi_load_req_t                  bus_req_q;
  logic                           answer;
  logic          [          31:0] answer_data;
  logic                           answer_err;
  xld_rsp_t                       rsp_q;
  load_info_t                     rsp_info_q;
  logic                           rsp_keep;
  logic                           answer_keep;
  axi_addr_t                      ld_addr;

  assign ld_addr = window_addr(page_q, offset_t'(ld_req_i.addr), ld_req_i.wide);
  assign ld_accept = ld_req_i.valid && !ld_busy_q && !rsp_q.valid && !ld_keep_i;

  // A refused load is never kept, so that its replay checks XPAGE again
  assign answer = ld_busy_q && (ld_from_kept_q || ld_refused_q || load_rsp_i.valid);
  assign answer_data = ld_from_kept_q ? kept_data_q : ld_refused_q ? '0 : load_rsp_i.data;
  assign answer_err = ld_from_kept_q ? kept_err_q : ld_refused_q || load_rsp_i.err;
  assign orphan_dropped = ld_orphan_q &&
      (ld_orphan_drop_q || replay_end && ld_orphan_depth_q == depth_q);
  assign answer_flushed = answer && (ld_orphan_q || ld_keep_i);
  assign answer_keep = answer_flushed && !ld_refused_q && !orphan_dropped;
  assign rsp_keep = rsp_q.valid && ld_keep_i && !rsp_q.parity;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_busy_q         <= 1'b0;
      ld_from_kept_q    <= 1'b0;
      ld_refused_q      <= 1'b0;
      ld_orphan_q       <= 1'b0;
      ld_orphan_level_q <= '0;
      ld_orphan_depth_q <= '0;
      ld_orphan_drop_q  <= 1'b0;
      bus_req_q         <= '0;
      rsp_q             <= '0;
    end else begin
      if (bus_req_q.valid && load_ready_i) begin
        bus_req_q.valid <= 1'b0;
      end
      if (ld_accept) begin
        ld_busy_q      <= 1'b1;
        ld_from_kept_q <= kept_hit;
        ld_refused_q   <= !kept_hit && page_bad;
        if (!kept_hit && !page_bad) begin
          bus_req_q <= '{valid: 1'b1, addr: ld_addr, wide: ld_req_i.wide, user: ld_req_i.user};
        end
      end else if (answer) begin
        ld_busy_q        <= 1'b0;
        ld_from_kept_q   <= 1'b0;
        ld_refused_q     <= 1'b0;
        ld_orphan_q      <= 1'b0;
        ld_orphan_drop_q <= 1'b0;
      end else if (ld_busy_q && !ld_orphan_q && ld_keep_i) begin
        ld_orphan_q       <= 1'b1;
        ld_orphan_level_q <= ld_keep_level_i;
        ld_orphan_depth_q <= depth_q;
      end else if (orphan_dropped) begin
        ld_orphan_drop_q <= 1'b1;
      end
      rsp_q <= '{
          valid: answer && !answer_flushed,
          data: answer_data,
          err: answer_err,
          parity: ld_refused_q
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (ld_accept) begin
      ld_info_q <= '{
          pc: ld_req_i.pc,
          page: page_q,
          offset: offset_t'(ld_req_i.addr),
          wide: ld_req_i.wide,
          event_addr: kept_hit ? kept_event_addr : ld_addr[EventAddrWidth:1]
      };
      kept_data_q <= kept_data;
      kept_err_q <= kept_err;
    end
    if (answer) begin
      rsp_info_q <= ld_info_q;
    end
  end

  // A response flushed in the cycle it reaches the core is kept as well
  always_comb begin
    keep_write = answer_keep || rsp_keep;
    keep_level = ld_keep_level_i;
    keep_entry = '{
        valid: 1'b1,
        depth: ld_orphan_q ? ld_orphan_depth_q : depth_q,
        pc: ld_info_q.pc,
        page: ld_info_q.page,
        offset: ld_info_q.offset,
        wide: ld_info_q.wide,
        event_addr: ld_info_q.event_addr,
        data: answer_data,
        err: answer_err
    };
    if (rsp_keep) begin
      keep_entry.pc = rsp_info_q.pc;
      keep_entry.page = rsp_info_q.page;
      keep_entry.offset = rsp_info_q.offset;
      keep_entry.wide = rsp_info_q.wide;
      keep_entry.event_addr = rsp_info_q.event_addr;
      keep_entry.data = rsp_q.data;
      keep_entry.err = rsp_q.err;
    end else if (ld_orphan_q) begin
      keep_level = ld_orphan_level_q;
    end
  end

  assign load_req_o = bus_req_q;

  always_comb begin
    ld_rsp_o = rsp_q;
    ld_rsp_o.valid = rsp_q.valid && !ld_keep_i;
  end

  // ---------------------------------------------------------------------------
  // ERROR EVENTS
  // ---------------------------------------------------------------------------
  // A store error and a load error of one cycle: the store's event goes first and the
  // load's follows in the next cycle. Neither source answers twice in two cycles.
  err_event_t load_event_q;
  logic       load_error;

  assign load_error = ld_rsp_o.valid && rsp_q.err && !rsp_q.parity;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_event_q <= '0;
    end else if (load_error) begin
      load_event_q <= '{
          valid: 1'b1,
          array: ArrAxi,
          kind: ErrLoadBus,
          bank: '0,
          addr: rsp_info_q.event_addr,
          syndrome: '0
      };
    end else if (!store_err_i.valid) begin
      load_event_q.valid <= 1'b0;
    end
  end

  assign err_event_o = store_err_i.valid ? store_err_i : load_event_q;

  // ---------------------------------------------------------------------------
  // UNUSED
  // ---------------------------------------------------------------------------
  logic unused_inputs;

  assign unused_inputs = ^{mmr_req_i.user, mmr_req_i.pair, mmr_req_i.wdata_hi, store_rsp_i.err};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HII_ASSERT(CountFree_A, count_q + free_q == FreeWidth'(WriteBufferEntries), clk_i, rst_ni)
  `HII_ASSERT(NoOverflow_A, push_count <= free_q, clk_i, rst_ni)
  `HII_ASSERT(PopOnlyIssued_A, !pop || (count_q != '0 && issued_q), clk_i, rst_ni)
  `HII_ASSERT(HeadHeld_A, store_req_o.valid && !store_ready_i |=> store_req_o.valid && $stable
                          (store_req_o), clk_i, rst_ni)
  `HII_ASSERT(StoreInWindow_A, st_req_i[0].valid |-> st_req_i[0].addr >= ExtDataBase, clk_i, rst_ni)
  `HII_ASSERT(FStoreInWindow_A, st_req_i[1].valid |-> st_req_i[1].addr >= ExtDataBase, clk_i,
              rst_ni)
  `HII_ASSERT(LoadInWindow_A, ld_req_i.valid |-> ld_req_i.addr >= ExtDataBase, clk_i, rst_ni)
  `HII_ASSERT(LoadAfterStores_A, ld_accept |-> idle_o, clk_i, rst_ni)
  `HII_ASSERT(NoStoreDuringLoad_A, !(ld_busy_q && !ld_orphan_q && push != '0), clk_i, rst_ni)
  `HII_ASSERT(LoadHeld_A, ld_busy_q && !ld_orphan_q && !ld_keep_i |-> ld_req_i.valid, clk_i, rst_ni)
  `HII_ASSERT(OneLoad_A, bus_req_q.valid |-> ld_busy_q && !ld_from_kept_q, clk_i, rst_ni)
  `HII_ASSERT(BusAnswerExpected_A,
              load_rsp_i.valid |-> ld_busy_q && !ld_from_kept_q && !ld_refused_q, clk_i, rst_ni)
  `HII_ASSERT(NoStoreOnBadPage_A, !(page_bad && push != '0), clk_i, rst_ni)
  `HII_ASSERT(RefusedNoBus_A, ld_refused_q |-> !bus_req_q.valid, clk_i, rst_ni)
  `HII_COVER(LoadRefused_C, ld_rsp_o.valid && rsp_q.parity, clk_i, rst_ni)
  `HII_ASSERT(BusReqHeld_A, load_req_o.valid && !load_ready_i |=> load_req_o.valid && $stable
                            (load_req_o), clk_i, rst_ni)
  `HII_ASSERT(KeepLevelRange_A, ld_keep_i |-> 32'(ld_keep_level_i) < KeptLevels, clk_i, rst_ni)
  `HII_ASSERT(LoadEventKept_A, !(load_error && load_event_q.valid), clk_i, rst_ni)
  `HII_ASSERT_KNOWN(ValidsKnown_A, {load_req_o.valid, store_req_o.valid, ld_rsp_o.valid,
                                    err_event_o.valid, st_free_o, idle_o}, clk_i, rst_ni)
  `HII_COVER(TwoPosts_C, push == 2'b11, clk_i, rst_ni)
  `HII_COVER(BufferFull_C, free_q == '0, clk_i, rst_ni)
  `HII_COVER(KeptAnswer_C, kept_take, clk_i, rst_ni)
  `HII_COVER(KeptDropped_C, replay_end && kept_of_depth != '0, clk_i, rst_ni)
  `HII_COVER(KeptTwoOfDepth_C, !$onehot0(kept_of_depth), clk_i, rst_ni)
  `HII_ASSERT(OneKeptMatch_A, $onehot0(kept_match), clk_i, rst_ni)
  `HII_COVER(OrphanKept_C, answer_keep && ld_orphan_q, clk_i, rst_ni)
  `HII_COVER(EventsMeet_C, store_err_i.valid && load_error, clk_i, rst_ni)

endmodule
