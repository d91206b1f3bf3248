// Write-back buffer for corrected DTCM words.
`include "hii_assert.svh"

module hii_dmem_wb #(
    parameter  int unsigned BANKS      = 16,
    parameter  int unsigned ADDR_WIDTH = 15,
    parameter  int unsigned DEPTH      = 4,
    parameter  int unsigned SOURCES    = 8,
    localparam int unsigned BankWidth  = $clog2(BANKS),
    localparam int unsigned RowWidth   = ADDR_WIDTH - BankWidth,
    localparam int unsigned CodeWidth  = hii_pkg::WordWidth + hii_pkg::DmemCheckWidth
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // corrected words
    input  logic [SOURCES-1:0]                         push_i,
    input  logic [SOURCES-1:0][         BankWidth-1:0] push_bank_i,
    input  logic [SOURCES-1:0][          RowWidth-1:0] push_row_i,
    input  logic [SOURCES-1:0][hii_pkg::WordWidth-1:0] push_data_i,
    output logic                                       drop_o,
    // arbiter
    output logic [  DEPTH-1:0]                         req_valid_o,
    output logic [  DEPTH-1:0][         BankWidth-1:0] req_bank_o,
    output logic [  DEPTH-1:0][          RowWidth-1:0] req_row_o,
    output logic [  DEPTH-1:0][         CodeWidth-1:0] req_code_o,
    input  logic [  DEPTH-1:0]                         grant_i,
    // granted writes to the word of each entry
    input  logic [  DEPTH-1:0]                         hit_i
);

  localparam int unsigned RankWidth = $clog2(SOURCES + DEPTH + 1);

  logic [DEPTH-1:0] valid_q, valid_d;
  logic [DEPTH-1:0][BankWidth-1:0] bank_q, bank_d;
  logic [DEPTH-1:0][RowWidth-1:0] row_q, row_d;
  logic [DEPTH-1:0][hii_pkg::WordWidth-1:0] data_q, data_d;
  logic [DEPTH-1:0] hit;
  logic [DEPTH-1:0][RankWidth-1:0] free_rank;
  logic [SOURCES-1:0][RankWidth-1:0] push_rank;
  logic [RankWidth-1:0] free_count;
  logic [RankWidth-1:0] push_count;

  for (genvar entry = 0; entry < DEPTH; entry++) begin : gen_entry
    hii_secded_enc #(
        .DATA_WIDTH (hii_pkg::WordWidth),
        .CHECK_WIDTH(hii_pkg::DmemCheckWidth)
    ) u_enc (
        .data_i(data_q[entry]),
        .code_o(req_code_o[entry])
    );
  end

  assign hit         = hit_i;
  assign req_valid_o = valid_q;
  assign req_bank_o  = bank_q;
  assign req_row_o   = row_q;

  // ALLOCATION
  always_comb begin
    free_count = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      free_rank[entry] = free_count;
      free_count = free_count + RankWidth'(!valid_q[entry]);
    end
    push_count = '0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      push_rank[source] = push_count;
      push_count = push_count + RankWidth'(push_i[source]);
    end
  end

  assign drop_o = push_count > free_count;

  // A written entry frees itself through its own write, and any other write to the word
  // cancels the entry so an older value never lands on top of a newer one.
  always_comb begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      valid_d[entry] = valid_q[entry] && !grant_i[entry] && !hit[entry];
      bank_d[entry]  = bank_q[entry];
      row_d[entry]   = row_q[entry];
      data_d[entry]  = data_q[entry];
      for (int unsigned source = 0; source < SOURCES; source++) begin
        if (!valid_q[entry] && push_i[source] && push_rank[source] == free_rank[entry]) begin
          valid_d[entry] = 1'b1;
          bank_d[entry]  = push_bank_i[source];
          row_d[entry]   = push_row_i[source];
          data_d[entry]  = push_data_i[source];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    bank_q <= bank_d;
    row_q  <= row_d;
    data_q <= data_d;
  end

  // INVARIANTS
`ifndef SYNTHESIS
  // Words written by anyone else since the entry was filled
  logic [DEPTH-1:0] overwritten_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overwritten_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if (!valid_q[entry]) begin
          overwritten_q[entry] <= 1'b0;
        end else if (hit[entry] && !grant_i[entry]) begin
          overwritten_q[entry] <= 1'b1;
        end
      end
    end
  end

  for (genvar entry = 0; entry < DEPTH; entry++) begin : gen_check
    `HII_ASSERT(GrantOnlyValid_A, grant_i[entry] |-> valid_q[entry], clk_i, rst_ni)
    `HII_ASSERT(NeverOverNewer_A, grant_i[entry] |-> !overwritten_q[entry], clk_i, rst_ni)
  end
`endif

endmodule
