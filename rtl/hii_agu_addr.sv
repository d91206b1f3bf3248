// Operand addresses of the address stage: five memory operands and their checks.
`include "hii_assert.svh"

module hii_agu_addr
  import hii_pkg::*;
#(
    parameter  int unsigned DTCM_WORDS = 32768,
    localparam int unsigned NumCirc    = 9,      // r0..r7 and c have a circular buffer
    localparam int unsigned NumMemops  = 5       // B, C, D, E, F
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  packet_t                 ad_pkt_i,
    // verilator lint_on UNUSEDSIGNAL
    input  word_t                   t0_i,
    input  word_t                   t1_i,
    input  word_t                   spec_i       [ NumPtr],
    input  logic                    spec_par_i   [ NumPtr],
    input  word_t                   bsa_i        [NumCirc],
    input  logic                    bsa_par_i    [NumCirc],
    input  word_t                   bk_i         [NumCirc],
    input  logic                    bk_par_i     [NumCirc],
    input  word_t                   st2_i,
    input  logic                    st2_par_i,
    output daddr_t  [NumMemops-1:0] addr_o,
    output word_t   [NumMemops-1:0] ptr_next_o,
    output logic    [NumMemops-1:0] circ_reg_o,              // pointer with a circular buffer
    output logic    [NumMemops-1:0] ptr_par_bad_o,
    output logic    [NumMemops-1:0] st2_par_bad_o,
    output logic    [NumMemops-1:0] bsa_par_bad_o,
    output logic    [NumMemops-1:0] bk_par_bad_o,
    output logic    [NumMemops-1:0] addr_bad_o,
    output logic    [NumMemops-1:0] addr_mmr_o
);

  localparam int unsigned SumWidth = 20;  // pointer, step, start and size, exact

  typedef logic signed [SumWidth-1:0] sum_t;

  typedef struct packed {
    logic legal;  // DTCM, register window or external window
    logic mmr;    // register window
  } addr_check_t;

  typedef struct packed {
    daddr_t addr;
    addr_check_t check;  // checks of addr
    word_t ptr_next;
    logic circ;  // update goes through the wrap
    logic reads_st2;  // update of r0..r7 or c that may be circular
    logic reads_ptr;
  } agen_t;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic word_t bit_reverse(input word_t value);
    word_t result;
    for (int unsigned index = 0; index < WordWidth; index++) begin
      result[index] = value[WordWidth-1-index];
    end
    return result;
  endfunction

  function automatic sum_t sext_word(input word_t value);
    return sum_t'(signed'(value));
  endfunction

  function automatic addr_check_t check_addr(input daddr_t addr, input logic wide);
    addr_check_t check;
    daddr_t word;
    word = {addr[WordWidth-1:1], addr[0] && !wide};
    check.mmr = word >= MmrBase && word <= MmrLast;
    check.legal = 32'(word) < DTCM_WORDS || check.mmr || word >= ExtDataBase;
    return check;
  endfunction

  // One memory operand: address and pointer after. The circ and step fields
  // are decided by the caller, and the address field is the output.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic agen_t agen(input memop_t op, input word_t ptr, input word_t t0,
                                 input word_t t1, input logic circ_en, input word_t bsa,
                                 input word_t bk);
    agen_t result;
    sum_t base;
    sum_t step;
    sum_t sum;
    sum_t bsa_ext;
    sum_t bk_ext;
    sum_t below;
    sum_t beyond;
    sum_t wrap_down;
    sum_t wrap_up;
    word_t wrapped;
    word_t aligned;
    word_t size;
    logic circular;

    addr_check_t sum_check;
    addr_check_t wrapped_check;

    base = sum_t'({4'b0000, ptr});
    aligned = op.wide ? {ptr[WordWidth-1:1], 1'b0} : ptr;
    size = op.wide ? 16'd2 : 16'd1;
    circular = 1'b0;
    unique case (op.mode)
      AmPostInc: step = sum_t'(size);
      AmPostDec: step = -sum_t'(size);
      AmPostT0: step = sext_word(t0);
      AmPostSubT0: step = -sext_word(t0);
      AmPostT1: step = sext_word(t1);
      AmPostSubT1: step = -sext_word(t1);
      AmOffset, AmPreAdd, AmPostAdd: step = sext_word(op.k);
      default: step = '0;
    endcase
    sum = base + step;

    // Once-wrapped circular update. The wrapped sums and the two compares
    // against the buffer are separate sums of the same rows, so they run in
    // parallel and one select follows.
    bsa_ext = sum_t'({4'b0000, bsa});
    bk_ext = sum_t'({4'b0000, bk});
    below = base + step - bsa_ext;
    beyond = base + step - bsa_ext - bk_ext;
    wrap_down = base + step - bk_ext;
    wrap_up = base + step + bk_ext;

    // The address checks run on each candidate beside the adds, and the mode
    // picks a check as it picks the address, so no compare follows the select.
    sum_check = check_addr(sum[WordWidth-1:0], op.wide);
    if (bk == '0) begin
      wrapped = sum[WordWidth-1:0];
      wrapped_check = sum_check;
    end else if (!beyond[SumWidth-1]) begin
      wrapped = wrap_down[WordWidth-1:0];
      wrapped_check = check_addr(wrap_down[WordWidth-1:0], op.wide);
    end else if (below[SumWidth-1]) begin
      wrapped = wrap_up[WordWidth-1:0];
      wrapped_check = check_addr(wrap_up[WordWidth-1:0], op.wide);
    end else begin
      wrapped = sum[WordWidth-1:0];
      wrapped_check = sum_check;
    end

    result.reads_ptr = op.valid && op.ptr != PtrAbs && op.mode != AmAbs;
    result.reads_st2 = 1'b0;
    result.addr = ptr;
    result.check = check_addr(ptr, op.wide);
    result.ptr_next = ptr;
    unique case (op.mode)
      AmPostInc, AmPostDec, AmPostT0, AmPostSubT0, AmPostT1, AmPostSubT1, AmPostAdd: begin
        circular = circ_en;
        result.ptr_next = circular ? wrapped : sum[WordWidth-1:0];
      end
      AmPreAdd: begin
        circular = circ_en;
        result.ptr_next = circular ? wrapped : sum[WordWidth-1:0];
        result.addr = result.ptr_next;
        result.check = circular ? wrapped_check : sum_check;
      end
      AmBitRev: result.ptr_next = bit_reverse(bit_reverse(ptr) + bit_reverse(t0));
      AmOffset: begin
        result.addr  = sum[WordWidth-1:0];
        result.check = sum_check;
      end
      AmAbs: begin
        result.addr  = op.k;
        result.check = check_addr(op.k, op.wide);
      end
      AmPush: begin
        result.ptr_next = aligned - size;
        result.addr = result.ptr_next;
        result.check = check_addr(result.addr, op.wide);
      end
      AmPop: begin
        result.addr = aligned;
        result.check = check_addr(aligned, op.wide);
        result.ptr_next = aligned + size;
      end
      AmFrame: begin
        result.addr = {ptr[WordWidth-1:1], 1'b0} + op.k;
        result.check = check_addr(result.addr, op.wide);
        result.ptr_next = result.addr;
      end
      default:  ;
    endcase
    if (op.wide) begin
      result.addr[0] = 1'b0;
    end
    result.circ = circular;
    result.reads_st2 = op.mode inside {AmPostInc, AmPostDec, AmPostT0, AmPostSubT0, AmPostT1,
                                       AmPostSubT1, AmPostAdd, AmPreAdd};
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // OPERAND ADDRESSES
  // ---------------------------------------------------------------------------
  memop_t [NumMemops-1:0] memops;
  agen_t  [NumMemops-1:0] agens;
  logic   [NumMemops-1:0] circ_en;
  logic   [NumMemops-1:0] circ_reg;

  assign memops = {ad_pkt_i.wr_f, ad_pkt_i.wr_e, ad_pkt_i.rd_d, ad_pkt_i.rd_c, ad_pkt_i.rd_b};

  always_comb begin
    for (int unsigned op = 0; op < NumMemops; op++) begin
      logic [3:0] ptr;
      logic [3:0] ring;
      ptr = memops[op].ptr < PtrAbs ? memops[op].ptr : 4'd0;
      circ_reg[op] = ptr <= PtrIdxC;
      ring = circ_reg[op] ? ptr : 4'd0;
      circ_en[op] = circ_reg[op] && (memops[op].circ || st2_i[ring]);
      agens[op] = agen(memops[op], spec_i[ptr], t0_i, t1_i, circ_en[op], bsa_i[ring], bk_i[ring]);
      ptr_par_bad_o[op] = agens[op].reads_ptr && (spec_par_i[ptr] != ^spec_i[ptr]);
      // st2 is read by every update that could be circular, bsa and bk by the
      // circular ones
      st2_par_bad_o[op] = memops[op].valid && circ_reg[op] && agens[op].reads_st2 &&
          st2_par_i != ^st2_i;
      bsa_par_bad_o[op] = memops[op].valid && circ_reg[op] && agens[op].circ &&
          bsa_par_i[ring] != ^bsa_i[ring];
      bk_par_bad_o[op] = memops[op].valid && circ_reg[op] && agens[op].circ &&
          bk_par_i[ring] != ^bk_i[ring];
      addr_bad_o[op] = memops[op].valid && !agens[op].check.legal;
      addr_mmr_o[op] = memops[op].valid && agens[op].check.mmr;
    end

    // Read-modify-write stores back to the word read on C
    if (ad_pkt_i.wr_e_is_rd_c) begin
      agens[3].addr = agens[1].addr;
      agens[3].reads_ptr = 1'b0;
      addr_bad_o[3] = 1'b0;
      addr_mmr_o[3] = 1'b0;
    end
  end

  for (genvar op = 0; op < NumMemops; op++) begin : gen_out
    assign addr_o[op] = agens[op].addr;
    assign ptr_next_o[op] = agens[op].ptr_next;
  end

  assign circ_reg_o = circ_reg;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  for (genvar op = 0; op < NumMemops; op++) begin : gen_check
    `HII_ASSERT(AddrCheckMatches_A,
                ad_pkt_i.valid && memops[op].valid && !(op == 3 && ad_pkt_i.wr_e_is_rd_c) |->
                    agens[op].check == check_addr(
                    agens[op].addr, 1'b0
                ),
                clk_i, rst_ni)
  end

endmodule
