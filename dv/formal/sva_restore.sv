// Concurrent forms of the repeat-state restore properties, bound into formal_restore.
module sva_restore (
    input logic clk_i,
    input logic rst_ni,
    input logic restore_q_i,
    input logic [3:0] cause_q_i,
    input logic spec_restored_i,
    input logic com_matches_i,
    input logic cfct_pending_i,
    input logic cfct_matches_i,
    input logic entry_dispatch_i,
    input logic take_under_hold_i,  // a take while W holds its packet
    input logic entry_passes_i  // an entry in AC1 while older packets wait in AC2 to W
);

  int unsigned failures = 0;

  // verilator lint_off SYNCASYNCNET
  RestoredState_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restore_q_i |-> spec_restored_i)
  else begin
    failures++;
    $error("RestoredState_A after cause %b", cause_q_i);
  end

  CommittedState_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) com_matches_i)
  else begin
    failures++;
    $error("CommittedState_A");
  end

  SavedFlags_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cfct_pending_i |-> cfct_matches_i)
  else begin
    failures++;
    $error("SavedFlags_A");
  end

  for (genvar cause = 0; cause < 4; cause++) begin : gen_cause
    Restore_C :
    cover property (@(posedge clk_i) disable iff (!rst_ni) cause_q_i[cause]);
  end

  EntryDispatch_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entry_dispatch_i);

  TakeUnderHold_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_under_hold_i);

  EntryPasses_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entry_passes_i);
  // verilator lint_on SYNCASYNCNET

endmodule

bind formal_restore sva_restore u_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .restore_q_i      (restore_q),
    .cause_q_i        (cause_q),
    .spec_restored_i  (spec_restored),
    .com_matches_i    (com_matches),
    .cfct_pending_i   (cfct_pending),
    .cfct_matches_i   (cfct_matches),
    .entry_dispatch_i (d_dispatch && d_entry),
    .take_under_hold_i(take_under_hold),
    .entry_passes_i   (entry_passes)
);
