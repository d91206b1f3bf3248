// Order between the two cores of the cluster on the DTCM banks, decided from flops only.
`include "hii_assert.svh"

module hii_dmem_cross #(
    parameter  int unsigned BANKS = 16,
    localparam int unsigned Pairs = BANKS / 2
) (
    input logic clk_i,
    input logic rst_ni,
    input hii_pkg::dm_banks_t [1:0] banks_i,  // registered by the cores
    input logic [1:0][2:0] read_done_i,  // B, C, D of AC1 read
    input logic [1:0][1:0][1:0] store_done_i,  // words of E and F written
    input logic [1:0] read_valid_i,  // AC1 may read in this cycle
    input logic [1:0] read_clear_i,  // AC1 advances or is flushed
    input logic [1:0][2:0][BANKS-1:0] read_need_i,  // banks asked in this cycle
    input logic [1:0][1:0][1:0][BANKS-1:0] store_need_i,
    output logic [1:0][BANKS-1:0] block_o,  // banks the core may not take
    output logic [1:0] read_lost_o,
    output logic [1:0] store_lost_o,
    output logic [1:0] forced_o
);

  localparam int unsigned ForceAfter = 2;

  logic [Pairs-1:0] favoured_q, favoured_d;  // core that wins a contest of the pair
  logic [1:0][1:0] wait_q, wait_d;
  logic [1:0] live_q, live_d;  // AC1 read in the cycle before, or a new packet
  logic lead_q, lead_d;  // the core forced first
  logic tie_q, tie_d;  // the core that leads when both are forced in one cycle
  logic [1:0][BANKS-1:0] live_reads;
  logic [1:0][BANKS-1:0] able;  // banks a request of the core may take
  logic [1:0][BANKS-1:0] wanted;
  logic [1:0][BANKS-1:0] forced_banks;
  logic [BANKS-1:0] contested;
  logic [BANKS-1:0] owner;
  logic [1:0][BANKS-1:0] read_banks;  // AC1 reads not yet made
  logic [1:0][BANKS-1:0] store_banks;  // W store words not yet written

  // ---------------------------------------------------------------------------
  // PENDING BANKS
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned core = 0; core < 2; core++) begin
      read_banks[core]  = '0;
      store_banks[core] = '0;
      for (int unsigned port = 0; port < 3; port++) begin
        if (!read_done_i[core][port]) begin
          read_banks[core] = read_banks[core] | banks_i[core].rd[port][BANKS-1:0];
        end
      end
      for (int unsigned port = 0; port < 2; port++) begin
        for (int unsigned half = 0; half < 2; half++) begin
          if (!store_done_i[core][port][half]) begin
            store_banks[core] = store_banks[core] | banks_i[core].wr[port][half][BANKS-1:0];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OWNER OF EACH BANK
  // ---------------------------------------------------------------------------
  // Reads of a packet that waits in AC1 for its own older store (memory RAW, serializing
  // access) take part in the contest again one cycle after they ask again, so that such a
  // packet does not keep banks from the other core. A forced read goes first, then a store,
  // then the favoured core of the pair. When both cores are forced, the one forced first keeps
  // its banks until its reads are made, and reads forced in the same cycle take turns by the
  // tie bit.
  for (genvar core = 0; core < 2; core++) begin : gen_core
    assign live_reads[core] = live_q[core] ? read_banks[core] : '0;
    assign wanted[core] = live_reads[core] | store_banks[core];
    assign able[core] = read_banks[core] | store_banks[core];
    assign forced_banks[core] = forced_o[core] ? live_reads[core] : '0;
    assign forced_o[core] = 32'(wait_q[core]) >= ForceAfter;
  end

  assign contested = wanted[0] & wanted[1];

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (forced_banks[0][bank] && forced_banks[1][bank]) begin
        owner[bank] = lead_q;
      end else if (forced_banks[0][bank] || forced_banks[1][bank]) begin
        owner[bank] = forced_banks[1][bank];
      end else if (store_banks[0][bank] != store_banks[1][bank]) begin
        owner[bank] = store_banks[1][bank];
      end else begin
        owner[bank] = favoured_q[bank/2];
      end
    end
  end

  // A core keeps off every bank the other core may use, unless it wants the bank itself and
  // the other core does not or loses it. A request that is not wanted in this cycle therefore
  // waits wherever the other core may ask.
  for (genvar core = 0; core < 2; core++) begin : gen_block
    localparam int unsigned Other = 1 - core;

    logic [BANKS-1:0] kept;

    assign kept = wanted[core] & (~wanted[Other] | (core == 0 ? ~owner : owner));
    assign block_o[core] = able[Other] & ~kept;
    assign read_lost_o[core] = |(read_banks[core] & block_o[core]);
    assign store_lost_o[core] = |(store_banks[core] & block_o[core]);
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
  // Every cycle in which the other core keeps a bank of a read counts, also while the read
  // waits for its own core, and cycles lost to the own stores keep the count. The count ends
  // with the reads of the packet.
  always_comb begin
    for (int unsigned core = 0; core < 2; core++) begin
      live_d[core] = read_clear_i[core] || read_valid_i[core];
      if (read_clear_i[core] || read_banks[core] == '0) begin
        wait_d[core] = '0;
      end else if (read_lost_o[core] && !forced_o[core]) begin
        wait_d[core] = wait_q[core] + 1'b1;
      end else begin
        wait_d[core] = wait_q[core];
      end
    end
  end

  // A core forced alone leads into the next cycle, and a tie passes the lead for the next tie
  always_comb begin
    unique case (forced_o)
      2'b01:   lead_d = 1'b0;
      2'b10:   lead_d = 1'b1;
      2'b11:   lead_d = lead_q;
      default: lead_d = tie_q;
    endcase
    tie_d = &forced_o ? !lead_q : tie_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      favoured_q <= '0;
      wait_q     <= '0;
      live_q     <= '1;
      lead_q     <= 1'b0;
      tie_q      <= 1'b0;
    end else begin
      favoured_q <= favoured_d;
      wait_q     <= wait_d;
      live_q     <= live_d;
      lead_q     <= lead_d;
      tie_q      <= tie_d;
    end
  end

  // ---------------------------------------------------------------------------
  // INVARIANTS
  // ---------------------------------------------------------------------------
  `HII_ASSERT_INIT(PairsOfBanks_A, BANKS % 2 == 0)

  // Every request of a core is in its bank vectors
  for (genvar core = 0; core < 2; core++) begin : gen_vector_check
    for (genvar port = 0; port < 3; port++) begin : gen_read
      `HII_ASSUME(ReadInBanks_A,
                  (read_need_i[core][port] & ~banks_i[core].rd[port][BANKS-1:0]) == '0, clk_i,
                  rst_ni)
    end
    for (genvar port = 0; port < 2; port++) begin : gen_store
      for (genvar half = 0; half < 2; half++) begin : gen_half
        `HII_ASSUME(
            StoreInBanks_A,
            (store_need_i[core][port][half] & ~banks_i[core].wr[port][half][BANKS-1:0]) == '0,
            clk_i, rst_ni)
      end
    end
  end
  `HII_ASSERT(OneOwner_A, (~block_o[0] & ~block_o[1] & able[0] & able[1]) == '0, clk_i, rst_ni)
  `HII_ASSERT(ContestDecided_A, (block_o[0] & block_o[1] & contested) == '0, clk_i, rst_ni)
  `HII_ASSERT(WaitBounded_A, 32'(wait_q[0]) <= ForceAfter && 32'(wait_q[1]) <= ForceAfter, clk_i,
              rst_ni)
  `HII_COVER(BothForced_C, &forced_o && |(forced_banks[0] & forced_banks[1]), clk_i, rst_ni)
  `HII_COVER(ForcedOverStore_C, forced_o[0] && |(forced_banks[0] & store_banks[1]), clk_i, rst_ni)
  `HII_COVER(NotLive_C, !live_q[0] && read_banks[0] != '0, clk_i, rst_ni)

endmodule
