// Memory model for a DMA-side TCM port: random ready, answers two cycles after acceptance.
module tb_dbg_tcm
  import hii_pkg::*;
#(
    parameter int unsigned WORDS = 8192,
    parameter bit          PAIRS = 1'b0   // the request address counts 16-bit words (DTCM)
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  tcm_req_t req_i,
    output logic     ready_o,
    output tcm_rsp_t rsp_o
);

  logic [31:0] mem[WORDS];
  bit bad[int];  // words that read as uncorrectable
  bit stall = 1'b0;  // holds ready low
  int unsigned ready_percent = 60;
  int unsigned accepted = 0;
  int unsigned range_errors = 0;
  tcm_rsp_t stage[2];

  always @(negedge clk_i) begin
    ready_o <= !stall && $urandom_range(99) < ready_percent;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage[0] <= '0;
      stage[1] <= '0;
    end else begin
      stage[1] <= stage[0];
      stage[0] <= '0;
      if (req_i.valid && ready_o) begin
        int unsigned index;
        index = PAIRS ? int'(req_i.addr >> 1) : int'(req_i.addr);
        accepted++;
        if (index >= WORDS) begin
          range_errors++;
          stage[0] <= '{valid: 1'b1, rdata: '0, error: 1'b1};
        end else if (req_i.write) begin
          for (int half = 0; half < 2; half++) begin
            if (req_i.strb[2*half+:2] == 2'b11) begin
              mem[index][16*half+:16] <= req_i.wdata[16*half+:16];
            end
          end
          stage[0] <= '{valid: 1'b1, rdata: '0, error: 1'b0};
        end else begin
          stage[0] <= '{valid: 1'b1, rdata: mem[index], error: bad.exists(index)};
        end
      end
    end
  end

  assign rsp_o = stage[1];

endmodule
