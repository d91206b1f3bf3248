// Small symbolic program for the repeat proofs: one packet of two bytes per slot from address 0.
module repeat_program
  import hii_pkg::*;
#(
    parameter int unsigned SLOTS        = 8,
    parameter int unsigned PACKET_BYTES = 2,
    parameter bit          NESTED       = 1'b0,  // bodies nest properly
    parameter int unsigned COUNT_WIDTH  = 2
) (
    input logic clk_i,
    input logic [SLOTS-1:0][1:0] prog_kind_i,  // 0 plain, 1 rpt, 2 rptb
    input logic [SLOTS-1:0][COUNT_WIDTH-1:0] prog_count_i,
    input logic [SLOTS-1:0][2:0] prog_last_i,  // rptb: slot of the body's last packet
    input pc_t pc_i,
    output logic [1:0] kind_o,
    output logic [COUNT_WIDTH-1:0] count_o,
    output pc_t last_o  // rptb: address of the body's last packet
);

  localparam logic [1:0] KindPlain = 2'd0;
  localparam logic [1:0] KindRpt = 2'd1;
  localparam logic [1:0] KindRptb = 2'd2;
  localparam int unsigned SlotWidth = $clog2(SLOTS);

  logic [SlotWidth-1:0] slot;
  logic in_program;

  assign slot = pc_i[$clog2(PACKET_BYTES)+:SlotWidth];
  assign in_program = pc_i < pc_t'(PACKET_BYTES * SLOTS);
  assign kind_o = in_program ? prog_kind_i[slot] : KindPlain;
  assign count_o = prog_count_i[slot];
  assign last_o = pc_t'(PACKET_BYTES) * pc_t'(prog_last_i[slot]);

  // LEGAL PROGRAMS
  // One program for the whole run. The packet after rpt and the last packet
  // of a body are plain, and a body ends at or after its first packet.
`ifdef FORMAL
  logic started_q;
  logic [SLOTS-1:0][1:0] kind_q;
  logic [SLOTS-1:0][COUNT_WIDTH-1:0] count_q;
  logic [SLOTS-1:0][2:0] last_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    kind_q    <= prog_kind_i;
    count_q   <= prog_count_i;
    last_q    <= prog_last_i;
  end

  always @(posedge clk_i) begin
    if (started_q) begin
      assume (prog_kind_i == kind_q && prog_count_i == count_q && prog_last_i == last_q);
    end
    for (int unsigned index = 0; index < SLOTS; index++) begin
      assume (prog_kind_i[index] != 2'd3);
      if (prog_kind_i[index] == KindRpt) begin
        assume (index + 1 < SLOTS && prog_kind_i[index+1] == KindPlain);
      end
      if (prog_kind_i[index] == KindRptb) begin
        assume (32'(prog_last_i[index]) > index && 32'(prog_last_i[index]) < SLOTS &&
                prog_kind_i[prog_last_i[index]] == KindPlain);
        for (int unsigned inner = index + 1; inner < SLOTS; inner++) begin
          if (NESTED && inner <= 32'(prog_last_i[index]) && prog_kind_i[inner] == KindRptb) begin
            assume (prog_last_i[inner] <= prog_last_i[index]);
          end
        end
      end
    end
  end
`endif

endmodule
