// Random requests on the bank-arbiter harness, checked by the bound concurrent assertions.
module tb_sva_arb;

  localparam int unsigned Banks = 8;
  localparam int unsigned Requesters = 12;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned BankWidth = $clog2(Banks);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Requesters-1:0][1:0] valid;
  logic [Requesters-1:0][1:0][BankWidth-1:0] bank;
  logic [Requesters-1:0][1:0] row;
  logic [Requesters-1:0] write;
  logic [Requesters-1:0][1:0][1:0] code;
  logic [Requesters-1:0] block;

  formal_arb #(
      .BANKS     (Banks),
      .REQUESTERS(Requesters)
  ) u_harness (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(valid),
      .req_bank_i (bank),
      .req_row_i  (row),
      .req_write_i(write),
      .req_code_i (code),
      .req_block_i(block)
  );

  always #5 clk = ~clk;

  initial begin
    valid = '0;
    bank  = '0;
    row   = '0;
    write = '0;
    code  = '0;
    block = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      for (int unsigned req = 0; req < Requesters; req++) begin
        valid[req]   = 2'($urandom_range(0, 3));
        bank[req][0] = BankWidth'($urandom_range(0, Banks - 1));
        bank[req][1] = BankWidth'($urandom_range(0, Banks - 1));
        if (&valid[req] && bank[req][0] == bank[req][1]) begin
          bank[req][1] = bank[req][1] + 1'b1;
        end
        row[req]   = 2'($urandom);
        write[req] = 1'($urandom);
        code[req]  = 4'($urandom);
        block[req] = $urandom_range(0, 7) == 0;
      end
      @(negedge clk);
    end
    $display("%0d passed, %0d failed", u_harness.u_sva.failures == 0 ? Cycles : 0,
             u_harness.u_sva.failures);
    if (u_harness.u_sva.failures != 0) begin
      $fatal(1, "arbiter properties failed");
    end
    $finish;
  end

endmodule
