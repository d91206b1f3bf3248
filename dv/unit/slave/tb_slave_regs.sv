// Register bus model: plain 16-bit registers behind a grant that the core can withhold.
module tb_slave_regs (
    input  logic              clk_i,
    input  hii_pkg::mmr_req_t req_i,
    output logic              gnt_o,
    output hii_pkg::mmr_rsp_t rsp_o
);

  localparam int unsigned First = 'h8000;
  localparam int unsigned Count = 'h400;

  logic [15:0] regs_q[Count];

  // core use of the bus, in percent of cycles and as runs of busy cycles
  int unsigned p_busy = 0;
  int unsigned max_run = 1;
  int unsigned run_left = 0;
  logic core_busy_q = 1'b0;

  function automatic logic [15:0] init_value(int unsigned addr);
    int unsigned value;
    value = addr * 32'h2545_F491;
    return 16'(value ^ (value >> 16));
  endfunction

  initial begin
    for (int unsigned index = 0; index < Count; index++) begin
      regs_q[index] = init_value(First + index);
    end
  end

  function automatic logic [15:0] peek(int unsigned addr);
    return regs_q[addr-First];
  endfunction

  function automatic logic in_range(logic [15:0] addr);
    return 32'(addr) >= First && 32'(addr) < First + Count;
  endfunction

  function automatic int unsigned index_of(logic [15:0] addr);
    return 32'(addr) - First;
  endfunction

  always_comb begin
    gnt_o = req_i.valid && !core_busy_q;
    rsp_o = '0;
    if (gnt_o && !req_i.write && in_range(req_i.addr)) begin
      rsp_o.rdata = regs_q[index_of(req_i.addr)];
    end
  end

  always @(posedge clk_i) begin
    if (gnt_o && req_i.write && in_range(req_i.addr)) begin
      regs_q[index_of(req_i.addr)] <= req_i.wdata;
    end
    if (run_left > 0) begin
      run_left <= run_left - 1;
    end else if ($urandom_range(99) < p_busy) begin
      core_busy_q <= 1'b1;
      run_left <= $urandom_range(max_run - 1);
    end else begin
      core_busy_q <= 1'b0;
    end
  end

endmodule
