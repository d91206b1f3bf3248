// Address-stage AU operation on the speculative pointer file.
module hii_agu_adop
  import hii_pkg::*;
  import hii_arith_pkg::au_compute;
(
    input  adop_t       adop_i,
    input  word_t       t0_i,
    input  word_t       t1_i,
    input  logic        sata_i,                 // st1.SATA
    input  word_t       spec_i       [NumPtr],
    input  logic        spec_par_i   [NumPtr],
    output logic  [3:0] dst_o,                  // pointer index written
    output logic  [3:0] src_o,                  // pointer index read
    output word_t       result_o,
    output logic        dst_par_bad_o,
    output logic        src_par_bad_o
);

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  // AU register number to pointer index (r0..r7, c, sp)
  function automatic logic [3:0] au_to_ptr(input logic [3:0] au);
    if (au == AuC) begin
      return PtrIdxC;
    end else if (au == AuSp) begin
      return PtrIdxSp;
    end
    return {1'b0, au[2:0]};
  endfunction

  function automatic logic au_is_t(input logic [1:0] au_high);
    return au_high == 2'b10;
  endfunction

  // ---------------------------------------------------------------------------
  // OPERANDS
  // ---------------------------------------------------------------------------
  logic [3:0] dst;
  logic [3:0] src;
  word_t src_val;
  logic dst_read;
  logic src_ptr;

  assign dst = au_to_ptr(adop_i.dst);
  assign src = au_to_ptr(adop_i.src);
  assign dst_read = adop_i.fn != AuMov && adop_i.fn != AuNeg;
  assign src_ptr = !adop_i.src_imm && !au_is_t(adop_i.src[3:2]);

  word_t dst_val;
  logic  dst_par;
  word_t src_reg;
  logic  src_par;

  // Reads by index are written as muxes over the file
  always_comb begin
    dst_val = '0;
    dst_par = 1'b0;
    src_reg = '0;
    src_par = 1'b0;
    for (int unsigned index = 0; index < NumPtr; index++) begin
      if (dst == 4'(index)) begin
        dst_val = spec_i[index];
        dst_par = spec_par_i[index];
      end
      if (src == 4'(index)) begin
        src_reg = spec_i[index];
        src_par = spec_par_i[index];
      end
    end
  end

  // t2 and t3 have no AD-stage read port, so they read as zero here
  always_comb begin
    if (adop_i.src_imm) begin
      src_val = adop_i.k;
    end else if (au_is_t(adop_i.src[3:2])) begin
      unique case (adop_i.src[1:0])
        2'd0: src_val = t0_i;
        2'd1: src_val = t1_i;
        default: src_val = '0;
      endcase
    end else begin
      src_val = src_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // RESULT AND CHECKS
  // ---------------------------------------------------------------------------
  assign result_o = au_compute(adop_i.fn, dst_val, src_val, sata_i);
  assign dst_par_bad_o = adop_i.valid && dst_read && dst_par != ^dst_val;
  assign src_par_bad_o = adop_i.valid && src_ptr && src_par != ^src_reg;
  assign dst_o = dst;
  assign src_o = src;

endmodule
