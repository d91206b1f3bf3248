// Instruction cache refill port: random line refills that share the read channel with loads.
module refill_source_model
  import hii_axi_pkg::*;
#(
    parameter axi_addr_t   BASE  = 32'h8000_0000,
    parameter int unsigned LINES = 1024
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    output axi_refill_req_t refill_req_o,
    input  logic            refill_ready_i,
    input  axi_refill_rsp_t refill_rsp_i
);

  // SETTINGS AND RECORDS
  int unsigned request_pct = 0;  // chance of a new request in a cycle without one
  int unsigned refills_done = 0;
  int unsigned protocol_errors = 0;

  longint unsigned rng_state = 64'h3C6E_F372_FE94_F82B;

  function automatic void set_seed(longint unsigned seed);
    rng_state = seed * 64'hD129_0F4B_7A2E_5C63 + 64'd7;
  endfunction

  function automatic int unsigned range(int unsigned low, int unsigned high);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    if (high <= low) return low;
    return low + 32'(rng_state % (64'(high - low) + 64'd1));
  endfunction

  function automatic void protocol_error(string message);
    protocol_errors++;
    if (protocol_errors <= 10) $display("REFILL ERROR at %0t: %s", $time, message);
  endfunction

  // The missed word's 8-byte half, so that the WRAP burst starts on either half of the line
  function automatic axi_refill_req_t random_refill();
    axi_refill_req_t req;
    req.valid = 1'b1;
    req.addr  = BASE + axi_addr_t'(range(0, 2 * LINES - 1)) * 8;
    req.user  = 1'(range(0, 1));
    return req;
  endfunction

  // REQUESTS AND BEATS
  // A request stays valid and unchanged until the master takes it. The master takes one
  // refill at a time, so at most one is answered while the next one waits.
  bit in_flight = 1'b0;
  int unsigned beats = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      refill_req_o <= '0;
      in_flight = 1'b0;
      beats = 0;
    end else begin
      axi_refill_req_t next;
      next = refill_req_o;

      if (refill_rsp_i.valid) begin
        if (!in_flight) begin
          protocol_error("refill beat without a refill in flight");
        end else begin
          beats++;
          if (refill_rsp_i.last != (beats == 32'(RefillLen) + 1)) begin
            protocol_error($sformatf("last %0d on beat %0d", refill_rsp_i.last, beats));
          end
          if (refill_rsp_i.err) protocol_error("error response on a refill");
          if (refill_rsp_i.last) begin
            in_flight = 1'b0;
            refills_done++;
          end
        end
      end

      if (refill_req_o.valid && refill_ready_i) begin
        if (in_flight) protocol_error("second refill taken before the first answered");
        in_flight = 1'b1;
        beats = 0;
        next.valid = 1'b0;
      end

      if (!next.valid && range(0, 99) < request_pct) next = random_refill();
      refill_req_o <= next;
    end
  end

endmodule
