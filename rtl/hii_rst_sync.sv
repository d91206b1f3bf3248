// Reset synchronizer with synchronous release, assertion at a clk_i edge and early copies.
`include "hii_assert.svh"

module hii_rst_sync #(
    parameter bit EXTRA_STAGES = 1'b0  // the output falls at the second edge and rises two late
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic ram_rst_no,  // falls at once with rst_ni, for the RAM enable gates only
    output logic port_rst_no  // the same, for the port handshakes and the debug crossing
);

  logic meta_q;
  logic sync_q;
  // A copy of sync_q, which keeps the port gates off the RAM gates' delay constraint. The
  // attribute stops synthesis from joining the two equal flops.
  (* keep *)
  logic port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
      port_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
      port_q <= meta_q;
    end
  end

  assign ram_rst_no  = sync_q;
  assign port_rst_no = port_q;

  if (EXTRA_STAGES) begin : gen_extra_stages
    // The cleared stages hold a short pulse until clk_i samples it. The two stages after it
    // have no reset, because their only job is to move the assertion onto a clk_i edge, and
    // they take the reset value at the second edge while the input is low.
    logic first_q;
    logic second_q;

    always_ff @(posedge clk_i) begin
      first_q  <= sync_q;
      second_q <= first_q;
    end

    assign rst_no = second_q;
  end else begin : gen_late
    // The domain reset has no reset of its own. It samples the first stage, so it falls at the
    // first edge after rst_ni falls and rises at the same edge as sync_q. A RAM pin that a flop
    // moves when it clears is first sampled at the edge after that, by which time the early copy
    // has closed the RAM gates (within 3 ns of rst_ni falling, by the constraints).
    logic late_q;

    always_ff @(posedge clk_i) begin
      late_q <= meta_q;
    end

    assign rst_no = late_q;

    `HII_ASSERT(GateFirst_A, ram_rst_no |-> rst_no, clk_i, rst_ni)
  end

  `HII_ASSERT(ReleaseAfterTwo_A, $rose(rst_no) |-> $past(meta_q), clk_i, rst_ni)

endmodule
