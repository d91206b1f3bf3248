// Concurrent forms of the interlock properties, bound into formal_hazard.
module sva_hazard
  import hii_core_pkg::*;
#(
    parameter int unsigned ID_WIDTH = 4
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     dispatch_i,
    input logic                                     d_valid_i,
    input logic                                     d_stop_i,
    input logic                                     dm_ac1_hold_i,
    input logic                                     dm_w_hold_i,
    input logic                                     r_ext_wait_i,
    input logic                                     w_space_wait_i,
    input logic                                     d_stale_i,
    input logic                                     ad_stale_i,
    input logic                                     r_stale_i,
    input logic                                     ac1_stale_i,
    input logic                                     ac1_read_ok_i,
    input logic       [NumStages-1:1]               valid_i,
    input logic       [NumStages-1:1]               advance_i,
    input logic       [NumStages-1:1][ID_WIDTH-1:0] id_i,
    input logic       [ ID_WIDTH-1:0]               next_id_i,
    input stage_vec_t                               hold_i,
    input stage_vec_t                               flush_i
);

  int unsigned failures = 0;

  // verilator lint_off SYNCASYNCNET
  // RELEASE ONLY WHEN THE REGISTERS ARE WRITTEN
  DispatchNoStale_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_i |-> !d_stale_i)
  else begin
    failures++;
    $error("DispatchNoStale_A");
  end

  AdNoOlderWriter_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ad_stale_i)
  else begin
    failures++;
    $error("AdNoOlderWriter_A");
  end

  RLeavesWithOperands_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i[StR] |-> !r_stale_i)
  else begin
    failures++;
    $error("RLeavesWithOperands_A");
  end

  Ac1ReadsAfterStore_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i[StAc1] && ac1_read_ok_i || advance_i[StAc1] |-> !ac1_stale_i)
  else begin
    failures++;
    $error("Ac1ReadsAfterStore_A");
  end

  // A HOLD STOPS ITS STAGE AND THE FULL STAGES BEHIND IT
  HoldWhereAsked_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (d_valid_i && d_stop_i -> hold_i[StD]) &&
      (valid_i[StAc1] && dm_ac1_hold_i -> hold_i[StAc1]) &&
      (valid_i[StR] && r_ext_wait_i -> hold_i[StR]) &&
      (valid_i[StW] && (dm_w_hold_i || w_space_wait_i) -> hold_i[StW]))
  else begin
    failures++;
    $error("HoldWhereAsked_A");
  end

  stage_vec_t full;  // D always counts as full

  assign full = {valid_i, 1'b1};

  for (genvar stage = 1; stage < NumStages; stage++) begin : gen_stage
    HoldBehind_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        hold_i[stage] && full[stage-1] |-> hold_i[stage-1])
    else begin
      failures++;
      $error("HoldBehind_A stage %0d", stage);
    end

    BubbleNotHeld_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i[stage] |-> valid_i[stage])
    else begin
      failures++;
      $error("BubbleNotHeld_A stage %0d", stage);
    end

    // NOTHING LOST OR DUPLICATED
    Kept_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_i[stage] && hold_i[stage] && !flush_i[stage] |=>
        valid_i[stage] && id_i[stage] == $past(
        id_i[stage]
    ))
    else begin
      failures++;
      $error("Kept_A stage %0d", stage);
    end

    if (stage < NumStages - 1) begin : gen_moved
      Moved_A :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          advance_i[stage] |=> valid_i[stage+1] && id_i[stage+1] == $past(
          id_i[stage]
      ))
      else begin
        failures++;
        $error("Moved_A stage %0d", stage);
      end
    end

    if (stage == 1) begin : gen_from_d
      Arrived_A :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 valid_i[stage] |-> $past(
          dispatch_i
      ) && id_i[stage] == $past(
          next_id_i
      ) || $past(
          valid_i[stage] && hold_i[stage]
      ) && id_i[stage] == $past(
          id_i[stage]
      ))
      else begin
        failures++;
        $error("Arrived_A stage %0d", stage);
      end
    end else begin : gen_from_stage
      Arrived_A :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 valid_i[stage] |-> $past(
          advance_i[stage-1]
      ) && id_i[stage] == $past(
          id_i[stage-1]
      ) || $past(
          valid_i[stage] && hold_i[stage]
      ) && id_i[stage] == $past(
          id_i[stage]
      ))
      else begin
        failures++;
        $error("Arrived_A stage %0d", stage);
      end
    end
  end

  RawHold_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      d_valid_i && hold_i[StD] && !hold_i[StAd] ##1 dispatch_i);

  FullPipe_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &valid_i && hold_i[StW]);
  // verilator lint_on SYNCASYNCNET

endmodule

bind formal_hazard sva_hazard #(
    .ID_WIDTH(IdWidth)
) u_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .dispatch_i    (dispatch),
    .d_valid_i     (d_valid_i),
    .d_stop_i      (d_stop_i),
    .dm_ac1_hold_i (dm_ac1_hold_i),
    .dm_w_hold_i   (dm_w_hold_i),
    .r_ext_wait_i  (r_ext_wait_i),
    .w_space_wait_i(w_space_wait_i),
    .d_stale_i     (d_stale),
    .ad_stale_i    (ad_stale),
    .r_stale_i     (r_stale),
    .ac1_stale_i   (ac1_stale),
    .ac1_read_ok_i (ac1_read_ok),
    .valid_i       (valid),
    .advance_i     (advance),
    .id_i          (id_q),
    .next_id_i     (next_id_q),
    .hold_i        (hold),
    .flush_i       (flush)
);
