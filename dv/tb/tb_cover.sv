// Functional coverage of the top-level runs.
module tb_cover;

  import hii_pkg::*;
  import hii_core_pkg::*;

  // ---------------------------------------------------------------------------
  // INSTRUCTION GROUPS
  // ---------------------------------------------------------------------------
  // Groups follow the units of the pairing rules, so two instructions of one
  // unit group never form a legal pair.
  typedef enum logic [4:0] {
    GroupNop,
    GroupAlu,      // ALU, dual 16-bit, cmpsel, btst on an accumulator
    GroupShift,    // shifts, exp, norm, sth
    GroupMac,      // one MAC lane
    GroupDualMac,  // both MAC lanes
    GroupAu,       // AU op in X
    GroupBitMem,   // bit operations on memory
    GroupMoveMem,  // memory-to-memory move
    GroupAddress,  // lda and the address-stage AU op
    GroupLoad,
    GroupStore,
    GroupMoveReg,
    GroupRepeat,
    GroupBranch,
    GroupCall,
    GroupReturn,
    GroupSystem,
    GroupStack,    // push, pop, ldl #k32 and the six-byte st
    GroupReserved
  } group_e;

  function automatic group_e group_of(input logic [6:0] opcode);
    case (opcode)
      7'h00: return GroupNop;
      7'h08, 7'h09, 7'h0A, 7'h15, 7'h16, 7'h23, 7'h31, 7'h45, 7'h46: return GroupAlu;
      7'h0B, 7'h0C, 7'h12, 7'h1B, 7'h42: return GroupShift;
      7'h17, 7'h18, 7'h19, 7'h47: return GroupMac;
      7'h36, 7'h37, 7'h38: return GroupDualMac;
      7'h1E, 7'h32: return GroupAu;
      7'h1A, 7'h48: return GroupBitMem;
      7'h1D: return GroupMoveMem;
      7'h1F, 7'h33, 7'h28, 7'h29, 7'h2A, 7'h2B, 7'h2C, 7'h2D, 7'h2E, 7'h2F: return GroupAddress;
      7'h10, 7'h13, 7'h30, 7'h40, 7'h43: return GroupLoad;
      7'h11, 7'h14, 7'h3C, 7'h41, 7'h44: return GroupStore;
      7'h1C: return GroupMoveReg;
      7'h0F, 7'h22, 7'h49: return GroupRepeat;
      7'h20, 7'h34, 7'h3A: return GroupBranch;
      7'h21, 7'h35, 7'h3B: return GroupCall;
      7'h01, 7'h02: return GroupReturn;
      7'h03, 7'h04, 7'h05, 7'h06, 7'h07: return GroupSystem;
      7'h0D, 7'h0E, 7'h50, 7'h51: return GroupStack;
      default: return GroupReserved;
    endcase
  endfunction

  // Program bytes come from the reference model, which holds the same image as the ITCM
  function automatic logic [7:0] program_byte(input pc_t pc);
    return tb_top.iss.pbyte(pc);
  endfunction

  // ---------------------------------------------------------------------------
  // RETIRED PACKETS
  // ---------------------------------------------------------------------------
  covergroup packet_cg with function sample (
      logic [6:0] opcode, group_e group, logic [3:0] length, fault_e fault
  );
    option.per_instance = 1;

    opcode_cp: coverpoint opcode {
      bins nop = {OpNop};
      bins ret = {OpRet};
      bins reti = {OpReti};
      bins idle = {OpIdle};
      bins trap = {OpTrap};
      bins isync = {OpIsync};
      bins ei = {OpEi};
      bins di = {OpDi};
      bins alu_acc = {OpAluR};
      bins dual_acc = {OpAlu2R};
      bins cmpsel = {OpCmpsel};
      bins shift_t = {OpShiftT};
      bins norm_exp = {OpNormExp};
      bins push = {OpPush};
      bins pop = {OpPop};
      bins rpt = {OpRpt};
      bins ld = {OpLd};
      bins st = {OpSt};
      bins sth = {OpSth};
      bins ldl = {OpLdl};
      bins stl = {OpStl};
      bins alu_mem = {OpAluM};
      bins dual_mem = {OpAlu2M};
      bins mac_mem = {OpMacM};
      bins mac_reg = {OpMacR};
      bins mac_coef = {OpMacC};
      bins bit_mem = {OpBitM};
      bins shift_k = {OpShiftK};
      bins mov_reg = {OpMovR};
      bins mov_mem = {OpMovMm};
      bins au_x = {OpAuR};
      bins au_ad = {OpAdR};
      bins b = {OpB};
      bins call = {OpCall};
      bins rptb = {OpRptb};
      bins btst_acc = {OpBtstR};
      bins lda[] = {[7'h28 : 7'h2F]};
      bins ld_k = {OpLdK};
      bins alu_k = {OpAluK};
      bins au_x_k = {OpAuK};
      bins au_ad_k = {OpAdK};
      bins bcc = {OpBcc};
      bins ccall = {OpCcall};
      bins mac2 = {OpMac2};
      bins mas2 = {OpMas2};
      bins mpy2 = {OpMpy2};
      bins b_l = {OpBl};
      bins call_l = {OpCalll};
      bins st_k = {OpStK};
      bins ld_long = {OpLdX};
      bins st_long = {OpStX};
      bins sth_long = {OpSthX};
      bins ldl_long = {OpLdlX};
      bins stl_long = {OpStlX};
      bins alu_mem_long = {OpAluMX};
      bins dual_mem_long = {OpAlu2MX};
      bins mac_mem_long = {OpMacMX};
      bins bit_mem_long = {OpBitMX};
      bins rptb_l = {OpRptbl};
      bins ldl_k32 = {OpLdlK};
      bins st_k_long = {OpStKX};
      bins reserved = {[7'h24 : 7'h27], 7'h39, [7'h3D : 7'h3F], [7'h4A : 7'h4F], [7'h52 : 7'h7F]};
    }

    group_cp: coverpoint group {
      bins nop = {GroupNop};
      bins alu = {GroupAlu};
      bins shift = {GroupShift};
      bins mac = {GroupMac};
      bins dual_mac = {GroupDualMac};
      bins au = {GroupAu};
      bins bit_mem = {GroupBitMem};
      bins move_mem = {GroupMoveMem};
      bins address = {GroupAddress};
      bins load = {GroupLoad};
      bins store = {GroupStore};
      bins move_reg = {GroupMoveReg};
      bins repeat_loop = {GroupRepeat};
      bins branch = {GroupBranch};
      bins call = {GroupCall};
      bins return_entry = {GroupReturn};
      bins system = {GroupSystem};
      bins stack = {GroupStack};
      bins reserved = {GroupReserved};
    }

    length_cp: coverpoint length iff (fault == FaultNone) {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
      bins five = {5};
      bins six = {6};
    }

    // slots 1 (NMI) and 14 (entry fallback) are entries, never the fault of a packet
    fault_cp: coverpoint fault {
      bins none = {FaultNone};
      bins illegal = {FaultIllegal};
      bins privilege = {FaultPrivilege};
      bins mpu_fetch = {FaultMpuFetch};
      bins mpu_read = {FaultMpuRead};
      bins mpu_write = {FaultMpuWrite};
      bins fetch_bus = {FaultFetchBus};
      bins load_bus = {FaultLoadBus};
      bins ecc = {FaultEcc};
      bins parity = {FaultParity};
      bins trap = {FaultTrap};
      bins data_access = {FaultDataAccess};
      bins fetch_access = {FaultFetchAccess};
    }
  endgroup

  // Only groups that can start or end a legal pair have bins
  covergroup pair_cg with function sample (group_e first, group_e second);
    option.per_instance = 1;

    first_cp: coverpoint first {
      bins nop = {GroupNop};
      bins alu = {GroupAlu};
      bins shift = {GroupShift};
      bins mac = {GroupMac};
      bins dual_mac = {GroupDualMac};
      bins au = {GroupAu};
      bins bit_mem = {GroupBitMem};
      bins move_mem = {GroupMoveMem};
      bins address = {GroupAddress};
      bins load = {GroupLoad};
      bins store = {GroupStore};
      bins move_reg = {GroupMoveReg};
      bins repeat_loop = {GroupRepeat};
    }

    second_cp: coverpoint second {
      bins nop = {GroupNop};
      bins alu = {GroupAlu};
      bins shift = {GroupShift};
      bins mac = {GroupMac};
      bins dual_mac = {GroupDualMac};
      bins au = {GroupAu};
      bins bit_mem = {GroupBitMem};
      bins move_mem = {GroupMoveMem};
      bins address = {GroupAddress};
      bins load = {GroupLoad};
      bins store = {GroupStore};
      bins move_reg = {GroupMoveReg};
    }

    pair_cx: cross first_cp, second_cp;
  endgroup

  packet_cg packets = new();
  pair_cg   pairs = new();

  trace_t   trace;

  assign trace = tb_top.u_dut.trace_o;

  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n && trace.valid && !trace.entry) begin
      sample_packet(trace.pc, trace.len, trace.fault);
    end
  end

  // A clean packet is a pair when it is longer than its first instruction
  task automatic sample_packet(input pc_t pc, input logic [3:0] length, input fault_e fault);
    logic [7:0] first;
    logic [7:0] second;
    logic [2:0] first_length;
    first = program_byte(pc);
    first_length = insn_length(first);
    second = program_byte(pc + pc_t'(first_length));
    packets.sample(first[6:0], group_of(first[6:0]), length, fault);
    if (fault == FaultNone && length != {1'b0, first_length}) begin
      pairs.sample(group_of(first[6:0]), group_of(second[6:0]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // HOLDS
  // ---------------------------------------------------------------------------
  // Each source is counted in the cycles that it holds its stage
  stage_vec_t hold_source;
  logic register_d;
  logic register_ad;
  logic serial_d;
  logic alt_block;
  logic memory_raw;
  logic serial_ac1;
  logic bank_conflict;
  logic condition;
  logic write_hold;

  assign hold_source = tb_top.u_dut.u_core.u_hazard.hold_src;
  assign register_d = hold_source[StD] && |(tb_top.u_dut.u_core.u_hazard.d_regs_i.rd_d &
                                            tb_top.u_dut.u_core.u_hazard.pending_d);
  assign register_ad = hold_source[StD] &&
      |((tb_top.u_dut.u_core.u_hazard.d_regs_i.rd_ad |
         tb_top.u_dut.u_core.u_hazard.d_regs_i.wr_ad) & tb_top.u_dut.u_core.u_hazard.pending_ad);
  assign serial_d = hold_source[StD] && tb_top.u_dut.u_core.u_hazard.d_serial;
  assign alt_block = hold_source[StD] && tb_top.u_dut.u_core.u_hazard.d_alt_block_i;
  assign memory_raw = hold_source[StAc1] && tb_top.u_dut.u_core.u_hazard.ac1_raw;
  assign serial_ac1 = hold_source[StAc1] && tb_top.u_dut.u_core.u_hazard.ac1_serial_wait;
  assign bank_conflict = hold_source[StAc1] && tb_top.u_dut.u_core.u_hazard.dm_ac1_hold_i;
  assign condition = hold_source[StR];
  assign write_hold = hold_source[StW];

  covergroup hold_cg;
    option.per_instance = 1;
    register_d_cp: coverpoint register_d {bins held = {1'b1};}
    register_ad_cp: coverpoint register_ad {bins held = {1'b1};}
    serial_d_cp: coverpoint serial_d {bins held = {1'b1};}
    alt_block_cp: coverpoint alt_block {bins held = {1'b1};}
    memory_raw_cp: coverpoint memory_raw {bins held = {1'b1};}
    serial_ac1_cp: coverpoint serial_ac1 {bins held = {1'b1};}
    bank_conflict_cp: coverpoint bank_conflict {bins held = {1'b1};}
    condition_cp: coverpoint condition {bins held = {1'b1};}
    write_hold_cp: coverpoint write_hold {bins held = {1'b1};}
  endgroup

  // ---------------------------------------------------------------------------
  // BANK CONFLICTS
  // ---------------------------------------------------------------------------
  logic [2:0] read_held;  // ports D, C, B that lost their bank
  logic store_pending;

  for (genvar port = 0; port < 3; port++) begin : gen_port
    assign read_held[port] = |tb_top.u_dut.u_dmem.gen_rd[port].u_port.req_valid_o &&
        !tb_top.u_dut.u_dmem.gen_rd[port].u_port.grant_i;
  end

  assign store_pending = tb_top.u_dut.u_dmem.wr_e_i[0].valid ||
      tb_top.u_dut.u_dmem.wr_f_i[0].valid;

  covergroup bank_cg;
    option.per_instance = 1;
    port_cp: coverpoint read_held {
      bins coefficient_b = {3'b001};
      bins data_c = {3'b010};
      bins data_d = {3'b100};
      bins two_ports = {3'b011, 3'b101, 3'b110};
      bins three_ports = {3'b111};
    }
    against_cp: coverpoint store_pending {bins reads_only = {1'b0}; bins with_store = {1'b1};}
    port_against_cx: cross port_cp, against_cp;
  endgroup

  // ---------------------------------------------------------------------------
  // MISPREDICTS
  // ---------------------------------------------------------------------------
  redirect_t redirect;

  assign redirect = tb_top.u_dut.u_core.redirect;

  covergroup mispredict_cg;
    option.per_instance = 1;
    offset_cp: coverpoint redirect.target[1:0] {
      bins offset_0 = {2'd0};
      bins offset_1 = {2'd1};
      bins offset_2 = {2'd2};
      bins offset_3 = {2'd3};
    }
    source_cp: coverpoint redirect.use_alt {bins refetch = {1'b0}; bins alternate = {1'b1};}
    offset_source_cx: cross offset_cp, source_cp;
  endgroup

  hold_cg holds = new();
  bank_cg banks = new();
  mispredict_cg mispredicts = new();

  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n) begin
      if (|hold_source) holds.sample();
      if (bank_conflict) banks.sample();
      if (redirect.valid && redirect.kind == RedirMispred) mispredicts.sample();
    end
  end

endmodule
