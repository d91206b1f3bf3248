// SECDED check of the instruction cache's two ways as read, the hit and the victim way.
`include "hii_assert.svh"

module hii_icache_check #(
    parameter int unsigned TAG_WIDTH = 13,
    parameter int unsigned ENTRY_CHECK_WIDTH = 6,
    parameter int unsigned DATA_CHECK_WIDTH = 7,
    parameter int unsigned SYNDROME_WIDTH = 7,
    localparam int unsigned EntryWidth = TAG_WIDTH + 1,
    localparam int unsigned EntryCodeWidth = EntryWidth + ENTRY_CHECK_WIDTH,
    localparam int unsigned DataCodeWidth = 32 + DATA_CHECK_WIDTH
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i, // the arrays were read for a lookup

    input logic [          1:0][EntryCodeWidth-1:0] tag_rdata_i,
    input logic [          1:0][ DataCodeWidth-1:0] data_rdata_i,
    input logic [TAG_WIDTH-1:0]                     tag_i,         // of the word looked up
    input logic                                     enable_i,
    input logic                                     lock_i,
    input logic                                     lru_i,         // way to replace next in the set

    output logic [1:0] tag_bad_o,
    output logic [1:0] match_o,
    output logic hit_way_o,
    output logic data_fault_o,  // a bad word in the matching way
    output logic lookup_hit_o,
    output logic code_error_o,
    output logic victim_o,
    output logic [SYNDROME_WIDTH-1:0] tag_syndrome_o,
    output logic [SYNDROME_WIDTH-1:0] data_syndrome_o
);

  typedef struct packed {
    logic valid;
    logic [TAG_WIDTH-1:0] tag;
  } entry_t;

  // ---------------------------------------------------------------------------
  // CODE CHECK
  // ---------------------------------------------------------------------------
  // A code is checked by encoding its data again, so any non-zero syndrome is a mismatch
  logic [1:0][EntryCodeWidth-1:0] tag_recode;
  logic [1:0][DataCodeWidth-1:0] data_recode;
  entry_t [1:0] entry;
  logic [1:0] data_bad;
  logic [1:0] usable;

  for (genvar way = 0; way < 2; way++) begin : gen_check
    hii_secded_enc #(
        .DATA_WIDTH (EntryWidth),
        .CHECK_WIDTH(ENTRY_CHECK_WIDTH)
    ) u_tag_enc (
        .data_i(tag_rdata_i[way][EntryWidth-1:0]),
        .code_o(tag_recode[way])
    );

    hii_secded_enc #(
        .DATA_WIDTH (32),
        .CHECK_WIDTH(DATA_CHECK_WIDTH)
    ) u_data_enc (
        .data_i(data_rdata_i[way][31:0]),
        .code_o(data_recode[way])
    );

    assign entry[way]     = tag_rdata_i[way][EntryWidth-1:0];
    assign tag_bad_o[way] = tag_recode[way] != tag_rdata_i[way];
    assign data_bad[way]  = data_recode[way] != data_rdata_i[way];
    assign usable[way]    = !tag_bad_o[way] && entry[way].valid;
    assign match_o[way]   = usable[way] && entry[way].tag == tag_i;
  end

  assign hit_way_o = match_o[1];
  assign data_fault_o = |(match_o & data_bad);
  assign lookup_hit_o = enable_i && |match_o && !(|tag_bad_o) && !data_fault_o;

  // A cancelled lookup that found a code error still refetches its line without an answer, so
  // that the broken entry is replaced and no later lookup reports the same upset again.
  assign code_error_o = enable_i && (|tag_bad_o || data_fault_o);

  always_comb begin
    logic bad_way;
    bad_way = !tag_bad_o[0];
    tag_syndrome_o = SYNDROME_WIDTH'(tag_recode[bad_way][EntryCodeWidth-1-:ENTRY_CHECK_WIDTH] ^
                                     tag_rdata_i[bad_way][EntryCodeWidth-1-:ENTRY_CHECK_WIDTH]);
    data_syndrome_o = SYNDROME_WIDTH'(data_recode[hit_way_o][DataCodeWidth-1-:DATA_CHECK_WIDTH] ^
                                      data_rdata_i[hit_way_o][DataCodeWidth-1-:DATA_CHECK_WIDTH]);
  end

  // ---------------------------------------------------------------------------
  // VICTIM
  // ---------------------------------------------------------------------------
  // A way holding the line is refetched in place, also when locked. Otherwise the lock
  // leaves way 1, and without it an invalid or broken entry goes before the LRU way.
  always_comb begin
    if (|match_o) begin
      victim_o = hit_way_o;
    end else if (lock_i) begin
      victim_o = 1'b1;
    end else if (!usable[0]) begin
      victim_o = 1'b0;
    end else if (!usable[1]) begin
      victim_o = 1'b1;
    end else begin
      victim_o = lru_i;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HII_ASSERT(OneMatch_A, valid_i |-> $onehot0(match_o), clk_i, rst_ni)
  `HII_ASSERT(SyndromeOnError_A,
              valid_i && code_error_o && !(|tag_bad_o) |-> data_syndrome_o != '0, clk_i, rst_ni)

endmodule
