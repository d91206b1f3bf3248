// Reset synchronizer with synchronous release and an asynchronous or synchronous assertion.
`include "hii_assert.svh"

module hii_rst_sync #(
    parameter bit SYNC_ASSERT = 1'b0  // the output also falls at a clk_i edge
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic meta_q;
  logic sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  if (SYNC_ASSERT) begin : gen_sync_assert
    // The cleared pair holds a short pulse until clk_i samples it. The two stages after it
    // have no reset, because their only job is to move the assertion onto a clk_i edge, and
    // they take the reset value at the second edge while the input is low.
    logic first_q;
    logic second_q;

    always_ff @(posedge clk_i) begin
      first_q  <= sync_q;
      second_q <= first_q;
    end

    assign rst_no = second_q;
  end else begin : gen_async_assert
    assign rst_no = sync_q;
  end

  `HII_ASSERT(ReleaseAfterTwo_A, $rose(rst_no) |-> $past(meta_q), clk_i, rst_ni)

endmodule
