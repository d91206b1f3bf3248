// TCM port model: word storage behind a random ready, answering in order after a short delay.
module tb_slave_tcm #(
    parameter int unsigned WORDS = 1024,
    parameter logic [31:0] SEED  = 32'h1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  hii_pkg::tcm_req_t req_i,
    output logic              ready_o,
    output hii_pkg::tcm_rsp_t rsp_o
);

  int unsigned p_ready = 70;
  int unsigned accesses = 0;
  logic [31:0] mem_q[int unsigned];

  typedef struct {
    longint      due;
    logic [31:0] rdata;
  } pending_t;

  pending_t pending[$];
  longint cycle = 0;
  logic ready_q = 1'b0;

  function automatic logic [31:0] init_value(int unsigned word);
    logic [63:0] value;
    value = 64'(word ^ SEED) * 64'h9E37_79B9_7F4A_7C15;
    return value[63:32] ^ value[31:0];
  endfunction

  function automatic logic [31:0] peek(int unsigned word);
    if (mem_q.exists(word)) return mem_q[word];
    return init_value(word);
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int lane = 0; lane < 4; lane++) mask[8*lane+:8] = {8{strb[lane]}};
    return mask;
  endfunction

  // At most two accesses wait for their answer, as the slave's owner queues allow
  assign ready_o = ready_q && pending.size() < 2;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending.delete();
      ready_q <= 1'b0;
      rsp_o   <= '0;
    end else begin
      cycle++;
      rsp_o <= '0;
      if (pending.size() != 0 && pending[0].due <= cycle) begin
        rsp_o.valid <= 1'b1;
        rsp_o.rdata <= pending[0].rdata;
        void'(pending.pop_front());
      end
      if (req_i.valid && ready_o) begin
        int unsigned word;
        word = 32'(req_i.addr) % WORDS;
        accesses++;
        if (req_i.write) begin
          mem_q[word] = (peek(word) & ~strobe_mask(req_i.strb)) |
              (req_i.wdata & strobe_mask(req_i.strb));
        end
        pending.push_back('{due: cycle + longint'($urandom_range(1, 3)), rdata: peek(word)});
      end
      ready_q <= $urandom_range(99) < p_ready;
    end
  end

endmodule
