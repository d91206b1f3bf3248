// Prints every fetch request that the ITCM grants, with the cycle of the bench's trace.

module fetch_monitor (
    input logic                 clk_i,
    input logic                 rst_ni,
    input hii_pkg::ifetch_req_t fetch_req_i,
    input logic                 fetch_gnt_o
);

  bit show_fetch;

  initial show_fetch = $test$plusargs("fetch_trace");

  // The request is sampled mid-cycle, and that cycle ends at the bench's next count
  always @(negedge clk_i) begin
    if (show_fetch && rst_ni && fetch_req_i.valid && fetch_gnt_o) begin
      $display("fetch %0d: addr=%06h", tb_top.cycle + 1, fetch_req_i.addr);
    end
  end

endmodule

bind hii_itcm fetch_monitor u_fetch_monitor (
    .clk_i,
    .rst_ni,
    .fetch_req_i,
    .fetch_gnt_o
);
