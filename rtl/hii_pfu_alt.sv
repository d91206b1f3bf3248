// Alternate-path fill of the conditional branch at the queue head, and its D hold.
`include "hii_assert.svh"

module hii_pfu_alt
  import hii_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  iq_window_t            window_i,
    input  logic                  head_ok_i,     // the head is the packet D expects
    input  logic                  user_i,
    input  logic       [1:0]      alt_idle_i,    // buffers idle in fetch
    input  logic       [1:0]      alt_busy_i,    // buffers owned in AD to R
    input  logic       [1:0][1:0] alt_left_i,    // words each fill has to request
    input  logic                  alt_older_i,
    input  logic                  itcm_ext_i,    // slave or debug access to the ITCM
    input  logic                  cand_valid_i,
    input  logic                  cand_alt_i,    // the candidate takes a buffer
    input  logic                  cand_jump_i,   // b, bcc, call or ret
    input  logic       [2:1]      flight_alt_i,  // AD and AC1 own a buffer
    input  logic       [2:1]      flight_tag_i,
    input  logic                  dispatch_i,
    output alt_fill_t             alt_fill_o,
    output logic                  alt_tag_o,     // buffer a new fill takes
    output logic                  own_o,         // the head's fill is under way
    output logic                  own_tag_o,
    output logic                  block_o,
    output logic       [1:0]      release_o,     // fill left behind by the head
    output logic                  bcc_next_o     // the head is a bcc to the next packet
);

  // Requests made from the dispatch cycle on return by the cycle the branch
  // resolves in R, counting the word that arrives with the redirect
  localparam int unsigned IssueSlots = 4;
  localparam int unsigned AltWords = 3;

  typedef logic [2:0] words_t;

  // ---------------------------------------------------------------------------
  // HEAD BRANCH
  // ---------------------------------------------------------------------------
  // A conditional branch at the queue head starts its fill before the
  // interlocks decide its dispatch, which keeps them off the path to the fetch
  // port. The buffer stays with the head while it waits and is released if
  // the head changes. bcc and ccall are recognized from the window bytes
  // alone: four bytes, condition then k16, never the second of a pair. A bcc
  // to the next packet continues there on both paths, so it takes no buffer.
  logic  [6:0] head_opcode;
  word_t       head_offset;
  logic        head_backward;
  pc_t         head_target;
  logic        head_next;
  logic        head_branch;

  assign head_opcode = window_i.bytes[0].data[6:0];
  assign head_offset = {window_i.bytes[3].data, window_i.bytes[2].data};
  assign head_backward = head_offset[WordWidth-1] && head_opcode == OpBcc;
  assign head_target = window_i.pc + pc_t'(signed'(head_offset));
  assign head_next = head_opcode == OpBcc && head_offset == word_t'(4);
  assign head_branch = head_ok_i && window_i.bytes[3].valid && !window_i.bytes[0].data[7] &&
                       (head_opcode == OpBcc && !head_next || head_opcode == OpCcall);

  // ---------------------------------------------------------------------------
  // FILL
  // ---------------------------------------------------------------------------
  logic       fill_valid_q;
  logic       fill_tag_q;
  pc_t        fill_pc_q;
  logic [1:0] alt_free;
  logic       alt_tag;
  logic       fill_own;
  logic       fill_new;
  logic       fill_taken;  // the buffer leaves with the dispatched branch
  logic       other_left;  // the other buffer has requests left
  logic       spare;

  always_comb begin
    for (int unsigned tag = 0; tag < 2; tag++) begin
      alt_free[tag] = alt_idle_i[tag] && !alt_busy_i[tag] &&
          !(fill_valid_q && fill_tag_q == 1'(tag));
    end
  end

  assign alt_tag  = !alt_free[0];
  assign fill_own = fill_valid_q && head_branch && window_i.pc == fill_pc_q;
  assign fill_new = head_branch && !fill_own && |alt_free;

  always_comb begin
    alt_fill_o = '0;
    alt_fill_o.spare = spare;
    if (fill_new) begin
      alt_fill_o.valid = 1'b1;
      alt_fill_o.tag = alt_tag;
      alt_fill_o.target = head_backward || window_i.bytes[3].btb_taken && head_opcode == OpBcc ?
          window_i.pc + pc_t'(4) : head_target;
      alt_fill_o.user = user_i;
    end
  end

  // A faulting packet takes no buffer: the fill stays pending and is released
  // once the head moves on.
  assign fill_taken = dispatch_i && cand_alt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
      fill_tag_q <= 1'b0;
      fill_pc_q <= '0;
    end else if (fill_new && !fill_taken) begin
      fill_valid_q <= 1'b1;
      fill_tag_q <= alt_tag;
      fill_pc_q <= window_i.pc;
    end else if (!fill_own || fill_taken) begin
      fill_valid_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // D HOLD
  // ---------------------------------------------------------------------------
  // The fill requests one word a cycle after an older fill's remaining words.
  // The branch waits in D while its last word could not return before it
  // resolves. A slave or debug access present in the cycle before can take
  // the ITCM port once in those cycles, and the redirect of a backward branch
  // without a BTB mark restarts fetch ahead of the fill, so each leaves one
  // request slot fewer.
  logic   itcm_ext_q;
  logic   own_redirect;
  words_t words_left;
  words_t slots;
  logic   late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itcm_ext_q <= 1'b0;
    end else begin
      itcm_ext_q <= itcm_ext_i;
    end
  end

  always_comb begin
    if (fill_own) begin
      words_left = words_t'(alt_left_i[fill_tag_q]);
      if (alt_older_i != fill_tag_q) begin
        words_left += words_t'(alt_left_i[!fill_tag_q]);
      end
    end else begin
      words_left = words_t'(AltWords) + words_t'(alt_left_i[!alt_tag]);
    end
    own_redirect = head_backward && !window_i.bytes[3].btb_taken;
    slots = words_t'(IssueSlots) - words_t'(itcm_ext_q) - words_t'(own_redirect);
    late = words_left > slots;
  end

  // A fill with a request to spare lets the predicted path, which fetch follows sequentially,
  // take the request of this cycle. This is offered only while the branch is at the head, up
  // to its dispatch cycle, so the fill still has a request in each later cycle that the hold
  // counts. A branch that redirects fetch from D needs its spare request for that redirect,
  // and an older fill with words left keeps its requests.
  always_comb begin
    if (fill_own) begin
      other_left = alt_left_i[!fill_tag_q] != 2'd0;
    end else begin
      other_left = alt_left_i[!alt_tag] != 2'd0;
    end
    spare = (fill_own || fill_new) && !own_redirect && !other_left && words_left < slots;
  end

  // A redirect from D restarts fetch in the next cycle, ahead of the fill of a
  // branch in AD or AC1. A jump waits while that fill has no request to spare,
  // judged by its kind alone to keep the target adder off the hold. D never
  // redirects for a b, bcc or call with a BTB mark on its last byte, so that one
  // goes on. A ret waits either way, because D can correct its mark.
  logic   [2:1] flight_late;
  words_t       flight_left;
  logic         jump_marked;

  always_comb begin
    unique case (head_opcode)
      OpB, OpCall:          jump_marked = window_i.bytes[2].valid && window_i.bytes[2].btb_taken;
      OpBl, OpCalll, OpBcc: jump_marked = window_i.bytes[3].valid && window_i.bytes[3].btb_taken;
      default:              jump_marked = 1'b0;
    endcase
  end

  always_comb begin
    flight_late = '0;
    for (int unsigned stage = 1; stage <= 2; stage++) begin
      flight_left = words_t'(alt_left_i[flight_tag_i[stage]]);
      if (alt_older_i != flight_tag_i[stage]) begin
        flight_left += words_t'(alt_left_i[!flight_tag_i[stage]]);
      end
      flight_late[stage] = flight_alt_i[stage] &&
          flight_left >= words_t'(IssueSlots - stage) - words_t'(itcm_ext_q);
    end
  end

  assign block_o = cand_valid_i && (cand_alt_i && (!fill_own && !fill_new || late) ||
                                    cand_jump_i && !jump_marked && |flight_late);

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign alt_tag_o = alt_tag;
  assign own_o = fill_own;
  assign own_tag_o = fill_tag_q;
  assign bcc_next_o = head_next && !window_i.bytes[0].data[7];

  always_comb begin
    release_o = '0;
    if (fill_valid_q && !fill_own) begin
      release_o[fill_tag_q] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HII_ASSERT(AltFillFree_A, !alt_fill_o.valid || !alt_busy_i[alt_fill_o.tag], clk_i, rst_ni)
  `HII_ASSERT(AltTakenOwned_A, fill_taken |-> fill_own || fill_new, clk_i, rst_ni)
  `HII_ASSERT(AltDispatchOnTime_A, fill_taken |-> words_left <= words_t'(IssueSlots), clk_i, rst_ni)
  `HII_COVER(AltHoldLate_C, cand_valid_i && cand_alt_i && (fill_own || fill_new) && late, clk_i,
             rst_ni)
  `HII_COVER(AltHoldItcm_C, block_o && itcm_ext_q, clk_i, rst_ni)

endmodule
