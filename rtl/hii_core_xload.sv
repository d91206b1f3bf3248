// External loads of the R packet, write-buffer space of the W packet and the entry flush of both.
`include "hii_assert.svh"

module hii_core_xload
  import hii_pkg::*;
  import hii_core_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  stage_vec_t  hold_i,
    input  stage_vec_t  flush_i,
    input  packet_t     r_pkt_i,
    input  packet_t     x_pkt_i,
    input  packet_t     w_pkt_i,
    // verilator lint_on UNUSEDSIGNAL
    input  fault_e      r_fault_i,          // R packet after the flow checks
    input  logic        r_uncorrectable_i,
    input  logic        x_advance_i,
    input  logic        w_commit_i,
    // external data unit
    output xld_req_t    xld_req_o,
    input  xld_rsp_t    xld_rsp_i,
    input  logic        xmem_idle_i,
    input  xst_free_t   xst_free_i,
    output logic        xld_keep_o,
    output kept_level_t xld_keep_level_o,
    output xld_commit_t xld_commit_o,
    // answers of the R packet
    output logic        ext_wait_o,         // R has external reads to finish
    output xld_data_t   ext_data_o,
    output logic        ext_abort_o,
    output logic        ext_err_o,
    output logic        ext_parity_o,       // the error answer was an XPAGE parity refusal
    output logic        w_space_o,          // W waits for write-buffer space
    // entry flush
    input  logic        wait_take_i,
    input  kept_level_t wait_level_i,
    output logic        wait_ready_o,
    output pc_t         wait_pc_o,
    output logic        wait_flush_o
);

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic in_ext(input daddr_t addr);
    return addr >= ExtDataBase;
  endfunction

  // Stores of a packet into the external window
  function automatic xst_free_t ext_stores(input packet_t pkt);
    return xst_free_t'(pkt.wr_e.valid && in_ext(pkt.wr_e.addr)) +
        xst_free_t'(pkt.wr_f.valid && in_ext(pkt.wr_f.addr));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // EXTERNAL LOADS
  // ---------------------------------------------------------------------------
  // The packet issues its external reads in b, c, d order once no older packet is in X or W
  // and the write buffer is idle. The hold comes from the flops of what is still to load, so
  // the last answer costs one cycle in R.
  localparam int unsigned ReadPorts = 3;

  logic      [ReadPorts-1:0] r_ext_need;
  logic      [ReadPorts-1:0] r_ext_done_q;
  logic      [ReadPorts-1:0] r_ext_pending;
  logic      [ReadPorts-1:0] r_ext_next;
  xld_data_t                 r_ext_data_q;
  logic                      r_ext_err_q;
  logic                      r_ext_parity_q;
  logic                      r_ext_abort_q;
  logic                      r_ext_wait;
  logic                      r_ext_clean;
  memop_t    [ReadPorts-1:0] r_reads;
  daddr_t                    r_ext_addr;
  logic                      r_ext_wide;

  always_comb begin
    r_reads = {r_pkt_i.rd_d, r_pkt_i.rd_c, r_pkt_i.rd_b};
    for (int unsigned port = 0; port < ReadPorts; port++) begin
      r_ext_need[port] = r_pkt_i.valid && r_pkt_i.fault == FaultNone &&
          r_reads[port].valid && in_ext(r_reads[port].addr);
    end
    r_ext_pending = r_ext_need & ~r_ext_done_q;
    r_ext_next = r_ext_pending & (~r_ext_pending + ReadPorts'(1));
    r_ext_addr = '0;
    r_ext_wide = 1'b0;
    for (int unsigned port = 0; port < ReadPorts; port++) begin
      if (r_ext_next[port]) begin
        r_ext_addr = r_reads[port].addr;
        r_ext_wide = r_reads[port].wide;
      end
    end
  end

  assign r_ext_wait  = |r_ext_pending;
  assign r_ext_clean = r_fault_i == FaultNone && !r_uncorrectable_i;

  always_comb begin
    xld_req_o = '0;
    xld_req_o.valid = r_ext_wait && r_ext_clean && !x_pkt_i.valid && !w_pkt_i.valid && xmem_idle_i;
    xld_req_o.pc = r_pkt_i.pc;
    xld_req_o.addr = r_ext_addr;
    xld_req_o.wide = r_ext_wide;
    xld_req_o.user = r_pkt_i.user;
  end

  // A faulted packet stops loading, and an error answer ends the packet's loads. The stop
  // is kept as a fault, because a DMA write can replace the uncorrectable word meanwhile.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ext_done_q   <= '0;
      r_ext_err_q    <= 1'b0;
      r_ext_parity_q <= 1'b0;
      r_ext_abort_q  <= 1'b0;
    end else if (!hold_i[StR] || flush_i[StR]) begin
      r_ext_done_q   <= '0;
      r_ext_err_q    <= 1'b0;
      r_ext_parity_q <= 1'b0;
      r_ext_abort_q  <= 1'b0;
    end else if (r_ext_wait && !r_ext_clean) begin
      r_ext_done_q  <= r_ext_need;
      r_ext_abort_q <= 1'b1;
    end else if (xld_rsp_i.valid) begin
      r_ext_done_q <= xld_rsp_i.err ? r_ext_need : r_ext_done_q | r_ext_next;
      r_ext_err_q <= xld_rsp_i.err;
      r_ext_parity_q <= xld_rsp_i.err && xld_rsp_i.parity;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < ReadPorts; port++) begin
      if (xld_rsp_i.valid && r_ext_next[port]) begin
        r_ext_data_q[port] <= xld_rsp_i.data;
      end
    end
  end

  assign ext_wait_o = r_ext_wait;
  assign ext_data_o = r_ext_data_q;
  assign ext_abort_o = r_ext_abort_q;
  assign ext_err_o = r_ext_err_q;
  assign ext_parity_o = r_ext_parity_q;

  // ---------------------------------------------------------------------------
  // WRITE-BUFFER SPACE
  // ---------------------------------------------------------------------------
  // The X packet's external stores are counted against the free entries less what W may
  // post in the same cycle, so the W hold starts from a flop. While W waits, the count is
  // taken again every cycle. A packet that cannot post all its stores writes nothing.
  logic      w_space_d;
  logic      w_space_q;
  xst_free_t x_ext_stores;
  xst_free_t w_ext_stores;

  assign x_ext_stores = ext_stores(x_pkt_i);
  assign w_ext_stores = w_pkt_i.valid ? ext_stores(w_pkt_i) : '0;

  always_comb begin
    w_space_d = 1'b0;
    if (flush_i[StW]) begin
      w_space_d = 1'b0;
    end else if (x_advance_i) begin
      w_space_d = x_ext_stores + w_ext_stores > xst_free_i;
    end else if (hold_i[StW]) begin
      w_space_d = w_ext_stores > xst_free_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_space_q <= 1'b0;
    end else begin
      w_space_q <= w_space_d;
    end
  end

  assign w_space_o = w_space_q;

  // ---------------------------------------------------------------------------
  // ENTRY FLUSH OF A WAITING PACKET
  // ---------------------------------------------------------------------------
  // An interrupt entry may flush a packet that waits in R for a load or in W for buffer
  // space, with the level that keeps the load's answer. Only the oldest packet in flight
  // counts. The replay makes a register-window read of the flushed packet again, which is
  // harmless: the flush frees a pending semaphore take, and CYC_LO and STALL_LO latch again.
  logic wait_in_r;
  logic wait_in_w;
  logic x_w_empty;

  assign x_w_empty = !x_pkt_i.valid && !w_pkt_i.valid;
  assign wait_in_w = w_pkt_i.valid && w_space_q;
  assign wait_in_r = r_ext_wait && x_w_empty;
  assign wait_ready_o = wait_in_w || wait_in_r;
  assign wait_pc_o = wait_in_w ? w_pkt_i.pc : r_pkt_i.pc;

  assign wait_flush_o = wait_take_i && (r_ext_wait || w_pkt_i.valid && w_space_q);
  assign xld_keep_o = wait_flush_o && r_ext_wait;
  assign xld_keep_level_o = wait_level_i;

  // ---------------------------------------------------------------------------
  // COMMITS FOR KEPT ANSWERS
  // ---------------------------------------------------------------------------
  always_comb begin
    xld_commit_o = '0;
    if (w_commit_i) begin
      xld_commit_o.packet = w_pkt_i.flow.kind != FlowEntry;
      xld_commit_o.entry  = w_pkt_i.flow.kind == FlowEntry;
      xld_commit_o.reti   = w_pkt_i.flow.kind == FlowReti;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HII_ASSERT(ExtLoadNotFlushed_A, xld_req_o.valid && !xld_keep_o |-> !flush_i[StR], clk_i, rst_ni)

endmodule
