// Core register window, X-stage read mux, W register writes and retirement trace.
`include "hii_assert.svh"

module hii_core_regs
  import hii_pkg::*;
  import hii_core_pkg::*;
#(
    parameter int unsigned DTCM_WORDS = 32768
) (
    input logic clk_i,
    input logic rst_ni,
    // committed register files
    output reg_idx_e agu_rd_idx_o,
    input acc_t agu_rd_val_i,
    input logic agu_rd_par_bad_i,
    output reg_idx_e du_rd_idx_o,
    input acc_t du_rd_val_i,
    input logic du_rd_par_bad_i,
    input flow_state_t com_state_i,
    input flow_par_t com_par_bad_i,  // committed flow registers failing parity
    output logic x_parity_fault_o,  // an X source failed its parity check
    output reg_idx_e x_parity_reg_o,
    output logic ac1_parity_fault_o,  // the window read failed its parity check
    output reg_idx_e ac1_parity_reg_o,
    input pc_t vbr_i,
    input logic vbr_par_bad_i,
    // only the register fields of the packets are read here
    // verilator lint_off UNUSEDSIGNAL
    // X: sources outside the DU
    input packet_t x_pkt_i,
    output acc_t [1:0] ext_src_o,
    output acc_t st_ext_e_o,
    output acc_t st_ext_f_o,
    // AC1: register window reads
    input packet_t ac1_pkt_i,
    input logic ac1_go_i,  // AC1 may make a window read that is not its last
    input logic ac1_advance_i,
    input logic ac1_leave_i,  // the AC1 packet moves on or is flushed
    output logic ac1_hold_o,  // more than one window read is left
    output logic ac1_started_o,  // the AC1 packet has made a window read
    output logic [31:0] mmr_rdata_b_o,
    output logic [31:0] mmr_rdata_c_o,
    output logic [31:0] mmr_rdata_d_o,
    output logic mmr_error_o,
    output mmr_req_t mmr_req_o,
    input mmr_rsp_t mmr_rsp_i,
    output logic mmr_tail_o,  // the second unit register store of the last packet
    // R: merge read of the second window store
    input packet_t r_pkt_i,
    // W
    input packet_t w_pkt_i,
    input side_t w_side_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic w_leave_i,
    input logic w_commit_i,
    input logic w_store_i,  // clean packet in W, held or not
    input fault_e w_fault_i,
    input reg_write_t [5:0] du_writes_i,
    input logic [31:0] st_data_e_i,
    input logic [31:0] st_data_f_i,
    output ext_writes_t w_ext_o,
    input reg_write_t [PfuWrites-1:0] w_pfu_i,
    output w_writes_t w_writes_o,
    output dm_write_t dm_wr_e_o,
    output dm_write_t dm_wr_f_o,
    output xst_pair_t xst_req_o,  // stores into the external window, E first
    // debug register access while the core is halted
    input logic dbg_sel_i,
    input reg_idx_e dbg_idx_i,
    input reg_write_t dbg_write_i,
    output acc_t dbg_value_o,
    output logic dbg_exists_o,
    output trace_t trace_o
);

  localparam daddr_t CoreWindowLast = MmrCoreBase + 16'h007F;

  // ---------------------------------------------------------------------------
  // REGISTER CLASSES
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic reg_exists(input logic [5:0] idx);
    return idx <= 6'h2A || (idx >= 6'h30 && idx <= 6'h38);
  endfunction

  function automatic logic is_du_reg(input logic [5:0] idx);
    return idx <= RegT3 || idx == RegTrn0 || idx == RegTrn1 || idx == RegSt0;
  endfunction

  function automatic logic is_agu_reg(input logic [5:0] idx);
    return (idx >= RegR0 && idx <= RegSsp) || idx == RegSt2 || (idx >= RegBk0 && idx <= RegBkc) ||
           (idx >= RegBsa0 && idx <= RegBsac);
  endfunction

  // Bits of a register that hold state
  function automatic acc_t reg_mask(input logic [5:0] idx);
    unique case (idx)
      RegA0, RegA1, RegA2, RegA3: return '1;
      RegSt0: return acc_t'(St0WriteMask);
      RegSt1: return acc_t'(St1WriteMask);
      RegSt2: return acc_t'(St2WriteMask);
      RegVbr: return acc_t'(24'hFF_FFF8);
      RegReta, RegRsa0, RegRea0, RegRsa1, RegRea1: return acc_t'(24'hFF_FFFF);
      RegRptc: return acc_t'(8'hFF);
      default: return reg_exists(idx) ? acc_t'(16'hFFFF) : '0;
    endcase
  endfunction

  // Committed value of a flow register
  function automatic acc_t flow_value(input logic [5:0] idx, input flow_state_t state,
                                      input pc_t vbr);
    unique case (idx)
      RegSt1:  return acc_t'(state.st1);
      RegReta: return acc_t'(state.reta);
      RegCfct: return acc_t'(state.cfct);
      RegBrc0: return acc_t'(state.level[0].brc);
      RegBrc1: return acc_t'(state.level[1].brc);
      RegRsa0: return acc_t'(state.level[0].rsa);
      RegRea0: return acc_t'(state.level[0].rea);
      RegRsa1: return acc_t'(state.level[1].rsa);
      RegRea1: return acc_t'(state.level[1].rea);
      RegVbr:  return acc_t'(vbr);
      RegRptc: return acc_t'(state.rptc);
      default: return '0;
    endcase
  endfunction

  function automatic reg_idx_e ptr_reg(input logic [3:0] ptr);
    if (ptr == PtrIdxC) begin
      return RegC;
    end else if (ptr == PtrIdxSp) begin
      return RegSp;
    end else if (ptr == PtrIdxSsp) begin
      return RegSsp;
    end
    return reg_idx_e'(RegR0 + 6'(ptr[2:0]));
  endfunction

  function automatic logic in_core_window(input daddr_t addr);
    return addr >= MmrCoreBase && addr <= CoreWindowLast;
  endfunction

  function automatic logic in_mmr(input daddr_t addr);
    return addr >= MmrBase && addr <= MmrLast;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // WINDOW ACCESSES
  // ---------------------------------------------------------------------------
  // Window accesses serialize, so while one is in AC1 to W no other packet
  // uses the read port or the W register writes. AC1 makes one window read per
  // cycle, in the order C, D, B, and holds until the last one. B always comes
  // last, so only C and D are ever kept.
  localparam int unsigned NumReads = 3;
  localparam int unsigned NumEarly = 2;
  localparam int unsigned ReadC = 0;
  localparam int unsigned ReadD = 1;

  // verilator lint_off UNUSEDSIGNAL
  memop_t   [NumReads-1:0] ac1_reads;
  memop_t                  ac1_op;
  memop_t                  x_op;
  memop_t                  r_op;
  memop_t   [         1:0] w_ops;
  // verilator lint_on UNUSEDSIGNAL
  logic     [NumReads-1:0] ac1_left;  // window reads still to make
  logic     [NumReads-1:0] ac1_now;  // the one made in this cycle
  logic     [NumEarly-1:0] ac1_served_q;
  logic                    ac1_more;
  logic                    ac1_read_now;
  logic                    ac1_window;
  logic                    x_window;
  logic                    r_window;
  logic     [         1:0] w_core;  // E and F store into the core window
  logic     [         1:0] w_unit;  // E and F store into another unit's registers
  logic                    x_f_core;  // F stores into the core window
  reg_idx_e                ac1_idx;
  reg_idx_e                x_idx;
  reg_idx_e                r_idx;
  reg_idx_e                x_f_idx;

  always_comb begin
    ac1_reads = {ac1_pkt_i.rd_b, ac1_pkt_i.rd_d, ac1_pkt_i.rd_c};
    for (int unsigned index = 0; index < NumReads; index++) begin
      ac1_left[index] = ac1_pkt_i.valid && ac1_reads[index].valid && in_mmr(ac1_reads[index].addr);
    end
    ac1_left[NumEarly-1:0] &= ~ac1_served_q;
    ac1_now  = ac1_left & ~(ac1_left - NumReads'(1));
    ac1_more = (ac1_left & ~ac1_now) != '0;
    ac1_op   = '0;
    for (int unsigned index = 0; index < NumReads; index++) begin
      if (ac1_now[index]) begin
        ac1_op = ac1_reads[index];
      end
    end
    ac1_window = ac1_op.valid && in_core_window(ac1_op.addr);
    ac1_idx = reg_idx_e'(ac1_op.addr[6:1]);

    // X reads the rest of the register that E stores into, and R that of F
    x_op = x_pkt_i.wr_e;
    x_window = x_pkt_i.valid && x_op.valid && in_core_window(x_op.addr);
    x_idx = reg_idx_e'(x_op.addr[6:1]);
    x_f_core = x_pkt_i.valid && x_pkt_i.wr_f.valid && in_core_window(x_pkt_i.wr_f.addr);
    x_f_idx = reg_idx_e'(x_pkt_i.wr_f.addr[6:1]);

    r_op = r_pkt_i.wr_f;
    r_window = r_pkt_i.valid && r_op.valid && in_core_window(r_op.addr);
    r_idx = reg_idx_e'(r_op.addr[6:1]);

    w_ops = {w_pkt_i.wr_f, w_pkt_i.wr_e};
    for (int unsigned index = 0; index < 2; index++) begin
      w_core[index] = w_pkt_i.valid && w_ops[index].valid && in_core_window(w_ops[index].addr);
      w_unit[index] = w_pkt_i.valid && w_ops[index].valid && in_mmr(w_ops[index].addr) &&
          !in_core_window(w_ops[index].addr);
    end
  end

  assign ac1_read_now = ac1_more ? ac1_go_i : ac1_advance_i;
  assign ac1_hold_o = ac1_more;
  assign ac1_started_o = |ac1_served_q;

  // Copy of the committed circular registers and st2 for X-stage sources, with
  // even parity. A packet can name two of them while the AGU has one read port,
  // which serves the register window. Unpacked storage, as in the AGU. Only
  // the DU results and the window stores name them, the last one deciding,
  // and each one's parity is found beside its value.
  localparam int unsigned NumCirc = 9;

  logic [ExtWrites-1:0] ext_par;

  always_comb begin
    for (int unsigned slot = 0; slot < ExtWrites; slot++) begin
      ext_par[slot] = ^w_ext_o[slot].value[WordWidth-1:0];
    end
  end

  word_t bk_q[NumCirc];
  logic bk_par_q[NumCirc];
  word_t bsa_q[NumCirc];
  logic bsa_par_q[NumCirc];
  word_t st2_q[1];
  logic st2_par_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < NumCirc; index++) begin
        bk_q[index]      <= '0;
        bk_par_q[index]  <= 1'b0;
        bsa_q[index]     <= '0;
        bsa_par_q[index] <= 1'b0;
      end
      st2_q[0]     <= '0;
      st2_par_q[0] <= 1'b0;
    end else if (w_commit_i || dbg_write_i.valid) begin
      for (int unsigned slot = 0; slot < ExtWrites; slot++) begin
        if (w_ext_o[slot].valid) begin
          for (int unsigned index = 0; index < NumCirc; index++) begin
            if (w_ext_o[slot].idx == reg_idx_e'(RegBk0 + 6'(index))) begin
              bk_q[index]     <= w_ext_o[slot].value[WordWidth-1:0];
              bk_par_q[index] <= ext_par[slot];
            end
            if (w_ext_o[slot].idx == reg_idx_e'(RegBsa0 + 6'(index))) begin
              bsa_q[index]     <= w_ext_o[slot].value[WordWidth-1:0];
              bsa_par_q[index] <= ext_par[slot];
            end
          end
          if (w_ext_o[slot].idx == RegSt2) begin
            st2_q[0]     <= w_ext_o[slot].value[WordWidth-1:0];
            st2_par_q[0] <= ext_par[slot];
          end
        end
      end
    end
  end

  // Values for the X sources and the copies failing parity, by register index
  word_t     [NumCirc-1:0] bk_values;
  word_t     [NumCirc-1:0] bsa_values;
  reg_mask_t               circ_par_bad;

  always_comb begin
    circ_par_bad = '0;
    for (int unsigned index = 0; index < NumCirc; index++) begin
      bk_values[index] = bk_q[index];
      bsa_values[index] = bsa_q[index];
      circ_par_bad[RegBk0+6'(index)] = bk_par_q[index] != ^bk_q[index];
      circ_par_bad[RegBsa0+6'(index)] = bsa_par_q[index] != ^bsa_q[index];
    end
    circ_par_bad[RegSt2] = st2_par_q[0] != ^st2_q[0];
  end

  function automatic acc_t circ_value(input reg_idx_e idx, input word_t [NumCirc-1:0] bk,
                                      input word_t [NumCirc-1:0] bsa, input word_t st2);
    acc_t value;
    value = '0;
    for (int unsigned i = 0; i < NumCirc; i++) begin
      if (idx == reg_idx_e'(RegBk0 + 6'(i))) value = acc_t'(bk[i]);
      if (idx == reg_idx_e'(RegBsa0 + 6'(i))) value = acc_t'(bsa[i]);
    end
    if (idx == RegSt2) value = acc_t'(st2);
    return value;
  endfunction

  reg_idx_e rd_idx;

  assign rd_idx       = dbg_sel_i ? dbg_idx_i : x_window ? x_idx : r_window ? r_idx : ac1_idx;
  assign agu_rd_idx_o = rd_idx;
  assign du_rd_idx_o  = rd_idx;

  function automatic acc_t window_value(input reg_idx_e idx, input acc_t du_value,
                                        input acc_t agu_value, input flow_state_t state,
                                        input pc_t vbr);
    if (!reg_exists(idx)) begin
      return '0;
    end else if (is_du_reg(idx)) begin
      return du_value;
    end else if (is_agu_reg(idx)) begin
      return agu_value;
    end
    return flow_value(idx, state, vbr);
  endfunction

  assign dbg_value_o  = window_value(dbg_idx_i, du_rd_val_i, agu_rd_val_i, com_state_i, vbr_i);
  assign dbg_exists_o = reg_exists(dbg_idx_i);

  // Parity of the register on the read port
  function automatic logic read_fail(input reg_idx_e idx, input logic du_bad, input logic agu_bad,
                                     input flow_par_t flow_bad, input logic vbr_bad);
    if (is_du_reg(idx)) begin
      return du_bad;
    end else if (is_agu_reg(idx)) begin
      return agu_bad;
    end
    return |(flow_field(idx) & flow_bad) || idx == RegVbr && vbr_bad;
  endfunction

  // AC1 read: a pair reads both halves of one register
  // a window read returns 32 bits at most
  // verilator lint_off UNUSEDSIGNAL
  acc_t        ac1_value;
  // verilator lint_on UNUSEDSIGNAL
  logic [31:0] ac1_data;
  logic        ac1_error;
  logic        ac1_fail;

  always_comb begin
    ac1_value = window_value(ac1_idx, du_rd_val_i, agu_rd_val_i, com_state_i, vbr_i);
    ac1_data  = '0;
    ac1_error = 1'b0;
    if (ac1_window) begin
      if (ac1_op.wide) begin
        ac1_data = ac1_value[31:0];
      end else begin
        ac1_data = {16'h0000, ac1_op.addr[0] ? ac1_value[31:16] : ac1_value[15:0]};
      end
    end else if (ac1_op.valid) begin
      ac1_data  = {mmr_rsp_i.rdata_hi, mmr_rsp_i.rdata};
      ac1_error = mmr_rsp_i.error;
    end
    ac1_fail = ac1_window &&
        read_fail(ac1_idx, du_rd_par_bad_i, agu_rd_par_bad_i, com_par_bad_i, vbr_par_bad_i);
  end

  // Reads made before the last one, kept until the packet leaves AC1
  logic     [NumEarly-1:0][31:0] ac1_early_q;
  logic                          ac1_error_q;
  logic                          ac1_fail_q;
  reg_idx_e                      ac1_fail_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ac1_served_q   <= '0;
      ac1_early_q    <= '0;
      ac1_error_q    <= 1'b0;
      ac1_fail_q     <= 1'b0;
      ac1_fail_idx_q <= RegA0;
    end else if (ac1_leave_i) begin
      ac1_served_q <= '0;
      ac1_error_q  <= 1'b0;
      ac1_fail_q   <= 1'b0;
    end else if (ac1_more && ac1_go_i) begin
      ac1_served_q <= ac1_served_q | ac1_now[NumEarly-1:0];
      for (int unsigned index = 0; index < NumEarly; index++) begin
        if (ac1_now[index]) begin
          ac1_early_q[index] <= ac1_data;
        end
      end
      ac1_error_q <= ac1_error_q || ac1_error;
      if (!ac1_fail_q) begin
        ac1_fail_q     <= ac1_fail;
        ac1_fail_idx_q <= ac1_idx;
      end
    end
  end

  assign mmr_rdata_b_o = ac1_data;
  assign mmr_rdata_c_o = ac1_served_q[ReadC] ? ac1_early_q[ReadC] : ac1_data;
  assign mmr_rdata_d_o = ac1_served_q[ReadD] ? ac1_early_q[ReadD] : ac1_data;
  assign mmr_error_o   = ac1_error_q || ac1_error;

  // Requests to the other units' registers. Two stores of one packet there
  // take two cycles: the first at commit, the second from a register in the
  // cycle after, when no younger packet can have reached AC1.
  // verilator lint_off UNUSEDSIGNAL
  function automatic mmr_req_t unit_store(input memop_t op, input logic [31:0] data,
                                          input logic user);
    mmr_req_t req;
    req          = '0;
    req.valid    = 1'b1;
    req.write    = 1'b1;
    req.pair     = op.wide;
    req.addr     = op.addr;
    req.wdata    = data[15:0];
    req.wdata_hi = data[31:16];
    req.user     = user;
    return req;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  mmr_req_t tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else if (w_commit_i && w_unit[0] && w_unit[1]) begin
      tail_q <= unit_store(w_pkt_i.wr_f, st_data_f_i, w_pkt_i.user);
    end else begin
      tail_q <= '0;
    end
  end

  always_comb begin
    mmr_req_o = '0;
    if (tail_q.valid) begin
      mmr_req_o = tail_q;
    end else if (w_unit[0] && w_commit_i) begin
      mmr_req_o = unit_store(w_pkt_i.wr_e, st_data_e_i, w_pkt_i.user);
    end else if (w_unit[1] && w_commit_i) begin
      mmr_req_o = unit_store(w_pkt_i.wr_f, st_data_f_i, w_pkt_i.user);
    end else if (ac1_op.valid && !ac1_window && ac1_read_now) begin
      mmr_req_o.valid = 1'b1;
      mmr_req_o.write = 1'b0;
      mmr_req_o.pair  = ac1_op.wide;
      mmr_req_o.addr  = ac1_op.addr;
      mmr_req_o.user  = ac1_pkt_i.user;
    end
  end

  assign mmr_tail_o = tail_q.valid;

  // ---------------------------------------------------------------------------
  // X SOURCES
  // ---------------------------------------------------------------------------
  // The W writes bypass to X, the last one naming a register winning. A flow
  // unit slot always names the same register.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic slot_names(input int unsigned slot, input reg_write_t write,
                                      input reg_idx_e idx);
    if (slot >= WSlotPfu && slot < WSlotWindow) begin
      return write.valid && idx == PfuSlotRegs[slot-WSlotPfu];
    end
    return write.valid && write.idx == idx;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic acc_t bypass(input reg_idx_e idx, input acc_t value, input w_writes_t writes);
    acc_t result;
    result = value;
    for (int unsigned slot = 0; slot < WWrites; slot++) begin
      if (slot_names(slot, writes[slot], idx)) begin
        result = writes[slot].value;
      end
    end
    return result;
  endfunction

  function automatic logic written(input reg_idx_e idx, input w_writes_t writes);
    logic hit;
    hit = 1'b0;
    for (int unsigned slot = 0; slot < WWrites; slot++) begin
      hit |= slot_names(slot, writes[slot], idx);
    end
    return hit;
  endfunction

  function automatic acc_t x_value(input reg_idx_e idx, input acc_t circ, input flow_state_t state,
                                   input pc_t vbr, input w_writes_t writes);
    acc_t value;
    if (is_agu_reg(idx)) begin
      value = circ;
    end else begin
      value = flow_value(idx, state, vbr);
    end
    return bypass(idx, value, writes);
  endfunction

  for (genvar index = 0; index < 2; index++) begin : gen_ext_src
    assign ext_src_o[index] = x_value(
        x_pkt_i.mov[index].src,
        circ_value(
            x_pkt_i.mov[index].src, bk_values, bsa_values, st2_q[0]
        ),
        com_state_i,
        vbr_i,
        w_writes_o
    );
  end

  assign st_ext_e_o = x_value(
      x_pkt_i.st_e.src,
      circ_value(
          x_pkt_i.st_e.src, bk_values, bsa_values, st2_q[0]
      ),
      com_state_i,
      vbr_i,
      w_writes_o
  );
  assign st_ext_f_o = x_value(
      x_pkt_i.st_f.src,
      circ_value(
          x_pkt_i.st_f.src, bk_values, bsa_values, st2_q[0]
      ),
      com_state_i,
      vbr_i,
      w_writes_o
  );

  // Parity of the committed flow registers, vbr and the circular copies,
  // checked where X reads them. The window read checks the register it reads.
  function automatic logic outside_bad(input reg_idx_e idx, input flow_par_t flow_bad,
                                       input logic vbr_bad, input reg_mask_t circ_bad);
    return |(flow_field(idx) & flow_bad) || idx == RegVbr && vbr_bad || circ_bad[idx];
  endfunction

  // A store into the core window that writes part of a register reads the
  // rest, where it is checked, and W merges that copy. Reading it again in W
  // would give an upset of the last cycle fresh parity. X reads for E and R
  // for F, and R's check is reported with X's.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic merge_needed(input memop_t op, input reg_idx_e idx);
    return !op.wide || idx <= RegA3;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  acc_t x_merge_value;
  logic x_merge_fail;
  logic r_merge_fail;
  acc_t merge_q;
  acc_t merge_f_q;
  logic merge_f_fail_q;

  always_comb begin
    x_merge_value = bypass(
        x_idx, window_value(x_idx, du_rd_val_i, agu_rd_val_i, com_state_i, vbr_i), w_writes_o);
    x_merge_fail = x_window && merge_needed(x_op, x_idx) && !written(x_idx, w_writes_o) &&
        read_fail(x_idx, du_rd_par_bad_i, agu_rd_par_bad_i, com_par_bad_i, vbr_par_bad_i);
    r_merge_fail = r_window && merge_needed(r_op, r_idx) &&
        read_fail(r_idx, du_rd_par_bad_i, agu_rd_par_bad_i, com_par_bad_i, vbr_par_bad_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_q <= '0;
    end else if (x_window) begin
      merge_q <= x_merge_value;
    end
  end

  // Older packets have left X and W while the window store is in R
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_f_q      <= '0;
      merge_f_fail_q <= 1'b0;
    end else if (r_window) begin
      merge_f_q      <= window_value(r_idx, du_rd_val_i, agu_rd_val_i, com_state_i, vbr_i);
      merge_f_fail_q <= r_merge_fail;
    end
  end

  // The merge read's check arrives last, so it joins the lowest-index choice
  // only at the end: X's own index wins when it is below every other failing one.
  reg_mask_t x_fail;
  logic      x_fail_any;
  reg_idx_e  x_fail_first;
  logic      x_merge_first;

  always_comb begin
    x_fail = '0;
    for (int unsigned index = 0; index < 2; index++) begin
      if (x_pkt_i.mov[index].valid && x_pkt_i.mov[index].src_sel == SrcReg) begin
        x_fail[x_pkt_i.mov[index].src] |=
            outside_bad(x_pkt_i.mov[index].src, com_par_bad_i, vbr_par_bad_i, circ_par_bad);
      end
    end
    if (x_pkt_i.st_e.sel == StReg) begin
      x_fail[x_pkt_i.st_e.src] |=
          outside_bad(x_pkt_i.st_e.src, com_par_bad_i, vbr_par_bad_i, circ_par_bad);
    end
    if (x_pkt_i.st_f.sel == StReg) begin
      x_fail[x_pkt_i.st_f.src] |=
          outside_bad(x_pkt_i.st_f.src, com_par_bad_i, vbr_par_bad_i, circ_par_bad);
    end
    x_fail[x_f_idx] |= x_f_core && merge_f_fail_q;
  end

  assign x_fail_any         = |x_fail;
  assign x_fail_first       = first_reg(x_fail);
  assign x_merge_first      = !x_fail_any || x_idx < x_fail_first;
  assign x_parity_fault_o   = x_fail_any || x_merge_fail;
  assign x_parity_reg_o     = x_merge_fail && x_merge_first ? x_idx : x_fail_first;
  assign ac1_parity_fault_o = ac1_fail_q || ac1_fail;
  assign ac1_parity_reg_o   = ac1_fail_q ? ac1_fail_idx_q : ac1_idx;

  // ---------------------------------------------------------------------------
  // W: REGISTER WRITES
  // ---------------------------------------------------------------------------
  function automatic reg_write_t normalize(input reg_write_t write, input logic user,
                                           input word_t st1);
    reg_write_t result;
    result = write;
    result.value = write.value & reg_mask(write.idx);
    if (write.idx == RegSt1 && user) begin
      result.value[St1Intm] = st1[St1Intm];
      result.value[St1Um]   = st1[St1Um];
    end
    result.valid = write.valid && reg_exists(write.idx) && write.idx != RegRptc;
    return result;
  endfunction

  localparam int unsigned NumDuWrites = ExtWrites - 2;
  localparam int unsigned WindowE = NumDuWrites;
  localparam int unsigned WindowF = NumDuWrites + 1;

  // verilator lint_off UNUSEDSIGNAL
  function automatic acc_t store_into(input acc_t base, input memop_t op, input logic [31:0] data);
    acc_t value;
    value = base;
    if (op.wide) begin
      value[31:0] = data;
    end else if (op.addr[0]) begin
      value[31:16] = data[15:0];
    end else begin
      value[15:0] = data[15:0];
    end
    return value;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // A store into the core window writes one half, or both for a pair. Two
  // stores into one register make one write, the second store's half last.
  reg_write_t window_e;
  reg_write_t window_f;
  logic       window_same;

  always_comb begin
    window_same = w_core[0] && w_core[1] && w_pkt_i.wr_e.addr[6:1] == w_pkt_i.wr_f.addr[6:1];

    window_e.valid = w_commit_i && w_core[0] && !window_same;
    window_e.idx = reg_idx_e'(w_pkt_i.wr_e.addr[6:1]);
    window_e.value = store_into(merge_q, w_pkt_i.wr_e, st_data_e_i);

    window_f.valid = w_commit_i && w_core[1];
    window_f.idx = reg_idx_e'(w_pkt_i.wr_f.addr[6:1]);
    window_f.value =
        store_into(window_same ? window_e.value : merge_f_q, w_pkt_i.wr_f, st_data_f_i);
  end

  always_comb begin
    for (int unsigned index = 0; index < NumDuWrites; index++) begin
      w_ext_o[index] = '0;
      if (w_commit_i) begin
        w_ext_o[index] = normalize(du_writes_i[index], w_pkt_i.user, w_side_i.state.st1);
      end
    end
    w_ext_o[WindowE] = normalize(window_e, w_pkt_i.user, w_side_i.state.st1);
    w_ext_o[WindowF] = normalize(window_f, w_pkt_i.user, w_side_i.state.st1);

    // the slot 14 entry puts ssp back at the top of the DTCM
    if (w_commit_i && w_side_i.entry == EntryFallback) begin
      w_ext_o[WindowE].valid = 1'b1;
      w_ext_o[WindowE].idx   = RegSsp;
      w_ext_o[WindowE].value = acc_t'(DTCM_WORDS);
    end

    if (dbg_write_i.valid) begin
      w_ext_o[WindowE] = normalize(dbg_write_i, 1'b0, w_side_i.state.st1);
    end
  end

  // Every write at its fixed position, the order in which they take effect:
  // a pointer step comes after a load into that pointer, and the window
  // stores come last.
  always_comb begin
    for (int unsigned index = 0; index < NumDuWrites; index++) begin
      w_writes_o[index] = w_ext_o[index];
    end
    for (int unsigned index = 0; index < AdWrites; index++) begin
      w_writes_o[WSlotAd+index].valid = w_commit_i && w_pkt_i.ad_wr[index].valid;
      w_writes_o[WSlotAd+index].idx   = ptr_reg(w_pkt_i.ad_wr[index].ptr);
      w_writes_o[WSlotAd+index].value = acc_t'(w_pkt_i.ad_wr[index].value);
    end
    for (int unsigned index = 0; index < PfuWrites; index++) begin
      w_writes_o[WSlotPfu+index] = w_pfu_i[index];
    end
    w_writes_o[WSlotWindow]   = w_ext_o[WindowE];
    w_writes_o[WSlotWindow+1] = w_ext_o[WindowF];
  end

  // The trace lists each register once, with the write that stands: a write
  // stands unless a later one names its register. The standing writes are
  // packed in order straight from their fixed positions, so the path into the
  // trace register holds one packing.
  logic        [       WWrites-1:0] write_stands;
  reg_write_t  [TraceRegWrites-1:0] trace_regs;
  int unsigned                      write_count;

  always_comb begin
    int unsigned count;
    write_count = 0;
    for (int unsigned index = 0; index < WWrites; index++) begin
      write_count += 32'(w_writes_o[index].valid);
      write_stands[index] = w_writes_o[index].valid;
      for (int unsigned later = index + 1; later < WWrites; later++) begin
        if (slot_names(later, w_writes_o[later], w_writes_o[index].idx)) begin
          write_stands[index] = 1'b0;
        end
      end
    end

    trace_regs = '0;
    count = 0;
    for (int unsigned index = 0; index < WWrites; index++) begin
      if (write_stands[index]) begin
        if (count < TraceRegWrites) begin
          trace_regs[count] = w_writes_o[index];
        end
        count++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // W: STORES
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  function automatic dm_write_t dtcm_write(input memop_t op, input logic [31:0] data,
                                           input logic commit);
    dm_write_t write;
    write.valid = commit && op.valid && 32'(op.addr) < DTCM_WORDS;
    write.addr  = op.addr;
    write.wide  = op.wide;
    write.data  = data;
    return write;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // The stores stay presented while the data memory holds W, so they do not
  // depend on the hold.
  assign dm_wr_e_o = dtcm_write(w_pkt_i.wr_e, st_data_e_i, w_store_i);
  assign dm_wr_f_o = dtcm_write(w_pkt_i.wr_f, st_data_f_i, w_store_i);

  // Posted stores leave at commit, after the W hold has made room for them
  // verilator lint_off UNUSEDSIGNAL
  function automatic xst_req_t window_store(input memop_t op, input logic [31:0] data,
                                            input logic user, input logic commit);
    xst_req_t store;
    store.valid = commit && op.valid && op.addr >= ExtDataBase;
    store.addr  = op.addr;
    store.wide  = op.wide;
    store.data  = data;
    store.user  = user;
    return store;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign xst_req_o[0] = window_store(w_pkt_i.wr_e, st_data_e_i, w_pkt_i.user, w_commit_i);
  assign xst_req_o[1] = window_store(w_pkt_i.wr_f, st_data_f_i, w_pkt_i.user, w_commit_i);

  // ---------------------------------------------------------------------------
  // RETIREMENT TRACE
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic traced_store(input memop_t op);
    return op.valid && (32'(op.addr) < DTCM_WORDS || in_mmr(op.addr));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  trace_t trace_d;
  trace_t trace_q;

  always_comb begin
    int unsigned count;
    count = 0;
    trace_d = '0;
    // a failed frame push retires as the slot 14 entry that follows it
    trace_d.valid = w_leave_i && !(w_side_i.entry != EntryNone && !w_commit_i);
    trace_d.pc = w_pkt_i.pc;
    trace_d.len = w_pkt_i.len;
    trace_d.entry = w_side_i.entry != EntryNone;
    trace_d.user = w_pkt_i.user;
    if (!w_commit_i) begin
      trace_d.fault = w_fault_i != FaultNone ? w_fault_i :
                      w_pkt_i.flow.kind == FlowTrap ? FaultTrap : FaultNone;
    end
    if (w_commit_i) begin
      trace_d.regs = trace_regs;
      count = 0;
      if (traced_store(w_pkt_i.wr_e)) begin
        trace_d.mems[count] = '{
            valid: 1'b1,
            addr: w_pkt_i.wr_e.addr & (w_pkt_i.wr_e.wide ? 16'hFFFE : 16'hFFFF),
            data: st_data_e_i[15:0]
        };
        count++;
        if (w_pkt_i.wr_e.wide) begin
          trace_d.mems[count] = '{
              valid: 1'b1,
              addr: w_pkt_i.wr_e.addr | 16'h0001,
              data: st_data_e_i[31:16]
          };
          count++;
        end
      end
      if (traced_store(w_pkt_i.wr_f)) begin
        trace_d.mems[count] = '{
            valid: 1'b1,
            addr: w_pkt_i.wr_f.addr & (w_pkt_i.wr_f.wide ? 16'hFFFE : 16'hFFFF),
            data: st_data_f_i[15:0]
        };
        count++;
        if (w_pkt_i.wr_f.wide) begin
          trace_d.mems[count] = '{
              valid: 1'b1,
              addr: w_pkt_i.wr_f.addr | 16'h0001,
              data: st_data_f_i[31:16]
          };
          count++;
        end
      end
    end
  end

  // The trace leaves through a register, so it adds no path from the W-stage
  // hold to the port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trace_q <= '0;
    end else begin
      trace_q <= trace_d;
    end
  end

  assign trace_o = trace_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic pfu_slot_moved;  // a flow unit write outside its own slot

  always_comb begin
    pfu_slot_moved = 1'b0;
    for (int unsigned slot = 0; slot < PfuWrites; slot++) begin
      pfu_slot_moved |= w_pfu_i[slot].valid && w_pfu_i[slot].idx != PfuSlotRegs[slot];
    end
  end

  `HII_ASSERT(BusFits_A, write_count <= TraceRegWrites, clk_i, rst_ni)
  `HII_ASSERT(WindowAlone_A, !((|w_core || |w_unit) && ac1_left != '0), clk_i, rst_ni)
  `HII_ASSERT(MergeReadAlone_A, !(x_window && (ac1_window || r_window || |w_core)), clk_i, rst_ni)
  `HII_ASSERT(MergeReadFAlone_A, !(r_window && (ac1_window || |w_core)), clk_i, rst_ni)
  `HII_ASSERT(TailAlone_A, !(tail_q.valid && (w_commit_i && (|w_unit) || ac1_left != '0)), clk_i,
              rst_ni)
  `HII_ASSERT(LastReadLeaves_A, ac1_more && ac1_go_i && !ac1_leave_i |=> ac1_left != '0, clk_i,
              rst_ni)
  `HII_ASSERT(PfuSlotFixed_A, !pfu_slot_moved, clk_i, rst_ni)
  `HII_ASSERT(NoWriteUnlessCommit_A, w_commit_i || dbg_write_i.valid || write_count == 0, clk_i,
              rst_ni)
  `HII_ASSERT(DebugWriteAlone_A, !(dbg_write_i.valid && (w_pkt_i.valid || ac1_pkt_i.valid)), clk_i,
              rst_ni)
  `HII_ASSERT(DebugReadAlone_A, !(dbg_sel_i && (x_window || r_window || |w_core || ac1_window)),
              clk_i, rst_ni)
  `HII_ASSERT(StoreOnlyClean_A, w_store_i || !(dm_wr_e_o.valid || dm_wr_f_o.valid), clk_i, rst_ni)

endmodule
