// Latency and reset of the data and reset synchronizers.
module tb_sync;

  localparam int unsigned Width = 4;
  localparam logic [Width-1:0] ResetValue = 4'hA;
  localparam int unsigned Cycles = 2000;

  logic clk = 1'b0;
  logic rst_n;
  logic [Width-1:0] d;
  logic [Width-1:0] q;
  logic rst_async_n;
  logic rst_sync_n;
  logic rst_ram_n;
  logic rst_port_n;

  int unsigned passed = 0;
  int unsigned failed = 0;

  always #5 clk = ~clk;

  hii_sync #(
      .WIDTH      (Width),
      .RESET_VALUE(ResetValue)
  ) u_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (d),
      .q_o   (q)
  );

  hii_rst_sync u_rst_sync (
      .clk_i      (clk),
      .rst_ni     (rst_async_n),
      .rst_no     (rst_sync_n),
      .ram_rst_no (rst_ram_n),
      .port_rst_no(rst_port_n)
  );

  task automatic expect_true(logic condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) begin
        $display("ERROR: %0t: %s", $time, what);
      end
    end
  endtask

  // DATA SYNCHRONIZER
  task automatic check_sync();
    logic [Width-1:0] history[3];

    rst_n = 1'b0;
    d = '1;
    repeat (3) @(negedge clk);
    expect_true(q == ResetValue, "reset value held in reset");

    rst_n   = 1'b1;
    history = '{default: ResetValue};
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      d = Width'($urandom());
      history[2] = history[1];
      history[1] = history[0];
      history[0] = d;
      @(negedge clk);
      expect_true(q == history[1], $sformatf("two-cycle latency: q %h, expected %h", q, history[1]
                  ));
    end

    // Reset reaches the output at once, not at the next edge
    @(posedge clk);
    #2;
    d = ~ResetValue;
    rst_n = 1'b0;
    #1;
    expect_true(q == ResetValue, "asynchronous reset of the output");
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    expect_true(q == ResetValue, "first cycle after reset keeps the reset value");
    @(negedge clk);
    expect_true(q == ~ResetValue, "second cycle after reset passes data");
  endtask

  // RESET SYNCHRONIZER
  // The early copies fall at once, the domain reset at the first edge after, and all three
  // rise together at the second edge after the release
  task automatic check_rst_sync(int unsigned offset);
    rst_async_n = 1'b1;
    repeat (2) @(posedge clk);
    repeat (offset) #1;
    rst_async_n = 1'b0;
    #1;
    expect_true(!rst_ram_n && !rst_port_n, $sformatf("early assertion at offset %0d", offset));
    if (offset < 9) begin
      expect_true(rst_sync_n, $sformatf("no domain reset before an edge at offset %0d", offset));
    end
    @(posedge clk);
    #1;
    expect_true(!rst_sync_n, "domain reset at the first edge");
    repeat (3) begin
      @(posedge clk);
      #1;
      expect_true(!rst_sync_n && !rst_ram_n && !rst_port_n, "held while the reset input is low");
    end

    repeat (offset % 8) #1;
    rst_async_n = 1'b1;
    #1;
    expect_true(!rst_sync_n && !rst_ram_n, "no release before an edge");
    @(posedge clk);
    #1;
    expect_true(!rst_sync_n && !rst_ram_n && !rst_port_n, "no release at the first edge");
    @(posedge clk);
    #1;
    expect_true(rst_sync_n && rst_ram_n && rst_port_n, "release at the second edge");
    repeat (3) begin
      @(posedge clk);
      #1;
      expect_true(rst_sync_n && rst_ram_n && rst_port_n, "stays released");
    end
  endtask

  // A pulse between two edges still reaches the domain at the next edge
  task automatic check_rst_pulse(int unsigned offset);
    @(posedge clk);
    repeat (offset) #1;
    rst_async_n = 1'b0;
    #1;
    rst_async_n = 1'b1;
    #1;
    expect_true(!rst_ram_n && !rst_port_n, "early copies hold a short pulse");
    expect_true(rst_sync_n, "no domain reset before an edge after a short pulse");
    @(posedge clk);
    #1;
    expect_true(!rst_sync_n && !rst_ram_n, "domain reset at the first edge after a short pulse");
    @(posedge clk);
    #1;
    expect_true(rst_sync_n && rst_ram_n && rst_port_n, "release at the second edge after a pulse");
  endtask

  initial begin
    rst_n = 1'b0;
    rst_async_n = 1'b0;
    d = '0;

    check_sync();
    for (int unsigned offset = 1; offset < 10; offset++) begin
      check_rst_sync(offset);
    end
    for (int unsigned offset = 1; offset < 8; offset++) begin
      check_rst_pulse(offset);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "synchronizer checks failed");
    end
    $finish;
  end

endmodule
