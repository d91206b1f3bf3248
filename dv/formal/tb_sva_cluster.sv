// Random core, slave and debug traffic on the semaphore harness, checked by the bound assertions.
module tb_sva_cluster;

  import hii_pkg::*;

  localparam int unsigned Cores = 2;
  localparam int unsigned Cycles = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Cores-1:0] core_valid;
  logic [Cores-1:0] core_write;
  logic [Cores-1:0] core_pair;
  logic [Cores-1:0][3:0] core_offset;
  word_t [Cores-1:0] core_wdata;
  logic [Cores-1:0] commit;
  logic [Cores-1:0] cancel;
  logic [Cores-1:0] bus_valid;
  logic [Cores-1:0] bus_write;
  logic [Cores-1:0][3:0] bus_offset;
  word_t [Cores-1:0] bus_wdata;

  formal_cluster #(
      .CORES(Cores)
  ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .core_valid_i (core_valid),
      .core_write_i (core_write),
      .core_pair_i  (core_pair),
      .core_offset_i(core_offset),
      .core_wdata_i (core_wdata),
      .commit_i     (commit),
      .cancel_i     (cancel),
      .bus_valid_i  (bus_valid),
      .bus_write_i  (bus_write),
      .bus_offset_i (bus_offset),
      .bus_wdata_i  (bus_wdata)
  );

  always #5 clk = ~clk;

  // Mostly the contested semaphores 0 to 2, sometimes any register of the block
  function automatic logic [3:0] pick_offset();
    if ($urandom_range(0, 99) < 70) return 4'(8 + $urandom_range(0, 2));
    return 4'($urandom_range(0, 15));
  endfunction

  int unsigned flushed_takes = 0;
  int unsigned contests = 0;

  initial begin
    core_valid = '0;
    core_write = '0;
    core_pair = '0;
    core_offset = '0;
    core_wdata = '0;
    commit = '0;
    cancel = '0;
    bus_valid = '0;
    bus_write = '0;
    bus_offset = '0;
    bus_wdata = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      for (int unsigned core = 0; core < Cores; core++) begin
        int unsigned end_pick;
        core_valid[core] = $urandom_range(0, 99) < 40;
        core_write[core] = $urandom_range(0, 99) < 30;
        core_offset[core] = pick_offset();
        core_pair[core] = $urandom_range(0, 9) == 0;
        if (core_pair[core]) core_offset[core][0] = 1'b0;
        core_wdata[core] = 16'($urandom);
        end_pick = $urandom_range(0, 99);
        commit[core] = end_pick < 25;
        cancel[core] = end_pick >= 25 && end_pick < 40;
        bus_valid[core] = $urandom_range(0, 99) < 20;
        bus_write[core] = $urandom_range(0, 99) < 10;
        bus_offset[core] = pick_offset();
        bus_wdata[core] = 16'($urandom);
      end
      if (core_valid[0] && core_valid[1] && !core_write[0] && !core_write[1] &&
          core_offset[0][3:1] == core_offset[1][3:1]) begin
        contests++;
      end
      @(negedge clk);
      if (|u_harness.flushed_q) flushed_takes++;
    end
    $display("contests %0d, flushed takes %0d", contests, flushed_takes);
    $display("%0d passed, %0d failed",
             u_harness.u_sva.failures == 0 && flushed_takes > 100 && contests > 100 ? Cycles : 0,
             u_harness.u_sva.failures);
    if (u_harness.u_sva.failures != 0) begin
      $fatal(1, "semaphore properties failed");
    end
    $finish;
  end

endmodule
