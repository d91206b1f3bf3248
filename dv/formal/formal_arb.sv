// Proof harness of the DTCM bank arbiter with free requesters.
module formal_arb #(
    parameter  int unsigned BANKS      = 8,
    parameter  int unsigned ROW_WIDTH  = 2,
    parameter  int unsigned REQUESTERS = 12,
    parameter  int unsigned CODE_WIDTH = 2,
    localparam int unsigned BankWidth  = $clog2(BANKS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [REQUESTERS-1:0][1:0] req_valid_i,
    input logic [REQUESTERS-1:0][1:0][BankWidth-1:0] req_bank_i,
    input logic [REQUESTERS-1:0][ROW_WIDTH-1:0] req_row_i,
    input logic [REQUESTERS-1:0] req_write_i,
    input logic [REQUESTERS-1:0][1:0][CODE_WIDTH-1:0] req_code_i,
    input logic [REQUESTERS-1:0] req_block_i
);

  logic [REQUESTERS-1:0] grant;
  logic [BANKS-1:0] sram_req;
  logic [BANKS-1:0] sram_we;
  logic [BANKS-1:0][ROW_WIDTH-1:0] sram_addr;
  logic [BANKS-1:0][CODE_WIDTH-1:0] sram_wdata;

  hii_dmem_arb #(
      .BANKS     (BANKS),
      .ROW_WIDTH (ROW_WIDTH),
      .REQUESTERS(REQUESTERS),
      .CODE_WIDTH(CODE_WIDTH)
  ) u_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (req_valid_i),
      .req_bank_i  (req_bank_i),
      .req_row_i   (req_row_i),
      .req_write_i (req_write_i),
      .req_code_i  (req_code_i),
      .req_block_i (req_block_i),
      .grant_o     (grant),
      .sram_req_o  (sram_req),
      .sram_we_o   (sram_we),
      .sram_addr_o (sram_addr),
      .sram_wdata_o(sram_wdata)
  );

  // REFERENCE FROM THE REQUESTS
  // A requester is lost when it asks, is not blocked and meets no granted
  // requester of higher priority on its banks, yet is refused.
  logic [REQUESTERS-1:0][BANKS-1:0] need;
  logic [BANKS-1:0] owned_once;
  logic [REQUESTERS-1:0] asked;
  logic [REQUESTERS-1:0] lost;
  logic [BANKS-1:0] bank_ok;

  always_comb begin
    for (int unsigned req = 0; req < REQUESTERS; req++) begin
      need[req] = '0;
      for (int unsigned half = 0; half < 2; half++) begin
        if (req_valid_i[req][half]) begin
          need[req][req_bank_i[req][half]] = 1'b1;
        end
      end
      asked[req] = |req_valid_i[req];
    end

    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      int unsigned owners;
      owners = 0;
      bank_ok[bank] = 1'b1;
      for (int unsigned req = 0; req < REQUESTERS; req++) begin
        if (grant[req] && need[req][bank]) begin
          owners++;
          bank_ok[bank] &= sram_req[bank] && sram_we[bank] == req_write_i[req] &&
              sram_addr[bank] == req_row_i[req];
          for (int unsigned half = 0; half < 2; half++) begin
            if (req_valid_i[req][half] && req_bank_i[req][half] == BankWidth'(bank)) begin
              bank_ok[bank] &= sram_wdata[bank] == req_code_i[req][half];
            end
          end
        end
      end
      owned_once[bank] = owners <= 1;
      if (owners == 0) begin
        bank_ok[bank] &= !sram_req[bank];
      end
    end

    for (int unsigned req = 0; req < REQUESTERS; req++) begin
      logic meets_older;
      meets_older = 1'b0;
      for (int unsigned other = 0; other < req; other++) begin
        if (grant[other] && |(need[other] & need[req])) begin
          meets_older = 1'b1;
        end
      end
      lost[req] = asked[req] && !req_block_i[req] && !grant[req] && !meets_older;
    end
  end

  // PROPERTIES
`ifdef FORMAL
  always @(posedge clk_i) begin
    for (int unsigned req = 0; req < REQUESTERS; req++) begin
      // two words of one request sit in two banks
      assume (!(&req_valid_i[req]) || req_bank_i[req][0] != req_bank_i[req][1]);
    end
    assert (&owned_once);
    assert (!(|(grant & ~asked)));
    assert (!(|(grant & req_block_i)));
    assert (&bank_ok);
    assert (!(|lost));
  end
`endif

endmodule
