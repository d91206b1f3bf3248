// Concurrent forms of the debug and DMA properties, bound into formal_dbg.
module sva_dbg (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       dbg_valid_i,
    input logic       dbg_ready_i,
    input logic       dbg_rsp_valid_i,
    input logic       dma_valid_i,
    input logic       dma_ready_i,
    input logic       dma_rsp_valid_i,
    input logic       core_stores_i,    // the bench lets the core store in W
    input logic [4:0] dbg_waited_i,
    input logic [4:0] dma_waited_i,
    input logic [1:0] dbg_during_i
);

  int unsigned failures = 0;

  // verilator lint_off SYNCASYNCNET
  // Requests that meet: debug first, and the DMA request that loses holds
  DebugFirst_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_valid_i |-> !dma_ready_i)
  else begin
    failures++;
    $error("DebugFirst_A");
  end

  DebugResponse_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dbg_valid_i && dbg_ready_i |-> ##2 dbg_rsp_valid_i && !dma_rsp_valid_i)
  else begin
    failures++;
    $error("DebugResponse_A");
  end

  DmaResponse_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_valid_i && dma_ready_i |-> ##2 dma_rsp_valid_i && !dbg_rsp_valid_i)
  else begin
    failures++;
    $error("DmaResponse_A");
  end

  NoStrayResponse_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ##2 dbg_rsp_valid_i || dma_rsp_valid_i |->
      $past(
      dbg_valid_i && dbg_ready_i || dma_valid_i && dma_ready_i, 2
  ))
  else begin
    failures++;
    $error("NoStrayResponse_A");
  end

  // Requests that meet: a request that has waited 8 cycles takes the bank, DMA after the
  // debug accesses that went ahead
  DebugBound_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_stores_i)
      dbg_valid_i && !dbg_ready_i |-> dbg_waited_i < 5'd8)
  else begin
    failures++;
    $error("DebugBound_A");
  end

  DmaBound_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_stores_i)
      dma_valid_i && !dma_ready_i |->
      32'(dma_waited_i) < 8 + 32'(dbg_during_i) + 32'(dbg_valid_i && dbg_ready_i))
  else begin
    failures++;
    $error("DmaBound_A");
  end

  DmaAfterDebug_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      dma_valid_i && dbg_valid_i && dbg_ready_i ##1 dma_ready_i);
  // verilator lint_on SYNCASYNCNET

endmodule

bind formal_dbg sva_dbg u_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .dbg_valid_i    (dbg_req_i.valid),
    .dbg_ready_i    (dbg_ready),
    .dbg_rsp_valid_i(dbg_rsp.valid),
    .dma_valid_i    (dma_req_i.valid),
    .dma_ready_i    (dma_ready),
    .dma_rsp_valid_i(dma_rsp.valid),
    .core_stores_i  (CORE_STORES),
    .dbg_waited_i   (dbg_waited_q),
    .dma_waited_i   (dma_waited_q),
    .dbg_during_i   (dbg_during_q)
);
