// Order between the two cores of the cluster on the DTCM banks, decided from flops only.
`include "hii_assert.svh"

module hii_dmem_cross #(
    parameter  int unsigned BANKS = 16,
    localparam int unsigned Pairs = BANKS / 2
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [1:0][BANKS-1:0] read_banks_i,   // AC1 reads not yet granted
    input  logic [1:0][BANKS-1:0] store_banks_i,  // W store words not yet written
    input  logic [1:0]            read_clear_i,   // AC1 advances or is flushed
    output logic [1:0][BANKS-1:0] block_o,        // banks the other core takes in this cycle
    output logic [1:0]            read_lost_o,
    output logic [1:0]            store_lost_o,
    output logic [1:0]            forced_o
);

  localparam int unsigned ForceAfter = 2;

  logic [Pairs-1:0] favoured_q, favoured_d;  // core that wins a contest of the pair
  logic [1:0][1:0] wait_q, wait_d;
  logic [1:0][BANKS-1:0] wanted;
  logic [1:0][BANKS-1:0] forced_banks;
  logic [BANKS-1:0] contested;
  logic [BANKS-1:0] owner;

  // ---------------------------------------------------------------------------
  // OWNER OF EACH BANK
  // ---------------------------------------------------------------------------
  // A forced read goes first, then a store, then the favoured core of the pair. Two forced
  // reads on one bank fall back to the favoured core, which is the only case in which a
  // forced read waits on the other core.
  for (genvar core = 0; core < 2; core++) begin : gen_core
    assign wanted[core] = read_banks_i[core] | store_banks_i[core];
    assign forced_banks[core] = forced_o[core] ? read_banks_i[core] : '0;
    assign forced_o[core] = 32'(wait_q[core]) >= ForceAfter;
  end

  assign contested = wanted[0] & wanted[1];

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (forced_banks[0][bank] != forced_banks[1][bank]) begin
        owner[bank] = forced_banks[1][bank];
      end else if (!forced_banks[0][bank] && store_banks_i[0][bank] != store_banks_i[1][bank]) begin
        owner[bank] = store_banks_i[1][bank];
      end else begin
        owner[bank] = favoured_q[bank/2];
      end
    end
  end

  for (genvar core = 0; core < 2; core++) begin : gen_block
    assign block_o[core] = contested & (core == 0 ? owner : ~owner);
    assign read_lost_o[core] = |(read_banks_i[core] & block_o[core]);
    assign store_lost_o[core] = |(store_banks_i[core] & block_o[core]);
  end

  // ---------------------------------------------------------------------------
  // FAVOURED CORE
  // ---------------------------------------------------------------------------
  // The bit passes in every cycle in which the favoured core wins either bank of the pair
  // against the other core.
  always_comb begin
    for (int unsigned pair = 0; pair < Pairs; pair++) begin
      logic won;
      won = 1'b0;
      for (int unsigned half = 0; half < 2; half++) begin
        if (contested[2*pair+half] && owner[2*pair+half] == favoured_q[pair]) begin
          won = 1'b1;
        end
      end
      favoured_d[pair] = favoured_q[pair] ^ won;
    end
  end

  // ---------------------------------------------------------------------------
  // READ WAIT
  // ---------------------------------------------------------------------------
  // Every cycle lost to the other core counts, and cycles lost to the own stores keep the
  // count. The count ends with the reads of the packet.
  always_comb begin
    for (int unsigned core = 0; core < 2; core++) begin
      if (read_clear_i[core] || read_banks_i[core] == '0) begin
        wait_d[core] = '0;
      end else if (read_lost_o[core] && !forced_o[core]) begin
        wait_d[core] = wait_q[core] + 1'b1;
      end else begin
        wait_d[core] = wait_q[core];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      favoured_q <= '0;
      wait_q     <= '0;
    end else begin
      favoured_q <= favoured_d;
      wait_q     <= wait_d;
    end
  end

  // ---------------------------------------------------------------------------
  // INVARIANTS
  // ---------------------------------------------------------------------------
  `HII_ASSERT_INIT(PairsOfBanks_A, BANKS % 2 == 0)
  `HII_ASSERT(OneOwner_A, (block_o[0] & block_o[1]) == '0, clk_i, rst_ni)
  `HII_ASSERT(ContestDecided_A, (block_o[0] | block_o[1]) == contested, clk_i, rst_ni)
  `HII_ASSERT(WaitBounded_A, 32'(wait_q[0]) <= ForceAfter && 32'(wait_q[1]) <= ForceAfter, clk_i,
              rst_ni)
  `HII_COVER(BothForced_C, &forced_o && |(forced_banks[0] & forced_banks[1]), clk_i, rst_ni)
  `HII_COVER(ForcedOverStore_C, forced_o[0] && |(forced_banks[0] & store_banks_i[1]), clk_i, rst_ni)

endmodule
