// Concurrent forms of the DTCM progress and ordering properties, bound into formal_dmem.
module sva_dmem (
    input logic clk_i,
    input logic rst_ni,
    input hii_pkg::tcm_req_t ext_req_i,
    input logic ext_ready_i,
    input logic ext_rsp_valid_i,
    input logic store_after_dma_i,  // a W store lands over a DMA value accepted after it
    input logic ext_in_w_i,  // a write that is not forced is taken on a bank of a pending store
    input logic [3:0] ext_over_store_i,
    input logic w_hold_i,
    input logic w_force_i,
    input logic w_store_i,
    input logic [3:0] w_written_i,
    input logic split_done_i,  // W has made the first cycle of a split
    input logic stores_meet_i,  // E and F share a bank
    input logic [1:0] e_due_i,
    input logic [1:0] e_landed_i,
    input logic [1:0] f_due_i,
    input logic [1:0] f_landed_i
);

  int unsigned failures = 0;

  // verilator lint_off SYNCASYNCNET
  // Requests that meet: a DMA or debug request that has waited 8 cycles takes the bank
  ExtWithinBound_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ext_req_i.valid |-> ##[0:8] ext_ready_i)
  else begin
    failures++;
    $error("ExtWithinBound_A");
  end

  ReadyOnlyAsked_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ext_ready_i |-> ext_req_i.valid)
  else begin
    failures++;
    $error("ReadyOnlyAsked_A");
  end

  OneResponse_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ext_req_i.valid && ext_ready_i |-> ##2 ext_rsp_valid_i)
  else begin
    failures++;
    $error("OneResponse_A");
  end

  NoStrayResponse_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##2 ext_rsp_valid_i |-> $past(
      ext_req_i.valid && ext_ready_i, 2
  ))
  else begin
    failures++;
    $error("NoStrayResponse_A");
  end

  // Requests that meet: the core store is written first and the DMA value is kept
  StoreNotAfterDma_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !store_after_dma_i)
  else begin
    failures++;
    $error("StoreNotAfterDma_A");
  end

  DmaWaitsForStore_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ext_in_w_i)
  else begin
    failures++;
    $error("DmaWaitsForStore_A");
  end

  // Requests that meet: W with a store writes nothing in a forced cycle and holds
  ForcedHoldsW_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_force_i |-> w_hold_i == w_store_i && w_written_i == '0)
  else begin
    failures++;
    $error("ForcedHoldsW_A");
  end

  // Requests that meet: two stores of one packet to one bank take two cycles, the first
  // instruction's store first
  SplitFirstCycle_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !w_force_i && !split_done_i |-> w_hold_i == stores_meet_i &&
      (e_landed_i & e_due_i) == e_due_i && (stores_meet_i || (f_landed_i & f_due_i) == f_due_i))
  else begin
    failures++;
    $error("SplitFirstCycle_A");
  end

  SplitSecondCycle_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !w_force_i && split_done_i |-> !w_hold_i && (f_landed_i & f_due_i) == f_due_i)
  else begin
    failures++;
    $error("SplitSecondCycle_A");
  end

  Split_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) w_hold_i ##1 !w_hold_i);

  Forced_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ext_req_i.valid && !ext_ready_i [* 8] ##1 ext_ready_i);

  ForcedOverStore_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) w_force_i && |ext_over_store_i);
  // verilator lint_on SYNCASYNCNET

endmodule

bind formal_dmem sva_dmem u_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ext_req_i        (ext_req_i),
    .ext_ready_i      (ext_ready),
    .ext_rsp_valid_i  (ext_rsp.valid),
    .store_after_dma_i(store_after_dma),
    .ext_in_w_i       (ext_in_w),
    .ext_over_store_i (ext_over_store),
    .w_hold_i         (w_hold),
    .w_force_i        (w_force),
    .w_store_i        (w_store),
    .w_written_i      (w_written),
    .split_done_i     (split_done_q),
    .stores_meet_i    (stores_meet),
    .e_due_i          (store_due[0]),
    .e_landed_i       (store_landed[0]),
    .f_due_i          (store_due[1]),
    .f_landed_i       (store_landed[1])
);
