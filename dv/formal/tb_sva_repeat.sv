// Random legal programs on the repeat harness, checked by the bound concurrent assertions.
module tb_sva_repeat;

  import hii_pkg::*;

  localparam int unsigned Slots = 8;
  localparam int unsigned Programs = 400;
  localparam int unsigned Cycles = 120;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Slots-1:0][1:0] kind;
  logic [Slots-1:0][1:0] count;
  logic [Slots-1:0][2:0] last;
  logic fetch_valid;
  logic body_held;
  logic d_hold;

  formal_repeat #(
      .SLOTS(Slots)
  ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .prog_kind_i  (kind),
      .prog_count_i (count),
      .prog_last_i  (last),
      .fetch_valid_i(fetch_valid),
      .body_held_i  (body_held),
      .d_hold_i     (d_hold)
  );

  always #5 clk = ~clk;

  // A legal program: the packet after rpt and the last packet of a body are plain
  task automatic new_program();
    kind  = '0;
    count = '0;
    last  = '0;
    for (int slot = 0; slot < int'(Slots); slot++) begin
      count[slot] = 2'($urandom_range(0, 3));
      last[slot]  = 3'($urandom_range(slot + 1, Slots - 1));
      if (slot + 1 < int'(Slots) && $urandom_range(0, 2) == 0) begin
        kind[slot] = 2'($urandom_range(1, 2));
      end
    end
    for (int slot = 0; slot < int'(Slots); slot++) begin
      if (kind[slot] == 2'd1 && kind[slot+1] != 2'd0) begin
        kind[slot+1] = 2'd0;
      end
      if (kind[slot] == 2'd2) begin
        kind[last[slot]] = 2'd0;
      end
    end
  endtask

  // An rptb that would meet two active levels is illegal, so D holds it
  logic illegal_rptb;

  assign illegal_rptb = u_harness.head_kind == 2'd2 && !u_harness.u_reference.repeat_o &&
      &u_harness.u_reference.level_active_o;

  int unsigned passed = 0;
  int unsigned failed = 0;

  initial begin
    fetch_valid = 1'b0;
    body_held = 1'b0;
    d_hold = 1'b0;
    for (int unsigned program_index = 0; program_index < Programs; program_index++) begin
      int unsigned failures_before;
      failures_before = u_harness.u_reference.u_sva.failures;
      new_program();
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
        fetch_valid = $urandom_range(0, 4) != 0;
        body_held = $urandom_range(0, 3) != 0;
        d_hold = $urandom_range(0, 5) == 0;
        #1;
        if (illegal_rptb) begin
          d_hold = 1'b1;
        end
        @(negedge clk);
      end
      if (u_harness.u_reference.u_sva.failures == failures_before) begin
        passed++;
      end else begin
        failed++;
        $display("program %0d failed: kind %h count %h last %h", program_index, kind, count, last);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "repeat properties failed");
    end
    $finish;
  end

endmodule
