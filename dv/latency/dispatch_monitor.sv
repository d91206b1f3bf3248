// Prints every packet that D dispatches and every cycle in which W keeps its packet.

module dispatch_monitor
  import hii_pkg::*;
  import hii_core_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       d_dispatch,
    input packet_t    d_pkt,
    input side_t      d_side,
    input stage_vec_t hold,
    input packet_t    w_pkt
);

  bit show_dispatch;
  bit show_hold;

  initial begin
    show_dispatch = $test$plusargs("dispatch_trace");
    show_hold = $test$plusargs("whold_trace");
  end

  // Sampled mid-cycle and numbered, as the fetch monitor does, by the edge that ends the cycle
  always @(negedge clk_i) begin
    if (rst_ni && show_dispatch && d_dispatch) begin
      $display("dispatch %0d: pc=%06h entry=%0d", tb_top.cycle + 1, d_pkt.pc,
               d_side.entry != EntryNone);
    end
    if (rst_ni && show_hold && w_pkt.valid && hold[StW]) begin
      $display("whold %0d", tb_top.cycle + 1);
    end
  end

endmodule

bind hii_core dispatch_monitor u_dispatch_monitor (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .d_dispatch(d_dispatch),
    .d_pkt     (d_pkt),
    .d_side    (d_side),
    .hold      (hold),
    .w_pkt     (pkt_q[StW])
);
