// Debug ahead of DMA on the DMA-side port of a tightly coupled memory.
`include "hii_assert.svh"

module hii_dbg_arb
  import hii_pkg::*;
#(
    parameter int unsigned DEPTH = 4  // accesses in flight in the memory
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  tcm_req_t dbg_req_i,
    output logic     dbg_ready_o,
    output tcm_rsp_t dbg_rsp_o,
    input  tcm_req_t dma_req_i,
    output logic     dma_ready_o,
    output tcm_rsp_t dma_rsp_o,
    output tcm_req_t mem_req_o,
    input  logic     mem_ready_i,
    input  tcm_rsp_t mem_rsp_i,
    output logic     mem_keep_o
);

  localparam int unsigned PtrWidth = $clog2(DEPTH);

  // ---------------------------------------------------------------------------
  // REQUEST
  // ---------------------------------------------------------------------------
  // A DMA request that loses stays valid at its own port and is taken later. The memory
  // keeps its starvation count while the DMA request waits, so the wait of a debug access
  // that went ahead counts towards the DMA bound.
  logic take;

  assign mem_req_o   = dbg_req_i.valid ? dbg_req_i : dma_req_i;
  assign dbg_ready_o = mem_ready_i && dbg_req_i.valid;
  assign dma_ready_o = mem_ready_i && !dbg_req_i.valid;
  assign take        = mem_req_o.valid && mem_ready_i;
  assign mem_keep_o  = dma_req_i.valid && !dma_ready_o;

  // ---------------------------------------------------------------------------
  // RESPONSE ROUTING
  // ---------------------------------------------------------------------------
  // The memory answers in order of acceptance
  logic [DEPTH-1:0] owner_dbg_q;
  logic [PtrWidth-1:0] push_ptr_q;
  logic [PtrWidth-1:0] pop_ptr_q;
  logic [PtrWidth:0] count_q;
  logic head_dbg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_dbg_q <= '0;
      push_ptr_q  <= '0;
      pop_ptr_q   <= '0;
      count_q     <= '0;
    end else begin
      if (take) begin
        owner_dbg_q[push_ptr_q] <= dbg_req_i.valid;
        push_ptr_q              <= push_ptr_q + 1'b1;
      end
      if (mem_rsp_i.valid) begin
        pop_ptr_q <= pop_ptr_q + 1'b1;
      end
      count_q <= count_q + (PtrWidth + 1)'(take) - (PtrWidth + 1)'(mem_rsp_i.valid);
    end
  end

  assign head_dbg = owner_dbg_q[pop_ptr_q];

  always_comb begin
    dbg_rsp_o       = mem_rsp_i;
    dbg_rsp_o.valid = mem_rsp_i.valid && head_dbg;
    dma_rsp_o       = mem_rsp_i;
    dma_rsp_o.valid = mem_rsp_i.valid && !head_dbg;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HII_ASSERT_INIT(DepthPowerOfTwo_A, DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
  `HII_ASSERT(OwnerRoom_A, take |-> 32'(count_q) < DEPTH || mem_rsp_i.valid, clk_i, rst_ni)
  `HII_ASSERT(ResponseExpected_A, mem_rsp_i.valid |-> count_q != '0, clk_i, rst_ni)
  `HII_ASSERT(DmaHeldWhileLosing_A, dma_req_i.valid && !dma_ready_o |=> dma_req_i.valid, clk_i,
              rst_ni)
  `HII_ASSERT_KNOWN(ReadyKnown_A, {dbg_ready_o, dma_ready_o}, clk_i, rst_ni)
  `HII_COVER(DmaWaitsForDebug_C, dma_req_i.valid && dbg_req_i.valid, clk_i, rst_ni)

endmodule
