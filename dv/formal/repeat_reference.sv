// Repeat rules of the instruction set, applied to each dispatched packet and compared with the design.
module repeat_reference
  import hii_pkg::*;
  import hii_core_pkg::*;
#(
    parameter int unsigned PACKET_BYTES = 2,
    parameter bit          COVER        = 1'b0,
    parameter int unsigned COUNT_WIDTH  = 2,
    parameter bit          RESTORE      = 1'b0   // restores break the pass counts, so skip them
) (
    input logic clk_i,
    input logic rst_ni,
    // packet dispatched from D and its program slot
    input logic dispatch_i,
    input pc_t pc_i,
    input logic [1:0] kind_i,  // 0 plain, 1 rpt, 2 rptb
    input logic [COUNT_WIDTH-1:0] count_i,
    input pc_t last_i,  // rptb: address of the body's last packet
    // what the design did
    input fault_e fault_i,
    input pc_t next_pc_i,
    input logic repeat_i,  // the queue keeps the packet for another run
    input logic rpt_active_i,  // rpt state after the packet
    input logic [7:0] rptc_i,
    input loop_level_t [1:0] level_i,  // block-repeat levels before the packet
    input logic rpt_now_i,  // rpt state before the packet
    input logic [7:0] rptc_now_i,
    // entries, returns and restores
    input logic entry_i,  // the dispatch is an entry pseudo-packet
    input logic ret_i,  // the dispatch is a ret
    input logic free_next_i,  // a branch, return or entry, whose next address is not checked
    input word_t frame_cfct_i,  // cfct that a ret reloads from its frame
    input logic restore_i,  // the state takes restore_state_i instead of the dispatch
    input flow_state_t restore_state_i,
    // reference state for the harness
    output logic repeat_o,
    output logic [1:0] level_active_o,
    output flow_state_t state_o  // repeat state and cfct after the dispatched packet
);

  localparam int unsigned PassWidth = COUNT_WIDTH + 1;
  localparam logic [1:0] KindRpt = 2'd1;
  localparam logic [1:0] KindRptb = 2'd2;

  typedef struct packed {
    logic  active;
    word_t count;   // passes left after the current one
    pc_t   start;
    pc_t   last;
  } level_t;

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  logic ref_rpt_q;
  logic [7:0] ref_rptc_q;
  level_t [1:0] ref_level_q;
  logic ref_rpt_d;
  logic [7:0] ref_rptc_d;
  level_t [1:0] ref_level_d;
  word_t ref_cfct_q;
  word_t ref_cfct_d;
  logic ref_repeat;
  pc_t ref_next;

  always_comb begin
    logic looped;
    ref_rpt_d = ref_rpt_q;
    ref_rptc_d = ref_rptc_q;
    ref_level_d = ref_level_q;
    ref_cfct_d = ref_cfct_q;
    ref_repeat = ref_rpt_q && ref_rptc_q != '0 && !entry_i;
    ref_next = pc_i + pc_t'(PACKET_BYTES);
    looped = 1'b0;
    if (entry_i) begin
      // an entry saves the flags and count in cfct and ends every level
      ref_cfct_d = '0;
      ref_cfct_d[CfctRptcLsb+:8] = ref_rptc_q;
      ref_cfct_d[CfctRptAct] = ref_rpt_q;
      ref_cfct_d[CfctRptb0Act] = ref_level_q[0].active;
      ref_cfct_d[CfctRptb1Act] = ref_level_q[1].active;
      ref_rpt_d = 1'b0;
      ref_level_d[0].active = 1'b0;
      ref_level_d[1].active = 1'b0;
    end else if (ref_repeat) begin
      ref_rptc_d = ref_rptc_q - 8'd1;
      ref_next   = pc_i;
    end else begin
      ref_rpt_d = 1'b0;
      // loop-back at the last packet, level 1 first
      if (ref_level_q[1].active && pc_i == ref_level_q[1].last) begin
        if (ref_level_q[1].count != '0) begin
          ref_level_d[1].count = ref_level_q[1].count - 16'd1;
          ref_next = ref_level_q[1].start;
          looped = 1'b1;
        end else begin
          ref_level_d[1].active = 1'b0;
        end
      end
      if (!looped && ref_level_q[0].active && pc_i == ref_level_q[0].last) begin
        if (ref_level_q[0].count != '0) begin
          ref_level_d[0].count = ref_level_q[0].count - 16'd1;
          ref_next = ref_level_q[0].start;
        end else begin
          ref_level_d[0].active = 1'b0;
        end
      end
      if (kind_i == KindRpt) begin
        ref_rpt_d  = 1'b1;
        ref_rptc_d = 8'(count_i);
      end
      if (kind_i == KindRptb) begin
        ref_level_d[ref_level_q[0].active] = '{
            active: 1'b1,
            count: word_t'(count_i),
            start: pc_i + pc_t'(PACKET_BYTES),
            last: last_i
        };
      end
      if (ret_i) begin
        ref_rptc_d = ref_cfct_q[CfctRptcLsb+:8];
        ref_rpt_d = ref_cfct_q[CfctRptAct];
        ref_level_d[0].active = ref_cfct_q[CfctRptb0Act];
        ref_level_d[1].active = ref_cfct_q[CfctRptb1Act];
        ref_cfct_d = frame_cfct_i;
      end
    end
  end

  always_comb begin
    state_o = '0;
    state_o.rpt_active = ref_rpt_d;
    state_o.rptc = ref_rptc_d;
    state_o.cfct = ref_cfct_d;
    for (int unsigned level = 0; level < 2; level++) begin
      state_o.level[level] = '{
          active: ref_level_d[level].active,
          brc: ref_level_d[level].count,
          rsa: ref_level_d[level].start,
          rea: ref_level_d[level].last
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_rpt_q   <= 1'b0;
      ref_rptc_q  <= '0;
      ref_level_q <= '0;
      ref_cfct_q  <= '0;
    end else if (restore_i) begin
      ref_rpt_q  <= restore_state_i.rpt_active;
      ref_rptc_q <= restore_state_i.rptc;
      ref_cfct_q <= restore_state_i.cfct;
      for (int unsigned level = 0; level < 2; level++) begin
        ref_level_q[level] <= '{
            active: restore_state_i.level[level].active,
            count: restore_state_i.level[level].brc,
            start: restore_state_i.level[level].rsa,
            last: restore_state_i.level[level].rea
        };
      end
    end else if (dispatch_i) begin
      ref_rpt_q   <= ref_rpt_d;
      ref_rptc_q  <= ref_rptc_d;
      ref_level_q <= ref_level_d;
      ref_cfct_q  <= ref_cfct_d;
    end
  end

  assign repeat_o = ref_repeat;
  assign level_active_o = {ref_level_q[1].active, ref_level_q[0].active};

  // ---------------------------------------------------------------------------
  // PASS COUNTERS
  // ---------------------------------------------------------------------------
  // Runs of the packet under rpt, and passes of each block-repeat level counted
  // at the last run of its first packet
  logic rpt_watch_q;
  pc_t rpt_pc_q;
  logic [8:0] rpt_runs_q;
  logic [8:0] rpt_total_q;
  logic [1:0][PassWidth-1:0] passes_q;
  logic [1:0][PassWidth-1:0] total_q;
  logic [1:0] level_was_q;
  logic rpt_left;  // a dispatch away from the packet under rpt

  assign rpt_left = rpt_watch_q && dispatch_i && pc_i != rpt_pc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_watch_q <= 1'b0;
      rpt_pc_q    <= '0;
      rpt_runs_q  <= '0;
      rpt_total_q <= '0;
      passes_q    <= '0;
      total_q     <= '0;
      level_was_q <= '0;
    end else begin
      level_was_q <= {level_i[1].active, level_i[0].active};
      if (dispatch_i) begin
        if (!ref_repeat && kind_i == KindRpt) begin
          rpt_watch_q <= 1'b1;
          rpt_pc_q    <= pc_i + pc_t'(PACKET_BYTES);
          rpt_runs_q  <= '0;
          rpt_total_q <= 9'(count_i) + 9'd1;
        end else if (rpt_watch_q && pc_i == rpt_pc_q) begin
          rpt_runs_q <= rpt_runs_q + 9'd1;
        end else begin
          rpt_watch_q <= 1'b0;
        end
        for (int unsigned level = 0; level < 2; level++) begin
          if (!ref_repeat && kind_i == KindRptb && ref_level_q[0].active == 1'(level)) begin
            passes_q[level] <= '0;
            total_q[level]  <= PassWidth'(count_i) + PassWidth'(1);
          end else if (ref_level_q[level].active && pc_i == ref_level_q[level].start &&
                       !ref_repeat) begin
            passes_q[level] <= passes_q[level] + PassWidth'(1);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      // a legal program never faults
      assert (!dispatch_i || fault_i == FaultNone);
      // next packet, repeat and counters as the instruction set gives them
      if (dispatch_i) begin
        assert (free_next_i || next_pc_i == ref_next);
        assert (repeat_i == ref_repeat);
        assert (rpt_active_i == ref_rpt_d);
        assert (!ref_rpt_d || rptc_i == ref_rptc_d);
      end
      for (int unsigned level = 0; level < 2; level++) begin
        assert (level_i[level].active == ref_level_q[level].active);
        if (ref_level_q[level].active) begin
          assert (level_i[level].count == ref_level_q[level].count);
          assert (level_i[level].start == ref_level_q[level].start);
          assert (level_i[level].last == ref_level_q[level].last);
        end
      end
      assert (rpt_now_i == ref_rpt_q);
      assert (!ref_rpt_q || rptc_now_i == ref_rptc_q);
    end
    if (rst_ni && !RESTORE) begin
      for (int unsigned level = 0; level < 2; level++) begin
        if (ref_level_q[level].active) begin
          // never above the loaded count, so never wrapped
          assert (32'(level_i[level].count) < 32'(total_q[level]));
          assert (passes_q[level] <= total_q[level]);
        end
        // a level ends after exactly count + 1 passes
        if (level_was_q[level] && !level_i[level].active) begin
          assert (passes_q[level] == total_q[level]);
        end
      end
      // the packet under rpt runs exactly count + 1 times, and nothing else
      // is dispatched while it repeats
      if (rpt_watch_q) begin
        assert (rpt_runs_q <= rpt_total_q);
        if (rpt_left) begin
          assert (rpt_runs_q == rpt_total_q);
        end
      end
      if (ref_rpt_q) begin
        assert (rpt_watch_q && rpt_runs_q + 9'(ref_rptc_q) + 9'd1 == rpt_total_q);
        assert (!dispatch_i || pc_i == rpt_pc_q);
      end else if (rpt_watch_q) begin
        assert (rpt_runs_q == rpt_total_q);
      end
      if (COVER) begin
        cover (rpt_left && rpt_total_q >= 9'd3);
        cover (level_was_q[0] && !level_i[0].active && total_q[0] >= PassWidth'(2));
        cover (level_was_q[1] && !level_i[1].active && level_i[0].active && total_q[1] >= PassWidth'(2));
        cover (dispatch_i && rpt_now_i && level_i[0].active && pc_i == level_i[0].last &&
               !repeat_i);
      end
      // each pass of a level starts at its first packet
      for (int unsigned level = 0; level < 2; level++) begin
        if (ref_level_q[level].active) begin
          assert (32'(passes_q[level]) + 32'(ref_level_q[level].count) + 1 == 32'(total_q[level]) ||
                  32'(passes_q[level]) + 32'(ref_level_q[level].count) == 32'(total_q[level]));
          if (32'(passes_q[level]) + 32'(ref_level_q[level].count) + 1 == 32'(total_q[level]) &&
              dispatch_i && !ref_repeat) begin
            assert (pc_i == ref_level_q[level].start);
          end
        end
      end
    end
  end
`endif

endmodule
