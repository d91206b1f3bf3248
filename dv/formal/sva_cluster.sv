// Concurrent forms of the semaphore properties, bound into formal_cluster.
module sva_cluster #(
    parameter int unsigned SEMS = 8
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [SEMS-1:0] one_holder_i,
    input logic [SEMS-1:0] state_agrees_i,
    input logic [SEMS-1:0] flush_frees_i,
    input logic [SEMS-1:0] core0_first_i,
    input logic [SEMS-1:0] reads_quiet_i,
    input logic [SEMS-1:0] flushed_i,
    input logic [SEMS-1:0] contested_i
);

  int unsigned failures = 0;

  // verilator lint_off SYNCASYNCNET
  OneHolder_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &one_holder_i)
  else begin
    failures++;
    $error("OneHolder_A");
  end

  StateAgrees_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &state_agrees_i)
  else begin
    failures++;
    $error("StateAgrees_A");
  end

  FlushFrees_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &flush_frees_i)
  else begin
    failures++;
    $error("FlushFrees_A");
  end

  CoreZeroFirst_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &core0_first_i)
  else begin
    failures++;
    $error("CoreZeroFirst_A");
  end

  BusReadsQuiet_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &reads_quiet_i)
  else begin
    failures++;
    $error("BusReadsQuiet_A");
  end

  FlushedTake_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |flushed_i);

  Contested_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |contested_i);
  // verilator lint_on SYNCASYNCNET

endmodule

bind formal_cluster sva_cluster #(
    .SEMS(Sems)
) u_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .one_holder_i  (one_holder),
    .state_agrees_i(state_agrees),
    .flush_frees_i (flush_frees),
    .core0_first_i (core0_first),
    .reads_quiet_i (reads_quiet),
    .flushed_i     (flushed_q),
    .contested_i   (read[0] & read[CORES-1])
);
