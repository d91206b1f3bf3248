// Branch target buffer, fully associative on the fetch word, with two-bit counters.
`include "hii_assert.svh"

module hii_btb
  import hii_pkg::*;
#(
    parameter int unsigned Entries = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic flush_i,  // drop every entry (code changed)

    // F0 look-up
    input  pc_t        lookup_pc_i,
    output logic       predict_o,
    output logic [1:0] predict_offset_o,  // last byte of the taken branch in the word
    output pc_t        predict_target_o,

    // resolved branch from R
    input btb_update_t update_i,

    // look-up answers changed by the update of the cycle before
    output logic change_o,
    output pc_t  change_byte_o,  // last byte of the updated branch
    output logic evict_o,
    output pc_t  evict_byte_o    // last byte of the evicted taken entry
);

  localparam int unsigned WordAddrWidth = PcWidth - 2;
  localparam int unsigned IndexWidth = $clog2(Entries);
  localparam int unsigned Offsets = 4;

  typedef logic [IndexWidth-1:0] index_t;

  typedef struct packed {
    logic [WordAddrWidth-1:0] word;
    logic [1:0]               offset;
    pc_t                      target;
  } entry_t;

  logic   [Entries-1:0]      valid_q;
  logic   [Entries-1:0]      valid_d;
  logic   [Entries-1:0][1:0] counter_q;
  logic   [Entries-1:0][1:0] counter_d;
  entry_t                    entry_q      [Entries];
  index_t                    victim_q;
  index_t                    victim_d;

  // LOOK-UP
  // Among taken entries at or after the first fetched byte, the earliest branch wins
  logic   [Entries-1:0]      taken_hit;
  logic   [Offsets-1:0]      offset_hit;
  logic   [        1:0]      first_offset;
  logic   [Entries-1:0]      chosen;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      taken_hit[i] = valid_q[i] && counter_q[i][1] &&
          entry_q[i].word == lookup_pc_i[PcWidth-1:2] && entry_q[i].offset >= lookup_pc_i[1:0];
    end

    for (int o = 0; o < Offsets; o++) begin
      offset_hit[o] = 1'b0;
      for (int i = 0; i < Entries; i++) begin
        if (taken_hit[i] && entry_q[i].offset == 2'(o)) begin
          offset_hit[o] = 1'b1;
        end
      end
    end

    first_offset = 2'd3;
    for (int o = Offsets - 1; o >= 0; o--) begin
      if (offset_hit[o]) begin
        first_offset = 2'(o);
      end
    end

    chosen = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (taken_hit[i] && entry_q[i].offset == first_offset) begin
        chosen = '0;
        chosen[i] = 1'b1;
      end
    end

    predict_o = |taken_hit;
    predict_offset_o = first_offset;
    predict_target_o = '0;
    for (int i = 0; i < Entries; i++) begin
      if (chosen[i]) begin
        predict_target_o = entry_q[i].target;
      end
    end
  end

  // UPDATE
  // An entry is keyed on the word and offset of the branch's last byte
  pc_t last_byte;
  logic [Entries-1:0] update_match;
  logic any_match;
  logic any_free;
  index_t match_index;
  index_t free_index;
  index_t alloc_index;
  logic allocate;

  always_comb begin
    last_byte = update_i.pc + pc_t'(update_i.len) - pc_t'(1);

    any_match = 1'b0;
    any_free = 1'b0;
    match_index = '0;
    free_index = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      update_match[i] = valid_q[i] && entry_q[i].word == last_byte[PcWidth-1:2] &&
          entry_q[i].offset == last_byte[1:0];
      if (update_match[i]) begin
        any_match   = 1'b1;
        match_index = index_t'(i);
      end
      if (!valid_q[i]) begin
        any_free   = 1'b1;
        free_index = index_t'(i);
      end
    end

    allocate = update_i.valid && update_i.taken && !any_match;
    alloc_index = any_free ? free_index : victim_q;

    valid_d = valid_q;
    counter_d = counter_q;
    victim_d = victim_q;

    if (update_i.valid && any_match) begin
      if (update_i.taken && counter_q[match_index] != 2'd3) begin
        counter_d[match_index] = counter_q[match_index] + 2'd1;
      end else if (!update_i.taken && counter_q[match_index] != 2'd0) begin
        counter_d[match_index] = counter_q[match_index] - 2'd1;
      end
    end

    // New entries start weakly taken
    if (allocate) begin
      valid_d[alloc_index]   = 1'b1;
      counter_d[alloc_index] = 2'd2;
      if (!any_free) begin
        victim_d = victim_q + index_t'(1);
      end
    end

    if (flush_i) begin
      valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      counter_q <= '0;
      victim_q  <= '0;
    end else begin
      valid_q   <= valid_d;
      counter_q <= counter_d;
      victim_q  <= victim_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (allocate) begin
      entry_q[alloc_index] <= '{
          word: last_byte[PcWidth-1:2],
          offset: last_byte[1:0],
          target: update_i.target
      };
    end else if (update_i.valid && update_i.taken && any_match) begin
      entry_q[match_index].target <= update_i.target;
    end
  end

  // PREDICTION CHANGES
  // An update changes a look-up only when it allocates, moves a counter across the taken
  // threshold, gives a taken entry a new target or evicts a taken entry
  logic [Entries-1:0] crossing;
  logic [Entries-1:0] retarget;
  logic changed;
  logic evicted;
  pc_t victim_byte;
  logic change_q;
  pc_t change_byte_q;
  logic evict_q;
  pc_t evict_byte_q;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      crossing[i] = update_match[i] && counter_q[i] == (update_i.taken ? 2'd1 : 2'd2);
      retarget[i] = update_match[i] && update_i.taken && counter_q[i][1] &&
          entry_q[i].target != update_i.target;
    end
    changed = allocate || (update_i.valid && |(crossing | retarget));
    evicted = allocate && !any_free && counter_q[victim_q][1];
    victim_byte = {entry_q[victim_q].word, entry_q[victim_q].offset};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_q      <= 1'b0;
      change_byte_q <= '0;
      evict_q       <= 1'b0;
      evict_byte_q  <= '0;
    end else begin
      change_q <= changed;
      evict_q  <= evicted;
      if (changed) begin
        change_byte_q <= last_byte;
      end
      if (evicted) begin
        evict_byte_q <= victim_byte;
      end
    end
  end

  assign change_o = change_q;
  assign change_byte_o = change_byte_q;
  assign evict_o = evict_q;
  assign evict_byte_o = evict_byte_q;

  // ASSERTIONS
  `HII_ASSERT(BtbUpdateLength, update_i.valid |-> update_i.len != 3'd0, clk_i, rst_ni)
  `HII_ASSERT(BtbNoDuplicate, $onehot0(update_match), clk_i, rst_ni)
  `HII_ASSERT_KNOWN(BtbPredictKnown, predict_o, clk_i, rst_ni)
  `HII_ASSERT(BtbTargetKnown, predict_o |-> !$isunknown(predict_target_o), clk_i, rst_ni)

endmodule
