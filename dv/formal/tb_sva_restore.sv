// Random legal programs with faults, mispredicts, interrupts and returns on the restore harness.
module tb_sva_restore #(
    parameter bit RETURNS = 1'b1
);

  import hii_pkg::*;
  import hii_core_pkg::*;

  localparam int unsigned Slots = 4;
  localparam int unsigned Programs = 1000;
  localparam int unsigned Cycles = 150;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Slots-1:0][2:0] kind;
  logic [Slots-1:0][1:0] count;
  logic [Slots-1:0][1:0] last;
  logic [Slots-1:0] taken;
  pc_t frame_reta;
  word_t frame_cfct;
  logic fetch_valid;
  logic body_held;
  logic d_stop;
  logic dm_ac1_hold;
  logic dm_w_hold;
  logic r_ext_wait;
  logic w_space_wait;
  fault_e w_fault;
  logic branch_taken;
  irq_offer_t irq_offer;
  logic ac1_keep;

  formal_restore #(
      .SLOTS  (Slots),
      .RETURNS(RETURNS)
  ) u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .prog_kind_i   (kind),
      .prog_count_i  (count),
      .prog_last_i   (last),
      .prog_taken_i  (taken),
      .frame_reta_i  (frame_reta),
      .frame_cfct_i  (frame_cfct),
      .fetch_valid_i (fetch_valid),
      .body_held_i   (body_held),
      .d_stop_i      (d_stop),
      .dm_ac1_hold_i (dm_ac1_hold),
      .dm_w_hold_i   (dm_w_hold),
      .r_ext_wait_i  (r_ext_wait),
      .w_space_wait_i(w_space_wait),
      .w_fault_i     (w_fault),
      .taken_i       (branch_taken),
      .irq_offer_i   (irq_offer),
      .ac1_keep_i    (ac1_keep)
  );

  always #5 clk = ~clk;

  // A legal program: the packet after rpt and the last packet of a body are plain
  task automatic new_program();
    kind  = '0;
    count = '0;
    last  = '0;
    taken = '0;
    for (int slot = 0; slot < int'(Slots); slot++) begin
      count[slot] = 2'($urandom_range(0, 3));
      last[slot]  = 2'($urandom_range(0, Slots - 1));
      taken[slot] = 1'($urandom_range(0, 1));
      if ($urandom_range(0, 1) == 0) begin
        kind[slot] = 3'($urandom_range(1, RETURNS ? 5 : 3));
      end
      if (kind[slot] == 3'd1 && slot + 1 == int'(Slots)) begin
        kind[slot] = 3'd0;
      end
      if (kind[slot] == 3'd2) begin
        if (slot + 1 == int'(Slots)) begin
          kind[slot] = 3'd0;
        end else begin
          last[slot] = 2'($urandom_range(slot + 1, Slots - 1));
        end
      end
    end
    for (int slot = 0; slot < int'(Slots); slot++) begin
      if (kind[slot] == 3'd1) begin
        kind[slot+1] = 3'd0;
      end
      if (kind[slot] == 3'd2) begin
        kind[last[slot]] = 3'd0;
      end
    end
    frame_reta = pc_t'(2 * $urandom_range(0, 15));
    frame_cfct = word_t'($urandom_range(0, 8191));  // no repeat flag set
  endtask

  // An rptb that would meet two active levels is illegal, so D holds it
  logic illegal_rptb;

  assign illegal_rptb = !u_harness.d_entry && u_harness.head_kind == 3'd2 &&
      !u_harness.ref_repeat && &u_harness.ref_active;

  int unsigned passed = 0;
  int unsigned failed = 0;

  initial begin
    fetch_valid = 1'b0;
    body_held = 1'b0;
    d_stop = 1'b0;
    dm_ac1_hold = 1'b0;
    dm_w_hold = 1'b0;
    r_ext_wait = 1'b0;
    w_space_wait = 1'b0;
    w_fault = FaultNone;
    branch_taken = 1'b0;
    irq_offer = '0;
    ac1_keep = 1'b0;
    for (int unsigned program_index = 0; program_index < Programs; program_index++) begin
      int unsigned failures_before;
      failures_before = u_harness.u_sva.failures + u_harness.u_reference.u_sva.failures;
      new_program();
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
        fetch_valid = $urandom_range(0, 4) != 0;
        body_held = $urandom_range(0, 3) != 0;
        d_stop = $urandom_range(0, 7) == 0;
        dm_ac1_hold = $urandom_range(0, 11) == 0;
        dm_w_hold = $urandom_range(0, 11) == 0;
        // every fourth program holds W three cycles of every four
        if (program_index % 4 == 3) begin
          dm_w_hold = cycle % 4 != 0;
        end
        r_ext_wait = $urandom_range(0, 15) == 0;
        w_space_wait = $urandom_range(0, 15) == 0;
        branch_taken = 1'($urandom_range(0, 1));
        irq_offer = '0;
        if ($urandom_range(0, 9) == 0) begin
          irq_offer.valid = 1'b1;
          irq_offer.nmi   = $urandom_range(0, 3) == 0;
          irq_offer.slot  = irq_offer.nmi ? 8'd1 : 8'(16 + $urandom_range(0, 7));
          irq_offer.level = 3'($urandom_range(0, 7));
        end
        #1;
        // faults only on a packet in W that is not an entry
        w_fault = FaultNone;
        if (u_harness.pkt_q[StW].valid && u_harness.side_q[StW].entry == EntryNone &&
            $urandom_range(
                0, 11
            ) == 0) begin
          w_fault = fault_e'($urandom_range(2, 10));
        end
        // no wait on the external data unit for an entry
        if (u_harness.pkt_q[StW].valid && u_harness.side_q[StW].entry != EntryNone) begin
          w_space_wait = 1'b0;
        end
        if (u_harness.pkt_q[StR].valid && u_harness.side_q[StR].entry != EntryNone) begin
          r_ext_wait = 1'b0;
        end
        ac1_keep = u_harness.pkt_q[StAc1].valid && !u_harness.pkt_q[StAc1].regs.serialize &&
            $urandom_range(0, 1) == 0;
        if (illegal_rptb) begin
          d_stop = 1'b1;
        end
        @(negedge clk);
      end
      if (u_harness.u_sva.failures + u_harness.u_reference.u_sva.failures == failures_before) begin
        passed++;
      end else begin
        failed++;
        $display("program %0d failed: kind %h count %h last %h taken %b", program_index, kind,
                 count, last, taken);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "restore properties failed");
    end
    $finish;
  end

endmodule
