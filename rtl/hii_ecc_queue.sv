// Error event queue that takes several events per cycle and gives one per cycle.
`include "hii_assert.svh"

module hii_ecc_queue #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned SOURCES = 3,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [   SOURCES-1:0]            push_i,
    input  logic [   SOURCES-1:0][WIDTH-1:0] data_i,
    output logic                             valid_o,
    output logic [     WIDTH-1:0]            data_o,
    output logic [CountWidth-1:0]            free_o
);

  logic [DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [DEPTH-1:0][WIDTH-1:0] entry_d;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  localparam int unsigned SumWidth = $clog2(DEPTH + SOURCES + 1);

  logic [SumWidth-1:0] base;
  logic [SOURCES-1:0][SumWidth-1:0] slot;
  logic [SumWidth-1:0] pushes;
  logic pop;

  assign valid_o = count_q != '0;
  assign data_o  = entry_q[0];
  assign free_o  = CountWidth'(DEPTH) - count_q;
  assign pop     = valid_o;

  // SLOT OF EACH NEW EVENT
  always_comb begin
    base   = SumWidth'(count_q) - SumWidth'(pop);
    pushes = '0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      slot[source] = base + pushes;
      pushes = pushes + SumWidth'(push_i[source]);
    end
  end

  // SHIFT AND INSERT
  always_comb begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (pop && index + 1 < DEPTH) begin
        entry_d[index] = entry_q[index+1];
      end else begin
        entry_d[index] = entry_q[index];
      end
      for (int unsigned source = 0; source < SOURCES; source++) begin
        if (push_i[source] && 32'(slot[source]) == index) begin
          entry_d[index] = data_i[source];
        end
      end
    end
  end

  assign count_d = CountWidth'(base + pushes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  // INVARIANTS
  `HII_ASSERT(NoOverflow_A, 32'(base) + 32'(pushes) <= DEPTH, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(CountKnown_A, count_q, clk_i, rst_ni)

endmodule
