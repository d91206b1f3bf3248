// Concurrent forms of the bank-arbiter properties, bound into formal_arb.
module sva_arb #(
    parameter int unsigned BANKS      = 8,
    parameter int unsigned REQUESTERS = 12
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [REQUESTERS-1:0] grant_i,
    input logic [REQUESTERS-1:0] asked_i,
    input logic [REQUESTERS-1:0] block_i,
    input logic [REQUESTERS-1:0] lost_i,
    input logic [     BANKS-1:0] owned_once_i,
    input logic [     BANKS-1:0] bank_ok_i
);

  int unsigned failures = 0;

  // verilator lint_off SYNCASYNCNET
  OneOwnerPerBank_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &owned_once_i)
  else begin
    failures++;
    $error("OneOwnerPerBank_A");
  end

  GrantOnlyAsked_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(grant_i & (~asked_i | block_i))))
  else begin
    failures++;
    $error("GrantOnlyAsked_A");
  end

  BankFollowsOwner_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &bank_ok_i)
  else begin
    failures++;
    $error("BankFollowsOwner_A");
  end

  PriorityOrder_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|lost_i))
  else begin
    failures++;
    $error("PriorityOrder_A");
  end

  RefusedByOlder_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(asked_i & ~block_i & ~grant_i));
  // verilator lint_on SYNCASYNCNET

endmodule

bind formal_arb sva_arb #(
    .BANKS     (BANKS),
    .REQUESTERS(REQUESTERS)
) u_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .grant_i     (grant),
    .asked_i     (asked),
    .block_i     (req_block_i),
    .lost_i      (lost),
    .owned_once_i(owned_once),
    .bank_ok_i   (bank_ok)
);
