// Interrupt controller: line sampling, pending bits, priority offer and the running levels.
`include "hii_assert.svh"

module hii_intc
  import hii_pkg::*;
#(
    parameter int unsigned IRQ_LINES = 32,
    parameter bit          DOORBELL  = 1'b0  // doorbell line of the cluster build
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [IRQ_LINES-1:0] irq_i,  // asynchronous lines
    input logic doorbell_i = 1'b0,  // synchronous, used with DOORBELL
    input logic nmi_req_i,  // error NMI request of the error unit
    input mmr_req_t mmr_req_i,  // decoded for 0x8100..0x817F
    output mmr_rsp_t mmr_rsp_o,
    output irq_offer_t offer_o,
    input irq_answer_t answer_i,
    output logic wake_o,  // a line or the NMI wants the core awake
    output err_event_t cfg_event_o  // ICFG and DBCFG parity
);

  localparam int unsigned LineWidth = 6;  // up to 64 lines
  localparam int unsigned IndexWidth = $clog2(IRQ_LINES);
  localparam int unsigned PendWords = 4;  // IPEND registers, 16 lines each
  localparam int unsigned SlotFirstLine = 16;
  localparam int unsigned OffsetWidth = 7;

  // register offsets in the block
  localparam logic [OffsetWidth-1:0] OffPend = 7'h40;
  localparam logic [OffsetWidth-1:0] OffRun = 7'h44;  // ICTRL at 0x45 reads as zero
  localparam logic [OffsetWidth-1:0] OffDbCfg = OffsetWidth'(MmrDbCfg - MmrIntcBase);
  localparam logic [OffsetWidth-1:0] OffDbPend = OffsetWidth'(MmrDbPend - MmrIntcBase);

  // ICFG fields
  localparam int unsigned CfgEnable = 0;
  localparam int unsigned CfgEdge = 1;
  localparam int unsigned CfgPrioLsb = 4;

  typedef logic [2:0] prio_t;
  typedef logic [IRQ_LINES-1:0] lines_t;

  // ---------------------------------------------------------------------------
  // LINE SAMPLING
  // ---------------------------------------------------------------------------
  lines_t line_sync;
  lines_t line_prev_q;
  lines_t line_rise;

  hii_sync #(
      .WIDTH(IRQ_LINES)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (irq_i),
      .q_o   (line_sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_prev_q <= '0;
    end else begin
      line_prev_q <= line_sync;
    end
  end

  assign line_rise = line_sync & ~line_prev_q;

  // ---------------------------------------------------------------------------
  // REGISTER ACCESS
  // ---------------------------------------------------------------------------
  // A pair access writes the even register from wdata and the odd one from
  // wdata_hi in one cycle.
  logic   [OffsetWidth-1:0] offset;
  logic                     reg_write;
  logic                     reg_read;
  word_t  [            1:0] half_wdata;  // data for an even and an odd offset
  lines_t                   cfg_write;
  logic   [  PendWords-1:0] pend_write;
  logic                     db_cfg_write;
  logic                     db_pend_write;

  function automatic logic reg_hit(input logic [OffsetWidth-1:0] at, input logic pair,
                                   input logic [OffsetWidth-1:0] reg_offset);
    return at[OffsetWidth-1:1] == reg_offset[OffsetWidth-1:1] && (at[0] == reg_offset[0] || pair);
  endfunction

  assign offset = mmr_req_i.addr[OffsetWidth-1:0];
  assign reg_write = mmr_req_i.valid && mmr_req_i.write;
  assign reg_read = mmr_req_i.valid && !mmr_req_i.write;
  assign half_wdata[0] = mmr_req_i.wdata;
  assign half_wdata[1] = mmr_req_i.pair ? mmr_req_i.wdata_hi : mmr_req_i.wdata;

  for (genvar line = 0; line < IRQ_LINES; line++) begin : gen_cfg_write
    assign cfg_write[line] = reg_write && reg_hit(offset, mmr_req_i.pair, OffsetWidth'(line));
  end

  for (genvar word = 0; word < PendWords; word++) begin : gen_pend_write
    assign pend_write[word] = reg_write && reg_hit(
        offset, mmr_req_i.pair, OffPend + OffsetWidth'(word)
    );
  end

  assign db_cfg_write  = DOORBELL && reg_write && reg_hit(offset, mmr_req_i.pair, OffDbCfg);
  assign db_pend_write = DOORBELL && reg_write && reg_hit(offset, mmr_req_i.pair, OffDbPend);

  // ---------------------------------------------------------------------------
  // LINE CONFIGURATION
  // ---------------------------------------------------------------------------
  lines_t                 enable_q;
  lines_t                 edge_q;
  prio_t  [IRQ_LINES-1:0] prio_q;
  lines_t                 cfg_par_q;
  lines_t                 cfg_error;
  lines_t                 cfg_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q  <= '0;
      edge_q    <= '0;
      prio_q    <= '0;
      cfg_par_q <= '0;
    end else begin
      for (int unsigned line = 0; line < IRQ_LINES; line++) begin
        if (cfg_write[line]) begin
          enable_q[line] <= half_wdata[line%2][CfgEnable];
          edge_q[line] <= half_wdata[line%2][CfgEdge];
          prio_q[line] <= half_wdata[line%2][CfgPrioLsb+:3];
          cfg_par_q[line] <= ^{half_wdata[line%2][CfgEnable], half_wdata[line%2][CfgEdge],
                               half_wdata[line%2][CfgPrioLsb+:3]};
        end
      end
    end
  end

  // A line with bad parity is treated as disabled from the check's flag
  for (genvar line = 0; line < IRQ_LINES; line++) begin : gen_cfg_error
    assign cfg_error[line] = ^{enable_q[line], edge_q[line], prio_q[line], cfg_par_q[line]};
  end

  // ---------------------------------------------------------------------------
  // DOORBELL CONFIGURATION
  // ---------------------------------------------------------------------------
  // DBCFG has the fields and the parity of an ICFG register
  logic  db_enable_q;
  logic  db_edge_q;
  prio_t db_prio_q;
  logic  db_par_q;
  logic  db_cfg_error;
  logic  db_cfg_bad;
  word_t db_wdata;
  logic  db_clear_bit;

  assign db_wdata = half_wdata[OffDbCfg[0]];
  assign db_clear_bit = half_wdata[OffDbPend[0]][0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      db_enable_q <= 1'b0;
      db_edge_q   <= 1'b0;
      db_prio_q   <= '0;
      db_par_q    <= 1'b0;
    end else if (db_cfg_write) begin
      db_enable_q <= db_wdata[CfgEnable];
      db_edge_q   <= db_wdata[CfgEdge];
      db_prio_q   <= db_wdata[CfgPrioLsb+:3];
      db_par_q    <= ^{db_wdata[CfgEnable], db_wdata[CfgEdge], db_wdata[CfgPrioLsb+:3]};
    end
  end

  assign db_cfg_error = ^{db_enable_q, db_edge_q, db_prio_q, db_par_q};

  // ---------------------------------------------------------------------------
  // CONFIGURATION PARITY
  // ---------------------------------------------------------------------------
  // DBCFG is checked as the entry after the last line, and its event takes its own address,
  // which lies above every ICFG register, so the lowest address still goes first.
  localparam int unsigned CheckEntries = IRQ_LINES + 32'(DOORBELL);

  logic       [CheckEntries-1:0] check_error;
  logic       [CheckEntries-1:0] check_write;
  logic       [CheckEntries-1:0] check_bad;
  err_event_t                    check_event;

  assign check_error[IRQ_LINES-1:0] = cfg_error;
  assign check_write[IRQ_LINES-1:0] = cfg_write;
  assign cfg_bad = check_bad[IRQ_LINES-1:0];

  if (DOORBELL) begin : gen_db_check
    assign check_error[IRQ_LINES] = db_cfg_error;
    assign check_write[IRQ_LINES] = db_cfg_write;
    assign db_cfg_bad = check_bad[IRQ_LINES];

    always_comb begin
      cfg_event_o = check_event;
      if (check_event.addr == 24'(MmrIntcBase) + 24'(IRQ_LINES)) begin
        cfg_event_o.addr = 24'(MmrDbCfg);
      end
    end
  end else begin : gen_no_db_check
    logic unused_db;

    assign unused_db   = db_cfg_error;
    assign db_cfg_bad  = 1'b1;
    assign cfg_event_o = check_event;
  end

  hii_cfg_check #(
      .ENTRIES(CheckEntries),
      .ARRAY  (ArrIcfg),
      .BASE   (MmrIntcBase)
  ) u_cfg_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .parity_error_i(check_error),
      .write_i       (check_write),
      .bad_o         (check_bad),
      .event_o       (check_event)
  );

  // ---------------------------------------------------------------------------
  // PENDING BITS
  // ---------------------------------------------------------------------------
  // A rising edge in the cycle of a write-1-clear or of the line's acknowledge
  // sets the bit again, so that the new edge is entered once more.
  lines_t pend_q;
  lines_t pend_d;
  lines_t pend_clear;
  lines_t ack_line;
  logic   line_ack;

  assign line_ack = answer_i.ack && !answer_i.nmi;

  always_comb begin
    pend_clear = '0;
    ack_line   = '0;
    for (int unsigned line = 0; line < IRQ_LINES; line++) begin
      pend_clear[line] = pend_write[line/16] && half_wdata[line/16%2][line%16];
      ack_line[line]   = line_ack && 32'(answer_i.slot) == SlotFirstLine + line;
    end
    pend_d = (edge_q & ((pend_q & ~pend_clear & ~ack_line) | line_rise)) | (~edge_q & line_sync);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      pend_q <= pend_d;
    end
  end

  // The doorbell comes from a flop of the cluster registers in this clock domain, so it is
  // sampled once, without a synchronizer
  logic db_prev_q;
  logic db_pend_q;
  logic db_pend_d;
  logic db_ack;

  assign db_ack = line_ack && 32'(answer_i.slot) == DoorbellSlot;

  always_comb begin
    if (db_edge_q) begin
      db_pend_d = db_pend_q && !(db_pend_write && db_clear_bit) && !db_ack ||
          doorbell_i && !db_prev_q;
    end else begin
      db_pend_d = doorbell_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      db_prev_q <= 1'b0;
      db_pend_q <= 1'b0;
    end else if (DOORBELL) begin
      db_prev_q <= doorbell_i;
      db_pend_q <= db_pend_d;
    end
  end

  // ---------------------------------------------------------------------------
  // RUNNING LEVELS
  // ---------------------------------------------------------------------------
  // IRUN holds one bit per level entered and not yet returned from. The NMI has
  // its own flag above every level. A reti releases only what the cfct of its
  // entry names, so the return of an exception handler changes neither.
  logic [IrqLevels-1:0] run_q;
  logic [IrqLevels-1:0] run_d;
  logic [IrqLevels-1:0] run_top;  // highest set bit of run_q
  logic                 nmi_active_q;
  logic                 nmi_active_d;

  always_comb begin
    run_top = '0;
    for (int unsigned level = 0; level < IrqLevels; level++) begin
      if (run_q[level]) begin
        run_top = '0;
        run_top[level] = 1'b1;
      end
    end
  end

  always_comb begin
    run_d = run_q;
    nmi_active_d = nmi_active_q;
    if (answer_i.ack && answer_i.nmi) begin
      nmi_active_d = 1'b1;
    end else if (answer_i.ack) begin
      run_d[answer_i.level] = 1'b1;
    end else begin
      if (answer_i.end_nmi) begin
        nmi_active_d = 1'b0;
      end
      if (answer_i.end_line) begin
        run_d = run_q & ~run_top;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
      nmi_active_q <= 1'b0;
    end else begin
      run_q <= run_d;
      nmi_active_q <= nmi_active_d;
    end
  end

  // ---------------------------------------------------------------------------
  // PRIORITY SEARCH
  // ---------------------------------------------------------------------------
  // Lines are grouped by priority first, then the lowest line of the best
  // group is found. Both steps fit the cycle for 64 lines.
  lines_t                 ready;
  lines_t [IrqLevels-1:0] by_level;
  logic                   db_ready;
  logic   [IrqLevels-1:0] db_level;  // the doorbell is ready at this level
  logic   [IrqLevels-1:0] level_hit;
  logic   [IrqLevels-1:0] level_open;  // above every running level
  prio_t                  best_level;
  logic                   best_valid;
  lines_t                 best_lines;
  logic   [LineWidth-1:0] best_line;

  assign ready = pend_q & enable_q & ~cfg_bad;
  assign db_ready = db_pend_q && db_enable_q && !db_cfg_bad;

  always_comb begin
    for (int unsigned level = 0; level < IrqLevels; level++) begin
      for (int unsigned line = 0; line < IRQ_LINES; line++) begin
        by_level[level][line] = ready[line] && prio_q[line] == prio_t'(level);
      end
      db_level[level]   = db_ready && db_prio_q == prio_t'(level);
      level_open[level] = !(|(run_q >> level));
      level_hit[level]  = (|by_level[level] || db_level[level]) && level_open[level];
    end
  end

  always_comb begin
    best_valid = 1'b0;
    best_level = '0;
    for (int unsigned level = 0; level < IrqLevels; level++) begin
      if (level_hit[level]) begin
        best_valid = 1'b1;
        best_level = prio_t'(level);
      end
    end
    best_lines = by_level[best_level];
    best_line  = '0;
    for (int line = IRQ_LINES - 1; line >= 0; line--) begin
      if (best_lines[line]) begin
        best_line = LineWidth'(line);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OFFER AND WAKE
  // ---------------------------------------------------------------------------
  // The offer is one cycle behind the state it is computed from. It is
  // withdrawn for the cycle after an answer or a register write, so that an
  // acknowledged, cleared or disabled line is never offered from stale state.
  irq_offer_t offer_q;
  irq_offer_t offer_d;
  logic       offer_hold;
  logic       wake_q;

  assign offer_hold = answer_i.ack || answer_i.end_nmi || answer_i.end_line || reg_write;

  always_comb begin
    offer_d = '0;
    if (offer_hold) begin
      offer_d = '0;
    end else if (nmi_req_i && !nmi_active_q) begin
      offer_d.valid = 1'b1;
      offer_d.nmi   = 1'b1;
      offer_d.slot  = 8'(FaultNmi);
      offer_d.level = prio_t'(IrqLevels - 1);
    end else if (best_valid) begin
      // the doorbell ranks after every line of its level
      offer_d.valid = 1'b1;
      offer_d.slot  = DOORBELL && !(|best_lines) ? 8'(DoorbellSlot) :
          8'(SlotFirstLine) + 8'(best_line);
      offer_d.level = best_level;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= '0;
      wake_q  <= 1'b0;
    end else begin
      offer_q <= offer_d;
      wake_q  <= |ready || db_ready || nmi_req_i;
    end
  end

  assign offer_o = offer_q;
  assign wake_o  = wake_q;

  // ---------------------------------------------------------------------------
  // REGISTER READ
  // ---------------------------------------------------------------------------
  // The even and the odd register of a pair are read apart
  logic  [PendWords*16-1:0] pend_words;
  word_t [             1:0] rdata;

  assign pend_words = (PendWords * 16)'(pend_q);

  always_comb begin
    for (int unsigned half = 0; half < 2; half++) begin
      logic [OffsetWidth-1:0] at;
      at = offset | OffsetWidth'(half);
      rdata[half] = '0;
      if (!at[OffsetWidth-1]) begin
        if (32'(at) < IRQ_LINES) begin
          rdata[half][CfgEnable] = enable_q[at[IndexWidth-1:0]];
          rdata[half][CfgEdge] = edge_q[at[IndexWidth-1:0]];
          rdata[half][CfgPrioLsb+:3] = prio_q[at[IndexWidth-1:0]];
        end
      end else if (at[OffsetWidth-2:2] == OffPend[OffsetWidth-2:2]) begin
        rdata[half] = pend_words[16*at[1:0]+:16];
      end else if (at == OffRun) begin
        rdata[half] = {7'h00, nmi_active_q, run_q};
      end else if (DOORBELL && at == OffDbCfg) begin
        rdata[half][CfgEnable] = db_enable_q;
        rdata[half][CfgEdge] = db_edge_q;
        rdata[half][CfgPrioLsb+:3] = db_prio_q;
      end else if (DOORBELL && at == OffDbPend) begin
        rdata[half][0] = db_pend_q;
      end
    end
  end

  always_comb begin
    mmr_rsp_o = '0;
    if (reg_read) begin
      mmr_rsp_o.rdata = rdata[0];
      if (mmr_req_i.pair) begin
        mmr_rsp_o.rdata_hi = rdata[1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // UNUSED
  // ---------------------------------------------------------------------------
  logic unused_req;

  assign unused_req = ^{mmr_req_i.addr[DataAddrWidth-1:OffsetWidth], mmr_req_i.user};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HII_ASSERT_INIT(LinesRange_A, IRQ_LINES >= 8 && IRQ_LINES <= 64)
  logic offer_line_ok;
  logic ack_line_ok;

  assign offer_line_ok = 32'(offer_q.slot) >= SlotFirstLine &&
      32'(offer_q.slot) < SlotFirstLine + IRQ_LINES ||
      DOORBELL && 32'(offer_q.slot) == DoorbellSlot;
  assign ack_line_ok = 32'(answer_i.slot) >= SlotFirstLine &&
      32'(answer_i.slot) < SlotFirstLine + IRQ_LINES ||
      DOORBELL && 32'(answer_i.slot) == DoorbellSlot;

  `HII_ASSERT(OfferedLineExists_A, offer_q.valid && !offer_q.nmi |-> offer_line_ok, clk_i, rst_ni)
  `HII_ASSERT(OfferAboveRunning_A, offer_q.valid && !offer_q.nmi |-> !(|(run_q >> offer_q.level)),
              clk_i, rst_ni)
  `HII_ASSERT(NmiOfferedAlone_A, offer_q.nmi |-> offer_q.valid && !nmi_active_q, clk_i, rst_ni)
  `HII_ASSERT(AckNotEnd_A, answer_i.ack |-> !answer_i.end_nmi && !answer_i.end_line, clk_i, rst_ni)
  `HII_ASSERT(AckLineInRange_A, line_ack |-> ack_line_ok, clk_i, rst_ni)
  `HII_ASSERT(AckLevelFree_A, line_ack |-> !run_q[answer_i.level], clk_i, rst_ni)
  `HII_ASSERT(NmiAckOnRequest_A, answer_i.ack && answer_i.nmi |-> nmi_req_i, clk_i, rst_ni)
  `HII_ASSERT(OfferWakes_A, offer_q.valid |-> wake_q, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(OfferKnown_A, offer_q.valid, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(WakeKnown_A, wake_q, clk_i, rst_ni)
  `HII_COVER(EdgeOnClear_C, |(line_rise & edge_q & (pend_clear | ack_line)), clk_i, rst_ni)
  `HII_COVER(NestedLevels_C, $countones(run_q) >= 2, clk_i, rst_ni)
  `HII_COVER(NmiOverLine_C, offer_q.nmi && best_valid, clk_i, rst_ni)
  `HII_COVER(BadLinePending_C, |(pend_q & enable_q & cfg_bad), clk_i, rst_ni)

  if (DOORBELL) begin : gen_db_cover
    `HII_COVER(DoorbellAfterLine_C, db_ready && |by_level[db_prio_q], clk_i, rst_ni)
    `HII_COVER(DoorbellOffered_C, offer_q.valid && 32'(offer_q.slot) == DoorbellSlot, clk_i, rst_ni)
  end

endmodule
