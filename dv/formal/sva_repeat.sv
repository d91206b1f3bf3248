// Concurrent forms of the repeat-counter properties, bound into repeat_reference.
module sva_repeat
  import hii_pkg::*;
  import hii_core_pkg::*;
#(
    parameter int unsigned PASS_WIDTH = 3,
    parameter bit          RESTORE    = 1'b0
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              dispatch_i,
    input pc_t                               pc_i,
    input fault_e                            fault_i,
    input pc_t                               next_pc_i,
    input logic                              free_next_i,
    input logic                              repeat_i,
    input logic                              rpt_active_i,
    input logic        [7:0]                 rptc_i,
    input loop_level_t [1:0]                 level_i,
    input logic                              rpt_now_i,
    input logic        [7:0]                 rptc_now_i,
    input logic                              ref_repeat_i,
    input pc_t                               ref_next_i,
    input logic                              ref_rpt_d_i,
    input logic        [7:0]                 ref_rptc_d_i,
    input logic                              ref_rpt_i,
    input logic        [7:0]                 ref_rptc_i,
    input logic        [1:0]                 ref_active_i,
    input word_t       [1:0]                 ref_count_i,
    input pc_t         [1:0]                 ref_start_i,
    input pc_t         [1:0]                 ref_last_i,
    input logic        [1:0][PASS_WIDTH-1:0] passes_i,
    input logic        [1:0][PASS_WIDTH-1:0] total_i,
    input logic                              rpt_watch_i,
    input logic                              rpt_left_i,
    input pc_t                               rpt_pc_i,
    input logic        [8:0]                 rpt_runs_i,
    input logic        [8:0]                 rpt_total_i
);

  int unsigned failures = 0;

  // verilator lint_off SYNCASYNCNET
  NoFault_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_i |-> fault_i == FaultNone)
  else begin
    failures++;
    $error("NoFault_A");
  end

  NextPacket_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_i && !free_next_i |-> next_pc_i == ref_next_i)
  else begin
    failures++;
    $error("NextPacket_A");
  end

  RepeatKeepsHead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_i |-> repeat_i == ref_repeat_i)
  else begin
    failures++;
    $error("RepeatKeepsHead_A");
  end

  RptAfter_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch_i |-> rpt_active_i == ref_rpt_d_i && (!ref_rpt_d_i || rptc_i == ref_rptc_d_i))
  else begin
    failures++;
    $error("RptAfter_A");
  end

  RptNow_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rpt_now_i == ref_rpt_i && (!ref_rpt_i || rptc_now_i == ref_rptc_i))
  else begin
    failures++;
    $error("RptNow_A");
  end

  RptRuns_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RESTORE)
      rpt_watch_i |-> rpt_runs_i <= rpt_total_i && (rpt_left_i || !ref_rpt_i ->
      rpt_runs_i == rpt_total_i))
  else begin
    failures++;
    $error("RptRuns_A");
  end

  RptSamePacket_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RESTORE)
      ref_rpt_i && dispatch_i |-> pc_i == rpt_pc_i)
  else begin
    failures++;
    $error("RptSamePacket_A");
  end

  for (genvar level = 0; level < 2; level++) begin : gen_level
    LevelState_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        level_i[level].active == ref_active_i[level] && (!ref_active_i[level] ||
        level_i[level].count == ref_count_i[level] && level_i[level].start == ref_start_i[level] &&
        level_i[level].last == ref_last_i[level]))
    else begin
      failures++;
      $error("LevelState_A level %0d", level);
    end

    CountBelowLoad_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni || RESTORE)
        level_i[level].active |-> 32'(level_i[level].count) < 32'(total_i[level]) &&
        passes_i[level] <= total_i[level])
    else begin
      failures++;
      $error("CountBelowLoad_A level %0d", level);
    end

    PassesAtEnd_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni || RESTORE)
        level_i[level].active ##1 !level_i[level].active |-> passes_i[level] == total_i[level])
    else begin
      failures++;
      $error("PassesAtEnd_A level %0d", level);
    end

    LevelEnds_C :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        level_i[level].active ##1 !level_i[level].active);
  end

  NestedEnd_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      level_i[1].active && level_i[0].active ##1 !level_i[1].active && level_i[0].active);

  RptUnderLoop_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rpt_now_i && level_i[0].active && dispatch_i && !repeat_i && pc_i == level_i[0].last);
  // verilator lint_on SYNCASYNCNET

endmodule

bind repeat_reference sva_repeat #(
    .PASS_WIDTH(PassWidth),
    .RESTORE   (RESTORE)
) u_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .dispatch_i  (dispatch_i),
    .pc_i        (pc_i),
    .fault_i     (fault_i),
    .next_pc_i   (next_pc_i),
    .free_next_i (free_next_i),
    .repeat_i    (repeat_i),
    .rpt_active_i(rpt_active_i),
    .rptc_i      (rptc_i),
    .level_i     (level_i),
    .rpt_now_i   (rpt_now_i),
    .rptc_now_i  (rptc_now_i),
    .ref_repeat_i(ref_repeat),
    .ref_next_i  (ref_next),
    .ref_rpt_d_i (ref_rpt_d),
    .ref_rptc_d_i(ref_rptc_d),
    .ref_rpt_i   (ref_rpt_q),
    .ref_rptc_i  (ref_rptc_q),
    .ref_active_i({ref_level_q[1].active, ref_level_q[0].active}),
    .ref_count_i ({ref_level_q[1].count, ref_level_q[0].count}),
    .ref_start_i ({ref_level_q[1].start, ref_level_q[0].start}),
    .ref_last_i  ({ref_level_q[1].last, ref_level_q[0].last}),
    .passes_i    (passes_q),
    .total_i     (total_q),
    .rpt_watch_i (rpt_watch_q),
    .rpt_left_i  (rpt_left),
    .rpt_pc_i    (rpt_pc_q),
    .rpt_runs_i  (rpt_runs_q),
    .rpt_total_i (rpt_total_q)
);
