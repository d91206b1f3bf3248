// Fixed-priority bank arbiter of the DTCM: a requester gets all of its banks or none.
`include "hii_assert.svh"

module hii_dmem_arb #(
    parameter int unsigned BANKS = 16,
    parameter int unsigned ROW_WIDTH = 11,
    parameter int unsigned REQUESTERS = 12,
    parameter int unsigned CODE_WIDTH = 22,
    // Requesters of a core see only the banks taken by shared requesters and by their own
    // core, since the cross-core order keeps the cores off each other's banks already.
    parameter logic [REQUESTERS-1:0] SHARED = '1,
    parameter logic [REQUESTERS-1:0] SECOND = '0,  // of core 1, the rest of core 0
    localparam int unsigned BankWidth = $clog2(BANKS)
) (
    input logic clk_i,
    input logic rst_ni,
    // requesters, highest priority at index 0, each with up to two words
    input logic [REQUESTERS-1:0][1:0] req_valid_i,
    input logic [REQUESTERS-1:0][1:0][BankWidth-1:0] req_bank_i,
    input logic [REQUESTERS-1:0][ROW_WIDTH-1:0] req_row_i,
    input logic [REQUESTERS-1:0] req_write_i,
    input logic [REQUESTERS-1:0][1:0][CODE_WIDTH-1:0] req_code_i,
    input logic [REQUESTERS-1:0] req_block_i,  // may not be granted
    output logic [REQUESTERS-1:0] grant_o,
    // banks
    output logic [BANKS-1:0] sram_req_o,
    output logic [BANKS-1:0] sram_we_o,
    output logic [BANKS-1:0][ROW_WIDTH-1:0] sram_addr_o,
    output logic [BANKS-1:0][CODE_WIDTH-1:0] sram_wdata_o
);

  logic [REQUESTERS-1:0][BANKS-1:0] need;
  logic [REQUESTERS-1:0][REQUESTERS-1:0] conflict;  // [req][older]
  logic [REQUESTERS-1:0][1:0][BANKS-1:0] select;

  // BANKS NEEDED
  always_comb begin
    for (int unsigned req = 0; req < REQUESTERS; req++) begin
      need[req] = '0;
      for (int unsigned half = 0; half < 2; half++) begin
        if (req_valid_i[req][half]) begin
          need[req][req_bank_i[req][half]] = 1'b1;
        end
      end
    end
  end

  // CONFLICTS
  // Pairs of requests are compared on their banks beside the priority chain, so each step of
  // the chain is one AND-OR of the grants above rather than a vector of taken banks.
  function automatic logic [REQUESTERS-1:0][REQUESTERS-1:0] seen_pairs();
    logic [REQUESTERS-1:0][REQUESTERS-1:0] pairs;
    for (int unsigned req = 0; req < REQUESTERS; req++) begin
      for (int unsigned older = 0; older < REQUESTERS; older++) begin
        pairs[req][older] = SHARED[req] || SHARED[older] || SECOND[req] == SECOND[older];
      end
    end
    return pairs;
  endfunction

  localparam logic [REQUESTERS-1:0][REQUESTERS-1:0] Sees = seen_pairs();  // [req][older]

  always_comb begin
    conflict = '0;
    for (int unsigned req = 0; req < REQUESTERS; req++) begin
      for (int unsigned older = 0; older < req; older++) begin
        conflict[req][older] = Sees[req][older] && |(need[req] & need[older]);
      end
    end
  end

  // PRIORITY
  always_comb begin
    grant_o = '0;
    for (int unsigned req = 0; req < REQUESTERS; req++) begin
      logic lost;
      lost = 1'b0;
      for (int unsigned older = 0; older < req; older++) begin
        lost = lost || conflict[req][older] && grant_o[older];
      end
      grant_o[req] = (|need[req]) && !req_block_i[req] && !lost;
    end
  end

  // BANK MUX
  always_comb begin
    for (int unsigned req = 0; req < REQUESTERS; req++) begin
      for (int unsigned half = 0; half < 2; half++) begin
        select[req][half] = '0;
        if (grant_o[req] && req_valid_i[req][half]) begin
          select[req][half][req_bank_i[req][half]] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    sram_req_o   = '0;
    sram_we_o    = '0;
    sram_addr_o  = '0;
    sram_wdata_o = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned req = 0; req < REQUESTERS; req++) begin
        for (int unsigned half = 0; half < 2; half++) begin
          if (select[req][half][bank]) begin
            sram_req_o[bank]   = 1'b1;
            sram_we_o[bank]    = sram_we_o[bank] | req_write_i[req];
            sram_addr_o[bank]  = sram_addr_o[bank] | req_row_i[req];
            sram_wdata_o[bank] = sram_wdata_o[bank] | req_code_i[req][half];
          end
        end
      end
    end
  end

  // INVARIANTS
`ifndef SYNTHESIS
  logic [BANKS-1:0] driver_count_ok;

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      int unsigned drivers;
      drivers = 0;
      for (int unsigned req = 0; req < REQUESTERS; req++) begin
        for (int unsigned half = 0; half < 2; half++) begin
          drivers += 32'(select[req][half][bank]);
        end
      end
      driver_count_ok[bank] = drivers <= 1;
    end
  end

  `HII_ASSERT(OneDriverPerBank_A, &driver_count_ok, clk_i, rst_ni)

  // Banks of the granted requesters above each one that it sees
  logic [REQUESTERS-1:0][BANKS-1:0] taken_before;

  always_comb begin
    for (int unsigned req = 0; req < REQUESTERS; req++) begin
      taken_before[req] = '0;
      for (int unsigned older = 0; older < req; older++) begin
        if (grant_o[older] && Sees[req][older]) begin
          taken_before[req] = taken_before[req] | need[older];
        end
      end
    end
  end

  for (genvar req = 0; req < REQUESTERS; req++) begin : gen_free_check
    `HII_ASSERT(GrantFree_A, grant_o[req] |-> !(|(need[req] & taken_before[req])), clk_i, rst_ni)
  end
`endif

  for (genvar req = 0; req < REQUESTERS; req++) begin : gen_check
    `HII_ASSERT(TwoHalvesTwoBanks_A, &req_valid_i[req] |-> req_bank_i[req][0] != req_bank_i[req][1],
                clk_i, rst_ni)
  end

endmodule
