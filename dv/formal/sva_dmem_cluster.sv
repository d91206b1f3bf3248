// Concurrent forms of the cluster DTCM properties, bound into formal_dmem_cluster.
module sva_dmem_cluster #(
    parameter bit BOUND = 1'b0  // the 2-cycle wait bound on the other core, known to fail
) (
    input logic clk_i,
    input logic rst_ni,
    input hii_pkg::tcm_req_t ext_req_i,
    input logic ext_ready_i,
    input logic half_grant_i,  // a requester with two words drives one bank only
    input logic shared_bank_i,  // both cores take one bank
    input logic [1:0] forced_i,  // forced, and asked in the cycle before
    input logic [1:0] read_loss_i,
    input logic [1:0][3:0] read_lost_i,
    input logic [1:0][3:0] store_lost_i
);

  int unsigned failures = 0;

  // verilator lint_off SYNCASYNCNET
  // Sharing the DTCM: a 32-bit access takes both banks in one cycle or neither
  NoHalfGrant_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !half_grant_i)
  else begin
    failures++;
    $error("NoHalfGrant_A");
  end

  NoSharedBank_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !shared_bank_i)
  else begin
    failures++;
    $error("NoSharedBank_A");
  end

  // Sharing the DTCM: a forced read goes ahead of the other core's reads and stores
  ForcedAloneWins_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      forced_i[0] && !forced_i[1] |-> !read_loss_i[0])
  else begin
    failures++;
    $error("ForcedAloneWins_A");
  end

  ForcedAloneWinsCore1_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      forced_i[1] && !forced_i[0] |-> !read_loss_i[1])
  else begin
    failures++;
    $error("ForcedAloneWinsCore1_A");
  end

  // Requests that meet: a DMA or debug request that has waited 8 cycles takes the bank
  ExtWithinBound_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ext_req_i.valid |-> ##[0:8] ext_ready_i)
  else begin
    failures++;
    $error("ExtWithinBound_A");
  end

  if (BOUND) begin : gen_bound
    CrossReadBound_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_lost_i[0] <= 4'd2 && read_lost_i[1] <= 4'd2)
    else begin
      failures++;
      $error("CrossReadBound_A");
    end

    CrossStoreBound_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        store_lost_i[0] <= 4'd2 && store_lost_i[1] <= 4'd2)
    else begin
      failures++;
      $error("CrossStoreBound_A");
    end
  end

  BothForced_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &forced_i);
  // verilator lint_on SYNCASYNCNET

endmodule

bind formal_dmem_cluster sva_dmem_cluster #(
    .BOUND(CHECK == 1)
) u_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ext_req_i    (ext_req_i),
    .ext_ready_i  (ext_ready),
    .half_grant_i (half_grant),
    .shared_bank_i(shared_bank),
    .forced_i     (forced),
    .read_loss_i  (read_loss),
    .read_lost_i  (read_lost_q),
    .store_lost_i (store_lost_q)
);
