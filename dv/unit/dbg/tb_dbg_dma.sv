// DMA requester on a TCM port: holds each request until it is taken and checks its own words.
module tb_dbg_dma
  import hii_pkg::*;
#(
    parameter int unsigned FIRST = 0,    // first word of its own region, in request addresses
    parameter int unsigned WORDS = 256,  // request addresses in its region
    parameter int unsigned STEP  = 1     // address step of one 32-bit word
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     enable_i,
    output tcm_req_t req_o,
    input  logic     ready_i,
    input  tcm_rsp_t rsp_i
);

  logic [31:0] shadow[WORDS];
  logic [31:0] expected[$];
  bit taken = 1'b0;
  int unsigned reads = 0;
  int unsigned writes = 0;
  int unsigned answers = 0;
  int unsigned mismatches = 0;
  int unsigned longest_wait = 0;
  int unsigned wait_cycles = 0;

  initial begin
    foreach (shadow[word]) shadow[word] = '0;
  end

  always @(posedge clk_i) begin
    taken <= 1'b0;
    if (!rst_ni) begin
      expected.delete();
    end else begin
      if (req_o.valid && ready_i) begin
        int unsigned word;
        word = (int'(req_o.addr) - FIRST) / STEP;
        taken <= 1'b1;
        wait_cycles = 0;
        if (req_o.write) begin
          shadow[word] = req_o.wdata;
          expected.push_back('0);
          writes++;
        end else begin
          expected.push_back(shadow[word]);
          reads++;
        end
      end else if (req_o.valid) begin
        wait_cycles++;
        if (wait_cycles > longest_wait) begin
          longest_wait = wait_cycles;
        end
      end
      if (rsp_i.valid) begin
        if (expected.size() == 0 || rsp_i.error || rsp_i.rdata != expected[0]) begin
          mismatches++;
          if (mismatches <= 5) begin
            $display("ERROR: %0t: %m: DMA answer %h, expected %h", $time, rsp_i.rdata,
                     expected.size() == 0 ? 32'hx : expected[0]);
          end
        end
        if (expected.size() != 0) begin
          void'(expected.pop_front());
        end
        answers++;
      end
    end
  end

  always @(negedge clk_i) begin
    if (!rst_ni) begin
      req_o <= '0;
    end else if (!req_o.valid || taken) begin
      req_o <= '0;
      if (enable_i && $urandom_range(2) != 0) begin
        req_o.valid <= 1'b1;
        req_o.write <= $urandom_range(1);
        req_o.addr  <= 24'(FIRST + STEP * $urandom_range(WORDS - 1));
        req_o.wdata <= $urandom();
        req_o.strb  <= 4'hF;
      end
    end
  end

endmodule
