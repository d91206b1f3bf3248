// Data computation unit of the X stage and its X/W result register.
`include "hii_assert.svh"

module hii_du
  import hii_pkg::*;
  import hii_arith_pkg::*;
  import hii_core_pkg::first_reg;
  import hii_core_pkg::du_own_t;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Address fields, flow and the pointer writes belong to other stages
    /* verilator lint_off UNUSEDSIGNAL */
    input  packet_t                   x_pkt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      x_advance_i,
    // The coefficient port reads one word
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [        31:0] opnd_b_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [        31:0] opnd_c_i,
    input  logic       [        31:0] opnd_d_i,
    input  word_t                     st1_i,
    input  acc_t       [         1:0] ext_src_i,
    input  acc_t                      st_ext_e_i,
    input  acc_t                      st_ext_f_i,
    input  logic       [        63:0] frame_i,
    input  word_t      [PtrReads-1:0] ptr_val_i,
    output reg_write_t [         5:0] w_writes_o,
    output logic       [        31:0] w_st_data_e_o,
    output logic       [        31:0] w_st_data_f_o,
    output logic                      w_parity_fault_o,
    output reg_idx_e                  w_parity_reg_o,
    input  logic                      w_commit_i,        // or a debug register write
    input  logic                      w_results_i,       // the packet in W commits
    input  reg_write_t [         1:0] w_window_i,        // window stores E and F
    input  logic                      flush_i,
    output acc_t       [         3:0] acc_r_o,
    output word_t      [         3:0] t_r_o,
    output word_t                     st0_r_o,
    output reg_mask_t                 r_par_bad_o,       // those values failing parity
    output word_t                     t0_o,
    output word_t                     t1_o,
    output logic       [         1:0] t_par_bad_o,
    input  reg_idx_e                  rd_idx_i,
    output acc_t                      rd_val_o,
    output logic                      rd_par_bad_o
);

  localparam int unsigned XwEntries = 6;
  localparam int unsigned NumCand = 10;  // two MAC lanes, ALU, shifter, t, trn, st0, AU, two moves
  localparam int unsigned CandAu = 7;
  localparam int unsigned CandMov = 8;

  // ---------------------------------------------------------------------------
  // REGISTER HELPERS
  // ---------------------------------------------------------------------------
  function automatic logic is_acc(input reg_idx_e idx);
    return idx <= RegA3;
  endfunction

  function automatic logic is_du_reg(input reg_idx_e idx);
    return idx <= RegT3 || idx == RegTrn0 || idx == RegTrn1 || idx == RegSt0;
  endfunction

  function automatic logic is_ptr(input reg_idx_e idx);
    return idx >= RegR0 && idx <= RegSsp;
  endfunction

  function automatic int unsigned reg_width(input reg_idx_e idx);
    unique case (idx)
      RegA0, RegA1, RegA2, RegA3: return AccWidth;
      RegReta, RegRsa0, RegRea0, RegRsa1, RegRea1, RegVbr: return PcWidth;
      RegRptc: return 8;
      default: return WordWidth;
    endcase
  endfunction

  function automatic acc_t width_mask(input int unsigned width);
    return (acc_t'(1) << width) - acc_t'(1);
  endfunction

  // AU register number to register index
  function automatic reg_idx_e au_reg(input logic [3:0] au);
    if (au == AuC) begin
      return RegC;
    end else if (au == AuSp) begin
      return RegSp;
    end else if (au[3]) begin
      return reg_idx_e'(RegT0 + 6'(au[1:0]));
    end
    return reg_idx_e'(RegR0 + 6'(au[2:0]));
  endfunction

  // ---------------------------------------------------------------------------
  // REGISTER FILES
  // ---------------------------------------------------------------------------
  acc_t [3:0] acc_file;
  word_t [3:0] t_file;
  word_t [1:0] trn_file;
  word_t st0_file;
  reg_mask_t parity_bad;
  du_own_t xw_own_q;  // valid while the packet in W has not committed

  hii_du_regs u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .own_commit_i(w_results_i),
      .own_i       (xw_own_q),
      .window_i    (w_window_i),
      .acc_o       (acc_file),
      .t_o         (t_file),
      .trn_o       (trn_file),
      .st0_o       (st0_file),
      .parity_bad_o(parity_bad)
  );

  // ---------------------------------------------------------------------------
  // X/W REGISTER AND BYPASS
  // ---------------------------------------------------------------------------
  // Besides the W entries, the X/W register keeps the results for the own
  // files by register, so the bypass is one 2:1 select per register and the
  // files take their writes from fixed positions.
  reg_write_t [XwEntries-1:0] xw_writes_q;
  du_own_t own_writes;
  logic [31:0] xw_st_e_q;
  logic [31:0] xw_st_f_q;
  logic xw_parity_q;
  reg_idx_e xw_parity_reg_q;

  acc_t [3:0] acc_cur;
  word_t [3:0] t_cur;
  word_t [1:0] trn_cur;
  word_t st0_cur;
  reg_mask_t xw_covers;

  always_comb begin
    xw_covers = '0;
    for (int unsigned index = 0; index < 4; index++) begin
      acc_cur[index] = xw_own_q.acc_valid[index] ? xw_own_q.acc[index] : acc_file[index];
      t_cur[index] = xw_own_q.t_valid[index] ? xw_own_q.t[index] : t_file[index];
      xw_covers[32'(RegA0)+index] = xw_own_q.acc_valid[index];
      xw_covers[32'(RegT0)+index] = xw_own_q.t_valid[index];
    end
    for (int unsigned index = 0; index < 2; index++) begin
      trn_cur[index] = xw_own_q.trn_valid[index] ? xw_own_q.trn[index] : trn_file[index];
      xw_covers[32'(RegTrn0)+index] = xw_own_q.trn_valid[index];
    end
    st0_cur = xw_own_q.st0_valid ? xw_own_q.st0 : st0_file;
    xw_covers[RegSt0] = xw_own_q.st0_valid;
  end

  // Value of any register before the packet: own files bypassed, pointers as
  // captured in AD, the rest from the core read mux
  function automatic acc_t read_reg(input reg_idx_e idx, input acc_t ext, input acc_t [3:0] accs,
                                    input word_t [3:0] ts, input word_t [1:0] trns,
                                    input word_t st0, input ptr_read_t [PtrReads-1:0] reads,
                                    input word_t [PtrReads-1:0] values);
    acc_t result;
    result = ext;
    unique case (idx)
      RegA0, RegA1, RegA2, RegA3: result = accs[idx[1:0]];
      RegT0, RegT1, RegT2, RegT3: result = acc_t'(ts[idx[1:0]]);
      RegTrn0, RegTrn1: result = acc_t'(trns[idx==RegTrn1]);
      RegSt0: result = acc_t'(st0);
      default: begin
        for (int unsigned slot = 0; slot < PtrReads; slot++) begin
          if (is_ptr(idx) && reads[slot].valid && reads[slot].ptr == 4'(idx - RegR0)) begin
            result = acc_t'(values[slot]);
          end
        end
      end
    endcase
    return result & width_mask(reg_width(idx));
  endfunction

  // ---------------------------------------------------------------------------
  // MODES
  // ---------------------------------------------------------------------------
  logic frct;
  logic rdm;
  logic satd;
  logic m40;
  logic sxmd;
  logic sata;

  assign frct = st1_i[St1Frct];
  assign rdm  = st1_i[St1Rdm];
  assign satd = st1_i[St1Satd];
  assign m40  = st1_i[St1M40];
  assign sxmd = st1_i[St1Sxmd];
  assign sata = st1_i[St1Sata];

  // ---------------------------------------------------------------------------
  // MAC LANES
  // ---------------------------------------------------------------------------
  acc_t  [1:0] mac_result;
  logic  [1:0] mac_ov;
  word_t [1:0] mac_x;
  word_t [1:0] mac_y;

  function automatic word_t mac_operand(input src_sel_e sel, input logic [1:0] t,
                                        input word_t [3:0] ts, input word_t opnd_b,
                                        input word_t opnd_c, input word_t opnd_d);
    if (sel == SrcMemB) begin
      return opnd_b;
    end else if (sel == SrcMemC) begin
      return opnd_c;
    end else if (sel == SrcMemD) begin
      return opnd_d;
    end
    return ts[t];
  endfunction

  for (genvar lane = 0; lane < 2; lane++) begin : gen_mac
    assign mac_x[lane] = mac_operand(
        x_pkt_i.mac[lane].x_sel,
        x_pkt_i.mac[lane].x_t,
        t_cur,
        opnd_b_i[15:0],
        opnd_c_i[15:0],
        opnd_d_i[15:0]
    );
    assign mac_y[lane] = mac_operand(
        x_pkt_i.mac[lane].y_sel,
        x_pkt_i.mac[lane].y_t,
        t_cur,
        opnd_b_i[15:0],
        opnd_c_i[15:0],
        opnd_d_i[15:0]
    );

    hii_du_mac u_mac (
        .kind_i  (x_pkt_i.mac[lane].kind),
        .rnd_i   (x_pkt_i.mac[lane].rnd),
        .x_i     (mac_x[lane]),
        .y_i     (mac_y[lane]),
        .acc_i   (acc_cur[x_pkt_i.mac[lane].dst]),
        .frct_i  (frct),
        .rdm_i   (rdm),
        .satd_i  (satd),
        .m40_i   (m40),
        .result_o(mac_result[lane]),
        .ov_o    (mac_ov[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // ALU
  // ---------------------------------------------------------------------------
  logic [31:0] alu_opnd;
  logic alu_acc_write;
  acc_t alu_result;
  logic alu_ov;
  logic alu_flag_write;
  logic alu_carry_write;
  logic alu_carry;
  logic alu_tc_write;
  logic alu_tc;
  logic alu_trn_write;
  word_t alu_trn;

  // The ALU constant of the 0x31 form travels in st_k
  always_comb begin
    unique case (x_pkt_i.alu.src_sel)
      SrcMemC: alu_opnd = opnd_c_i;
      SrcMemD: alu_opnd = opnd_d_i;
      default: alu_opnd = {16'h0000, x_pkt_i.st_k};
    endcase
  end

  hii_du_alu u_alu (
      .op_i         (x_pkt_i.alu),
      .dst_i        (acc_cur[x_pkt_i.alu.dst]),
      .src_acc_i    (acc_cur[x_pkt_i.alu.src]),
      .opnd_i       (alu_opnd),
      .metric_i     (t_cur[x_pkt_i.alu.t]),
      .trn_i        (trn_cur[x_pkt_i.alu.trn]),
      .st1_i        (st1_i),
      .acc_write_o  (alu_acc_write),
      .result_o     (alu_result),
      .ov_o         (alu_ov),
      .flag_write_o (alu_flag_write),
      .carry_write_o(alu_carry_write),
      .carry_o      (alu_carry),
      .tc_write_o   (alu_tc_write),
      .tc_o         (alu_tc),
      .trn_write_o  (alu_trn_write),
      .trn_o        (alu_trn)
  );

  // ---------------------------------------------------------------------------
  // SHIFTER
  // ---------------------------------------------------------------------------
  logic  shift_acc_write;
  acc_t  shift_result;
  logic  shift_ov;
  logic  shift_t_write;
  word_t shift_t;
  word_t shift_store;

  hii_du_shift u_shift (
      .op_i       (x_pkt_i.shift),
      .src_i      (acc_cur[x_pkt_i.shift.src]),
      .count_i    (t_cur[x_pkt_i.shift.t][5:0]),
      .st1_i      (st1_i),
      .acc_write_o(shift_acc_write),
      .result_o   (shift_result),
      .ov_o       (shift_ov),
      .t_write_o  (shift_t_write),
      .t_o        (shift_t),
      .store_o    (shift_store)
  );

  // ---------------------------------------------------------------------------
  // AU OP
  // ---------------------------------------------------------------------------
  reg_idx_e au_dst;
  word_t au_dst_val;
  word_t au_src_val;
  word_t au_result;

  assign au_dst = au_reg(x_pkt_i.au.dst);
  assign au_dst_val = WordWidth'(read_reg(
      au_dst, '0, acc_cur, t_cur, trn_cur, st0_cur, x_pkt_i.ptr_rd, ptr_val_i
  ));
  assign au_src_val = x_pkt_i.au.src_imm ? x_pkt_i.au.k : WordWidth'(read_reg(
      au_reg(x_pkt_i.au.src), '0, acc_cur, t_cur, trn_cur, st0_cur, x_pkt_i.ptr_rd, ptr_val_i
  ));
  assign au_result = au_compute(x_pkt_i.au.fn, au_dst_val, au_src_val, sata);

  // ---------------------------------------------------------------------------
  // MOVES, LOADS AND IMMEDIATES
  // ---------------------------------------------------------------------------
  acc_t [1:0] mov_value;

  always_comb begin
    for (int unsigned index = 0; index < 2; index++) begin
      mov_op_t op;
      acc_t value;
      int unsigned width;
      op = x_pkt_i.mov[index];
      unique case (op.src_sel)
        SrcMemC: value = op.wide ? acc_t'(opnd_c_i) : acc_t'(opnd_c_i[WordWidth-1:0]);
        SrcMemD: value = op.wide ? acc_t'(opnd_d_i) : acc_t'(opnd_d_i[WordWidth-1:0]);
        SrcImm: value = op.wide ? acc_t'(op.k) : acc_t'(op.k[WordWidth-1:0]);
        default:
        value = read_reg(op.src, ext_src_i[index], acc_cur, t_cur, trn_cur, st0_cur, x_pkt_i.ptr_rd,
                         ptr_val_i);
      endcase
      if (op.src_sel == SrcReg) begin
        width = reg_width(op.src);
      end else begin
        width = op.wide ? 32 : WordWidth;
      end

      // Extension into an accumulator follows SXMD, everything else is
      // zero-extended and cut to the destination width
      if (is_acc(op.dst)) begin
        if (op.hi) begin
          value = extend16(value[WordWidth-1:0], sxmd, 1'b1);
        end else if (sxmd && width < AccWidth && value[width-1]) begin
          value = value | ~width_mask(width);
        end
      end else begin
        value = value & width_mask(reg_width(op.dst));
        unique case (op.dst)
          RegSt0:  value = value & acc_t'(St0WriteMask);
          RegSt2:  value = value & acc_t'(St2WriteMask);
          RegVbr:  value = value & ~acc_t'(7);
          RegSt1: begin
            value = value & acc_t'(St1WriteMask);
            if (x_pkt_i.user) begin
              value[St1Intm] = st1_i[St1Intm];
              value[St1Um]   = st1_i[St1Um];
            end
          end
          default: ;
        endcase
      end
      mov_value[index] = op.valid ? value : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // BIT OPERATIONS
  // ---------------------------------------------------------------------------
  word_t bit_word;
  word_t bit_mask;
  logic  bit_tc;

  assign bit_mask = word_t'(1) << x_pkt_i.bitop.k;
  assign bit_tc   = |(opnd_c_i[WordWidth-1:0] & bit_mask);

  always_comb begin
    unique case (x_pkt_i.bitop.kind)
      BitSet: bit_word = opnd_c_i[WordWidth-1:0] | bit_mask;
      BitClear: bit_word = opnd_c_i[WordWidth-1:0] & ~bit_mask;
      BitInvert: bit_word = opnd_c_i[WordWidth-1:0] ^ bit_mask;
      default: bit_word = opnd_c_i[WordWidth-1:0];
    endcase
  end

  // ---------------------------------------------------------------------------
  // STORE DATA
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] store_data(
      input st_sel_e sel, input logic frame_hi, input logic [31:0] reg_value, input word_t high,
      input word_t k, input logic [31:0] opnd_c, input word_t bit_value, input logic [63:0] frame);
    unique case (sel)
      StReg:   return reg_value;
      StHigh:  return {16'h0000, high};
      StImm:   return {16'h0000, k};
      StMemC:  return opnd_c;
      StBit:   return {16'h0000, bit_value};
      StFrame: return frame_hi ? frame[63:32] : frame[31:0];
      default: return '0;
    endcase
  endfunction

  logic [31:0] st_data_e;
  logic [31:0] st_data_f;

  assign st_data_e = store_data(
      x_pkt_i.st_e.sel,
      x_pkt_i.st_e.frame_hi,
      32'(read_reg(
          x_pkt_i.st_e.src, st_ext_e_i, acc_cur, t_cur, trn_cur, st0_cur, x_pkt_i.ptr_rd, ptr_val_i
      )),
      shift_store,
      x_pkt_i.st_k,
      opnd_c_i,
      bit_word,
      frame_i
  );
  assign st_data_f = store_data(
      x_pkt_i.st_f.sel,
      x_pkt_i.st_f.frame_hi,
      32'(read_reg(
          x_pkt_i.st_f.src, st_ext_f_i, acc_cur, t_cur, trn_cur, st0_cur, x_pkt_i.ptr_rd, ptr_val_i
      )),
      shift_store,
      x_pkt_i.st_k,
      opnd_c_i,
      bit_word,
      frame_i
  );

  // ---------------------------------------------------------------------------
  // FLAGS
  // ---------------------------------------------------------------------------
  word_t st0_next;
  logic  st0_write;

  always_comb begin
    st0_next  = st0_cur;
    st0_write = 1'b0;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (x_pkt_i.mac[lane].valid) begin
        st0_write = 1'b1;
        st0_next[St0Ov0+32'(x_pkt_i.mac[lane].dst)] |= mac_ov[lane];
      end
    end
    if (alu_flag_write) begin
      st0_write = 1'b1;
      st0_next[St0Ov0+32'(x_pkt_i.alu.dst)] |= alu_ov;
    end
    if (alu_carry_write) begin
      st0_next[St0Carry] = alu_carry;
    end
    if (alu_tc_write) begin
      st0_next[x_pkt_i.alu.tc?St0Tc2 : St0Tc1] = alu_tc;
    end
    if (shift_acc_write && x_pkt_i.shift.op == ShOpShift && x_pkt_i.shift.kind == ShiftArith) begin
      st0_write = 1'b1;
      st0_next[St0Ov0+32'(x_pkt_i.shift.dst)] |= shift_ov;
    end
    if (x_pkt_i.bitop.valid) begin
      st0_write = 1'b1;
      st0_next[x_pkt_i.bitop.tc?St0Tc2 : St0Tc1] = bit_tc;
    end
  end

  // ---------------------------------------------------------------------------
  // RESULT ENTRIES
  // ---------------------------------------------------------------------------
  reg_write_t [NumCand-1:0] cand;
  reg_write_t [XwEntries-1:0] writes;
  int unsigned cand_count;
  logic [3:0] acc_writers;  // units writing each accumulator, for the check below

  // Unit results come first, so a MAC result reaches its entry through the
  // fewest selects
  always_comb begin
    cand = '0;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      cand[lane].valid = x_pkt_i.mac[lane].valid;
      cand[lane].idx   = reg_idx_e'(RegA0 + 6'(x_pkt_i.mac[lane].dst));
      cand[lane].value = mac_result[lane];
    end
    cand[2].valid = alu_acc_write;
    cand[2].idx   = reg_idx_e'(RegA0 + 6'(x_pkt_i.alu.dst));
    cand[2].value = alu_result;
    cand[3].valid = shift_acc_write;
    cand[3].idx   = reg_idx_e'(RegA0 + 6'(x_pkt_i.shift.dst));
    cand[3].value = shift_result;

    acc_writers   = '0;
    for (int unsigned index = 0; index < 4; index++) begin
      if (cand[index].valid) begin
        acc_writers[cand[index].idx[1:0]] = 1'b1;
      end
    end

    cand[4].valid = shift_t_write;
    cand[4].idx = reg_idx_e'(RegT0 + 6'(x_pkt_i.shift.t));
    cand[4].value = acc_t'(shift_t);

    cand[5].valid = alu_trn_write;
    cand[5].idx = x_pkt_i.alu.trn ? RegTrn1 : RegTrn0;
    cand[5].value = acc_t'(alu_trn);

    cand[6].valid = st0_write;
    cand[6].idx = RegSt0;
    cand[6].value = acc_t'(st0_next);

    cand[CandAu].valid = x_pkt_i.au.valid;
    cand[CandAu].idx = au_dst;
    cand[CandAu].value = acc_t'(au_result);

    for (int unsigned index = 0; index < 2; index++) begin
      cand[CandMov+index].valid = x_pkt_i.mov[index].valid;
      cand[CandMov+index].idx   = x_pkt_i.mov[index].dst;
      cand[CandMov+index].value = mov_value[index];
    end

    writes = '0;
    cand_count = 0;
    for (int unsigned index = 0; index < NumCand; index++) begin
      if (cand[index].valid && cand_count < XwEntries) begin
        writes[cand_count] = cand[index];
        cand_count = cand_count + 1;
      end
    end
  end

  // Own registers among the results, for the bypass
  always_comb begin
    own_writes = '0;
    for (int unsigned index = 0; index < NumCand; index++) begin
      if (cand[index].valid) begin
        unique case (cand[index].idx)
          RegA0, RegA1, RegA2, RegA3: begin
            own_writes.acc_valid[cand[index].idx[1:0]] = 1'b1;
            own_writes.acc[cand[index].idx[1:0]] = cand[index].value;
          end
          RegT0, RegT1, RegT2, RegT3: begin
            own_writes.t_valid[cand[index].idx[1:0]] = 1'b1;
            own_writes.t[cand[index].idx[1:0]] = cand[index].value[WordWidth-1:0];
          end
          RegTrn0, RegTrn1: begin
            own_writes.trn_valid[cand[index].idx==RegTrn1] = 1'b1;
            own_writes.trn[cand[index].idx==RegTrn1] = cand[index].value[WordWidth-1:0];
          end
          RegSt0: begin
            own_writes.st0_valid = 1'b1;
            own_writes.st0 = cand[index].value[WordWidth-1:0] & St0WriteMask;
          end
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PARITY
  // ---------------------------------------------------------------------------
  // Own registers read in X are checked here, the offsets t0 and t1 in AD and
  // condition operands in R. A value bypassed from the X/W register never came
  // from the file, so its stored parity does not matter.
  // A flag update keeps the other st0 bits, so it reads st0.
  reg_mask_t cur_par_bad;
  reg_mask_t x_reads;
  logic parity_fault;
  logic compute;

  always_comb begin
    x_reads = x_pkt_i.regs.rd_x;
    x_reads[RegSt0] |= st0_write || alu_carry_write || alu_tc_write;
  end

  assign cur_par_bad = parity_bad & ~xw_covers;
  assign parity_fault = |(x_reads & cur_par_bad);
  assign compute = x_pkt_i.valid && x_pkt_i.fault == FaultNone;

  // ---------------------------------------------------------------------------
  // X/W REGISTER
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xw_writes_q <= '0;
      xw_own_q    <= '0;
      xw_st_e_q   <= '0;
      xw_st_f_q   <= '0;
      xw_parity_q <= 1'b0;
      xw_parity_reg_q <= RegA0;
    end else if (flush_i) begin
      xw_writes_q <= '0;
      xw_own_q    <= '0;
      xw_parity_q <= 1'b0;
    end else if (x_advance_i) begin
      xw_writes_q <= compute && !parity_fault ? writes : '0;
      xw_own_q    <= compute && !parity_fault ? own_writes : '0;
      xw_st_e_q   <= st_data_e;
      xw_st_f_q   <= st_data_f;
      xw_parity_q <= compute && parity_fault;
      xw_parity_reg_q <= first_reg(x_reads & cur_par_bad);
    end else if (w_commit_i) begin
      xw_own_q.acc_valid <= '0;
      xw_own_q.t_valid   <= '0;
      xw_own_q.trn_valid <= '0;
      xw_own_q.st0_valid <= 1'b0;
    end
  end

  assign w_writes_o = xw_writes_q;
  assign w_st_data_e_o = xw_st_e_q;
  assign w_st_data_f_o = xw_st_f_q;
  assign w_parity_fault_o = xw_parity_q;
  assign w_parity_reg_o = xw_parity_reg_q;

  // ---------------------------------------------------------------------------
  // READ PORTS
  // ---------------------------------------------------------------------------
  assign acc_r_o = acc_cur;
  assign t_r_o = t_cur;
  assign st0_r_o = st0_cur;
  assign r_par_bad_o = cur_par_bad;
  assign t0_o = t_file[0];
  assign t1_o = t_file[1];
  assign t_par_bad_o = {parity_bad[RegT1], parity_bad[RegT0]};
  assign rd_par_bad_o = is_du_reg(rd_idx_i) && parity_bad[rd_idx_i];
  assign rd_val_o = is_du_reg(
      rd_idx_i
  ) ? read_reg(
      rd_idx_i, '0, acc_file, t_file, trn_file, st0_file, '0, '0
  ) : '0;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  int unsigned writer_count;
  int unsigned result_count;
  logic mov_to_st0;

  assign mov_to_st0 = x_pkt_i.mov[0].valid && x_pkt_i.mov[0].dst == RegSt0 ||
      x_pkt_i.mov[1].valid && x_pkt_i.mov[1].dst == RegSt0;

  always_comb begin
    writer_count = 32'(x_pkt_i.mac[0].valid) + 32'(x_pkt_i.mac[1].valid) +
        32'(alu_acc_write) + 32'(shift_acc_write);
    result_count = 0;
    for (int unsigned index = 0; index < NumCand; index++) begin
      result_count += 32'(cand[index].valid);
    end
  end

  `HII_ASSERT(OneWriterPerAcc_A, !compute || writer_count == 32'($countones(acc_writers)), clk_i,
              rst_ni)
  `HII_ASSERT(ResultsFit_A, !compute || result_count <= XwEntries, clk_i, rst_ni)
  `HII_ASSERT(St0OneSource_A, !compute || !(st0_write && mov_to_st0), clk_i, rst_ni)
  `HII_ASSERT_KNOWN(AdvanceKnown_A, {x_advance_i, flush_i}, clk_i, rst_ni)

endmodule
