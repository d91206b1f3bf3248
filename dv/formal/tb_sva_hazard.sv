// Random packets, stalls and restarts on the interlock harness, checked by the bound concurrent
// assertions.
module tb_sva_hazard;

  import hii_pkg::*;
  import hii_core_pkg::*;

  localparam int unsigned Regs = 4;
  localparam int unsigned Cycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic d_valid, d_entry, d_alt_block, d_stop, d_mmr, d_window;
  reg_use_t d_regs;
  logic [4:0] mem_valid, mem_wide;
  logic [4:0][2:0] mem_addr;
  logic dm_ac1_hold, dm_w_hold, r_ext_wait, w_space_wait, wait_flush, w_flush, r_mispredict;
  logic preempt, ac1_keep, w_commit;

  formal_hazard #(
      .REGS(Regs)
  ) u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .d_valid_i     (d_valid),
      .d_entry_i     (d_entry),
      .d_regs_i      (d_regs),
      .d_alt_block_i (d_alt_block),
      .d_stop_i      (d_stop),
      .d_mem_valid_i (mem_valid),
      .d_mem_wide_i  (mem_wide),
      .d_mem_addr_i  (mem_addr),
      .d_mmr_i       (d_mmr),
      .d_window_i    (d_window),
      .dm_ac1_hold_i (dm_ac1_hold),
      .dm_w_hold_i   (dm_w_hold),
      .r_ext_wait_i  (r_ext_wait),
      .w_space_wait_i(w_space_wait),
      .wait_flush_i  (wait_flush),
      .w_flush_i     (w_flush),
      .r_mispredict_i(r_mispredict),
      .preempt_i     (preempt),
      .ac1_keep_i    (ac1_keep),
      .w_commit_i    (w_commit)
  );

  always #5 clk = ~clk;

  function automatic reg_mask_t some_regs(int unsigned percent);
    reg_mask_t mask;
    mask = '0;
    for (int unsigned index = 0; index < Regs; index++) begin
      mask[index] = $urandom_range(0, 99) < percent;
    end
    return mask;
  endfunction

  // Stalls first, then restarts that the flow unit could give with those holds
  task automatic drive();
    d_valid = $urandom_range(0, 3) != 0;
    d_entry = $urandom_range(0, 15) == 0 && !u_harness.valid[StAd];
    d_regs  = '0;
    if (!d_entry) begin
      d_regs.rd_d  = some_regs(10);
      d_regs.rd_ad = some_regs(25);
      d_regs.wr_ad = some_regs(15);
    end
    d_regs.rd_r = some_regs(20);
    d_regs.rd_x = some_regs(30);
    d_regs.wr_w = some_regs(30);
    d_regs.serialize = $urandom_range(0, 31) == 0;
    d_alt_block = $urandom_range(0, 15) == 0;
    d_stop = $urandom_range(0, 31) == 0;
    for (int unsigned port = 0; port < 5; port++) begin
      mem_valid[port] = $urandom_range(0, 2) == 0;
      mem_wide[port]  = 1'($urandom);
      mem_addr[port]  = 3'($urandom);
    end
    d_mmr = $urandom_range(0, 15) == 0;
    d_window = d_mmr;
    dm_ac1_hold = $urandom_range(0, 7) == 0;
    dm_w_hold = $urandom_range(0, 7) == 0;
    r_ext_wait = $urandom_range(0, 15) == 0;
    w_space_wait = $urandom_range(0, 15) == 0;
    ac1_keep = 1'($urandom);
    {wait_flush, w_flush, r_mispredict, preempt, w_commit} = '0;
    #1;
    w_flush = u_harness.valid[StW] && !u_harness.hold[StW] && $urandom_range(0, 15) == 0;
    w_commit = u_harness.valid[StW] && !w_flush && 1'($urandom);
    r_mispredict = !w_flush && u_harness.valid[StR] && !u_harness.hold[StR] &&
        $urandom_range(0, 15) == 0;
    preempt = !w_flush && !r_mispredict && $urandom_range(0, 31) == 0;
    wait_flush = (r_ext_wait || u_harness.valid[StW] && w_space_wait) && $urandom_range(0, 15) == 0;
  endtask

  initial begin
    drive();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      drive();
      @(negedge clk);
    end
    $display("%0d passed, %0d failed", u_harness.u_sva.failures == 0 ? Cycles : 0,
             u_harness.u_sva.failures);
    if (u_harness.u_sva.failures != 0) begin
      $fatal(1, "interlock properties failed");
    end
    $finish;
  end

endmodule
