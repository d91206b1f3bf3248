// Pipeline control state carried with each packet inside hii_core.
package hii_core_pkg;

  import hii_pkg::*;

  // ---------------------------------------------------------------------------
  // STAGES
  // ---------------------------------------------------------------------------
  localparam int unsigned NumStages = 7;

  // W writes outside the AGU steps and the flow unit: six DU results and two window stores
  localparam int unsigned ExtWrites = 8;

  typedef reg_write_t [ExtWrites-1:0] ext_writes_t;

  // Every W write at a fixed position, a later one winning: the DU results,
  // the AGU pointer steps, the flow unit's changes and the two window stores
  localparam int unsigned PfuWrites = 10;
  localparam int unsigned WWrites = ExtWrites + AdWrites + PfuWrites;
  localparam int unsigned WSlotAd = ExtWrites - 2;
  localparam int unsigned WSlotPfu = WSlotAd + AdWrites;
  localparam int unsigned WSlotWindow = WSlotPfu + PfuWrites;

  typedef reg_write_t [WWrites-1:0] w_writes_t;

  // The register that each flow unit slot names
  localparam reg_idx_e [PfuWrites-1:0] PfuSlotRegs = {
    RegRea1, RegRsa1, RegRea0, RegRsa0, RegBrc1, RegBrc0, RegRptc, RegSt1, RegCfct, RegReta
  };

  // Slots that can name a pointer, and slots that can name any register
  function automatic logic slot_names_ptr(input int unsigned slot);
    return slot < WSlotPfu || slot >= WSlotWindow;
  endfunction

  function automatic logic slot_names_any(input int unsigned slot);
    return slot < WSlotAd || slot >= WSlotWindow;
  endfunction

  // X results of the packet in W for the DU's own files, by register
  typedef struct packed {
    logic [3:0]  acc_valid;
    acc_t [3:0]  acc;
    logic [3:0]  t_valid;
    word_t [3:0] t;
    logic [1:0]  trn_valid;
    word_t [1:0] trn;
    logic        st0_valid;
    word_t       st0;
  } du_own_t;

  typedef enum logic [2:0] {
    StD   = 3'd0,
    StAd  = 3'd1,
    StAc1 = 3'd2,
    StAc2 = 3'd3,
    StR   = 3'd4,
    StX   = 3'd5,
    StW   = 3'd6
  } stage_e;

  typedef logic [NumStages-1:0] stage_vec_t;

  // ---------------------------------------------------------------------------
  // EXTERNAL DATA UNIT
  // ---------------------------------------------------------------------------
  typedef logic [$clog2(KeptLevels)-1:0] kept_level_t;  // level that keeps a flushed load
  typedef logic [$clog2(WriteBufferEntries + 1)-1:0] xst_free_t;  // free write-buffer entries
  typedef xst_req_t [1:0] xst_pair_t;  // stores of write ports E and F
  typedef logic [2:0][31:0] xld_data_t;  // load answers of read ports b, c and d

  // ---------------------------------------------------------------------------
  // DEBUG RUN CONTROL
  // ---------------------------------------------------------------------------
  typedef hii_dbg_pkg::dbg_run_req_t run_req_t;
  typedef hii_dbg_pkg::dbg_run_rsp_t run_rsp_t;
  typedef hii_dbg_pkg::dbg_reg_req_t reg_req_t;
  typedef hii_dbg_pkg::dbg_reg_rsp_t reg_rsp_t;
  typedef hii_dbg_pkg::dbg_bp_t [hii_dbg_pkg::Breakpoints-1:0] bp_set_t;
  typedef hii_dbg_pkg::dbg_wp_t [hii_dbg_pkg::Watchpoints-1:0] wp_set_t;

  // ---------------------------------------------------------------------------
  // FLOW STATE
  // ---------------------------------------------------------------------------
  // One block-repeat level
  typedef struct packed {
    logic  active;
    word_t brc;
    pc_t   rsa;
    pc_t   rea;
  } rpt_level_t;

  // Repeat hierarchy, fast-return registers and modes. D keeps a speculative
  // copy and W a committed one, and every packet carries the copy after itself.
  typedef struct packed {
    logic             rpt_active;
    logic [7:0]       rptc;
    rpt_level_t [1:0] level;
    pc_t              reta;
    word_t            cfct;
    word_t            st1;
  } flow_state_t;

  // ---------------------------------------------------------------------------
  // PACKET SIDE INFORMATION
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    EntryNone     = 2'd0,
    EntryFault    = 2'd1,  // exception entry with a frame on ssp
    EntryIrq      = 2'd2,  // interrupt entry with a frame on ssp
    EntryFallback = 2'd3   // slot 14 entry without a frame
  } entry_kind_e;

  typedef struct packed {
    flow_state_t state;        // D state after the packet
    flow_state_t changed;      // bits of the D state the packet itself wrote
    pc_t         next_pc;      // packet dispatched after this one
    logic        alt;          // conditional branch owning an alternate buffer
    logic        alt_tag;
    entry_kind_e entry;
    logic        nmi;          // the entry is the error NMI
    logic [7:0]  slot;         // vector slot of an entry
    logic [2:0]  level;        // priority of an interrupt entry
    reg_idx_e    par_reg;      // register whose parity check faulted the packet
    logic [63:0] frame;        // {st1, cfct, reta[23:16], reta[15:0]} before the packet
    logic        mmr;          // a memop addresses the register window
    logic [31:0] mmr_data_b;   // register window reads, replace the memory operands
    logic [31:0] mmr_data_c;
    logic [31:0] mmr_data_d;
    logic        mmr_error;
    logic        mpu_deny;     // the MPU denies the frame stores of a ccall
    fault_e      frame_fault;  // AD fault of a ccall's frame, taken only if the ccall is taken
    logic        cfg_parity;   // slot 10 from a configuration register, reported by its own unit
    logic [31:0] opnd_b;       // memory operands, valid from X
    logic [31:0] opnd_c;
    logic [31:0] opnd_d;
    logic        nowatch;      // the first packet after a debug resume or step
    logic        watch;        // a debug watchpoint matched in AC1
  } side_t;

  // Entry waiting for injection in D
  typedef struct packed {
    logic        valid;
    entry_kind_e kind;
    logic        nmi;
    logic [7:0]  slot;
    logic [2:0]  level;
    pc_t         ret_pc;
  } entry_req_t;

  // Interrupt entry for the offered line or NMI, returning to ret_pc
  // verilator lint_off UNUSEDSIGNAL
  function automatic entry_req_t irq_entry(input irq_offer_t offer, input pc_t ret_pc);
    entry_req_t entry;
    entry.valid = 1'b1;
    entry.kind = EntryIrq;
    entry.nmi = offer.nmi;
    entry.slot = offer.slot;
    entry.level = offer.level;
    entry.ret_pc = ret_pc;
    return entry;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // FLOW STATE HELPERS
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  function automatic word_t flags_of(input flow_state_t state);
    word_t cfct;
    cfct = '0;
    cfct[CfctRptcLsb+:8] = state.rptc;
    cfct[CfctRptAct] = state.rpt_active;
    cfct[CfctRptb0Act] = state.level[0].active;
    cfct[CfctRptb1Act] = state.level[1].active;
    return cfct;
  endfunction

  function automatic flow_state_t restore_flags(input flow_state_t state, input word_t cfct);
    flow_state_t result;
    result = state;
    result.rptc = cfct[CfctRptcLsb+:8];
    result.rpt_active = cfct[CfctRptAct];
    result.level[0].active = cfct[CfctRptb0Act];
    result.level[1].active = cfct[CfctRptb1Act];
    return result;
  endfunction

  function automatic flow_state_t clear_levels(input flow_state_t state);
    flow_state_t result;
    result = state;
    result.rpt_active = 1'b0;
    result.level[0].active = 1'b0;
    result.level[1].active = 1'b0;
    return result;
  endfunction

  function automatic pc_t vector_of(input pc_t vbr, input logic [7:0] slot);
    return {vbr[PcWidth-1:3], 3'b000} + (pc_t'(slot) << 3);
  endfunction

  // Writes from X results and the register window into the flow registers
  function automatic flow_state_t apply_writes(input flow_state_t state, input ext_writes_t writes);
    flow_state_t result;
    result = state;
    for (int unsigned index = 0; index < ExtWrites; index++) begin
      if (writes[index].valid) begin
        unique case (writes[index].idx)
          RegSt1:  result.st1 = writes[index].value[15:0];
          RegReta: result.reta = writes[index].value[23:0];
          RegCfct: result.cfct = writes[index].value[15:0];
          RegBrc0: result.level[0].brc = writes[index].value[15:0];
          RegBrc1: result.level[1].brc = writes[index].value[15:0];
          RegRsa0: result.level[0].rsa = writes[index].value[23:0];
          RegRea0: result.level[0].rea = writes[index].value[23:0];
          RegRsa1: result.level[1].rsa = writes[index].value[23:0];
          RegRea1: result.level[1].rea = writes[index].value[23:0];
          default: ;
        endcase
      end
    end
    return result;
  endfunction

  // Condition of bcc and ccall, evaluated with the values of every older packet
  function automatic logic cond_true(input logic [7:0] cond, input acc_t [3:0] acc,
                                     input word_t [3:0] t, input word_t st0,
                                     input ptr_read_t [PtrReads-1:0] ptr_rd);
    logic [4:0] operand;
    logic [2:0] test;
    logic signed [AccWidth-1:0] value;
    logic zero;
    logic negative;
    logic overflow;
    logic result;
    operand = cond[7:3];
    test = cond[2:0];
    value = '0;
    overflow = 1'b0;
    if (operand < 5'd4) begin
      value = signed'(acc[operand[1:0]]);
      overflow = st0[St0Ov0+32'(operand[1:0])];
    end else if (operand < 5'd8) begin
      value = AccWidth'(signed'(t[operand[1:0]]));
    end else if (operand < 5'd16) begin
      for (int unsigned slot = 0; slot < PtrReads; slot++) begin
        if (ptr_rd[slot].valid && ptr_rd[slot].ptr == {1'b0, operand[2:0]}) begin
          value = AccWidth'(signed'(ptr_rd[slot].value));
        end
      end
    end
    zero = value == '0;
    negative = value[AccWidth-1];
    result = 1'b0;
    if (operand == CondFlags) begin
      unique case (test)
        3'd0: result = st0[St0Tc1];
        3'd1: result = !st0[St0Tc1];
        3'd2: result = st0[St0Tc2];
        3'd3: result = !st0[St0Tc2];
        3'd4: result = st0[St0Carry];
        3'd5: result = !st0[St0Carry];
        3'd6: result = 1'b1;
        default: result = 1'b0;
      endcase
    end else begin
      unique case (test)
        3'd0: result = zero;
        3'd1: result = !zero;
        3'd2: result = negative;
        3'd3: result = negative || zero;
        3'd4: result = !negative && !zero;
        3'd5: result = !negative;
        3'd6: result = overflow;
        default: result = !overflow;
      endcase
    end
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // REGISTER PARITY EVENTS
  // ---------------------------------------------------------------------------
  // Lowest register index in a set
  function automatic reg_idx_e first_reg(input reg_mask_t regs);
    reg_idx_e idx;
    idx = RegA0;
    for (int index = NumRegIdx - 1; index >= 0; index--) begin
      if (regs[index]) begin
        idx = reg_idx_e'(6'(index));
      end
    end
    return idx;
  endfunction

  // Error unit source of a register
  function automatic array_e reg_array(input reg_idx_e idx);
    if (idx <= RegT3 || idx == RegTrn0 || idx == RegTrn1) begin
      return ArrRegDu;
    end else if ((idx >= RegR0 && idx <= RegSsp) || idx == RegSt2 ||
                 (idx >= RegBk0 && idx <= RegBkc) || (idx >= RegBsa0 && idx <= RegBsac)) begin
      return ArrRegAgu;
    end
    return ArrRegPfu;
  endfunction

  // ---------------------------------------------------------------------------
  // FLOW STATE PARITY
  // ---------------------------------------------------------------------------
  // One even parity bit per register: st1, reta, cfct, rptc with the rpt flag,
  // then brc, rsa and rea with the active flag of each level.
  localparam int unsigned NumFlowFields = 10;

  typedef logic [NumFlowFields-1:0] flow_par_t;

  function automatic flow_par_t flow_parity(input flow_state_t state);
    flow_par_t parity;
    parity[0] = ^state.st1;
    parity[1] = ^state.reta;
    parity[2] = ^state.cfct;
    parity[3] = ^{state.rpt_active, state.rptc};
    for (int unsigned level = 0; level < 2; level++) begin
      parity[4+3*level] = ^state.level[level].brc;
      parity[5+3*level] = ^state.level[level].rsa;
      parity[6+3*level] = ^{state.level[level].active, state.level[level].rea};
    end
    return parity;
  endfunction

  // Field of a flow register, or none
  function automatic flow_par_t flow_field(input reg_idx_e idx);
    flow_par_t field;
    field = '0;
    unique case (idx)
      RegSt1:  field[0] = 1'b1;
      RegReta: field[1] = 1'b1;
      RegCfct: field[2] = 1'b1;
      RegRptc: field[3] = 1'b1;
      RegBrc0: field[4] = 1'b1;
      RegRsa0: field[5] = 1'b1;
      RegRea0: field[6] = 1'b1;
      RegBrc1: field[7] = 1'b1;
      RegRsa1: field[8] = 1'b1;
      RegRea1: field[9] = 1'b1;
      default: ;
    endcase
    return field;
  endfunction

  // The slot 14 entry reloads every field
  localparam flow_par_t FallbackFields = '1;

  // Register of the lowest field in a set
  function automatic reg_idx_e flow_field_reg(input flow_par_t fields);
    reg_idx_e idx;
    idx = RegSt1;
    for (int index = NumFlowFields - 1; index >= 0; index--) begin
      if (fields[index]) begin
        unique case (index)
          0: idx = RegSt1;
          1: idx = RegReta;
          2: idx = RegCfct;
          3: idx = RegRptc;
          4: idx = RegBrc0;
          5: idx = RegRsa0;
          6: idx = RegRea0;
          7: idx = RegBrc1;
          8: idx = RegRsa1;
          default: idx = RegRea1;
        endcase
      end
    end
    return idx;
  endfunction

  // Fields with any bit set
  function automatic flow_par_t flow_parity_any(input flow_state_t state);
    flow_par_t any;
    any[0] = |state.st1;
    any[1] = |state.reta;
    any[2] = |state.cfct;
    any[3] = |{state.rpt_active, state.rptc};
    for (int unsigned level = 0; level < 2; level++) begin
      any[4+3*level] = |state.level[level].brc;
      any[5+3*level] = |state.level[level].rsa;
      any[6+3*level] = |{state.level[level].active, state.level[level].rea};
    end
    return any;
  endfunction

  // Bits of the fields in a set
  function automatic flow_state_t field_bits(input flow_par_t fields);
    flow_state_t bits;
    bits = '0;
    bits.st1 = {WordWidth{fields[0]}};
    bits.reta = {PcWidth{fields[1]}};
    bits.cfct = {WordWidth{fields[2]}};
    bits.rpt_active = fields[3];
    bits.rptc = {8{fields[3]}};
    for (int unsigned level = 0; level < 2; level++) begin
      bits.level[level].brc = {WordWidth{fields[4+3*level]}};
      bits.level[level].rsa = {PcWidth{fields[5+3*level]}};
      bits.level[level].active = fields[6+3*level];
      bits.level[level].rea = {PcWidth{fields[6+3*level]}};
    end
    return bits;
  endfunction

  // Whole fields of the snapshot where the packet changed any bit, the rest
  // from the base. A field is never assembled from two copies, so a bad bit
  // of the base cannot reach a field that is given fresh parity.
  function automatic flow_state_t merge_fields(input flow_state_t base, input flow_state_t snapshot,
                                               input flow_par_t fields);
    flow_state_t bits;
    bits = field_bits(fields);
    return (base & ~bits) | (snapshot & bits);
  endfunction

  // Parity after an update that replaced some fields whole. Every other field
  // keeps the error it had, also where some of its bits changed.
  function automatic flow_par_t carry_parity(input flow_par_t bad, input flow_state_t after,
                                             input flow_par_t replaced);
    return flow_parity(after) ^ (bad & ~replaced);
  endfunction

  // Parity after an update: fields that changed or were written get fresh
  // parity, the others keep theirs so that an upset stays visible.
  function automatic flow_par_t next_parity(input flow_par_t parity, input flow_state_t old_state,
                                            input flow_state_t after, input flow_par_t written);
    flow_par_t touched;
    touched = written | flow_parity_any(old_state ^ after);
    return (parity & ~touched) | (flow_parity(after) & touched);
  endfunction

endpackage
