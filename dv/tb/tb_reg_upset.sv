// Upsets of the core's parity-protected register files.
module tb_reg_upset;

  import hii_pkg::*;
  import hii_core_pkg::*;

  // ---------------------------------------------------------------------------
  // STORED BITS
  // ---------------------------------------------------------------------------
  // Every register of a group holds its data bits and one parity bit. Bit n
  // counts through the groups in this order, and through each register's data
  // bits before its parity bit.
  typedef enum int unsigned {
    GroupDuAcc,
    GroupDuT,
    GroupDuTrn,
    GroupDuSt0,
    GroupAguSpec,
    GroupAguCom,
    GroupAguBsa,
    GroupAguBk,
    GroupAguSt2,
    GroupCopyBsa,
    GroupCopyBk,
    GroupCopySt2,
    GroupPfuSpec,
    GroupPfuCom,
    GroupPfuVbr,
    NumGroups
  } group_e;

  localparam word_t St0Bits = St0WriteMask;
  localparam word_t St1Bits = St1WriteMask;
  localparam word_t St2Bits = St2WriteMask;
  localparam int unsigned VbrLsb = 3;  // bits 2:0 read as zero and are not stored

  function automatic int unsigned registers(input group_e group);
    unique case (group)
      GroupDuAcc, GroupDuT: return 4;
      GroupDuTrn: return 2;
      GroupAguSpec, GroupAguCom: return NumPtr;
      GroupAguBsa, GroupAguBk, GroupCopyBsa, GroupCopyBk: return 9;
      GroupPfuSpec, GroupPfuCom: return NumFlowFields;
      default: return 1;
    endcase
  endfunction

  // Width of a flow parity field: st1 modes, reta, cfct, rptc with its flag,
  // then brc, rsa and rea with its flag of each level
  function automatic int unsigned field_width(input int unsigned field);
    unique case (field)
      0: return $countones(St1Bits);
      1: return PcWidth;
      2: return WordWidth;
      3: return 9;
      4, 7: return WordWidth;
      5, 8: return PcWidth;
      default: return PcWidth + 1;
    endcase
  endfunction

  function automatic int unsigned data_width(input group_e group, input int unsigned index);
    unique case (group)
      GroupDuAcc: return AccWidth;
      GroupDuSt0: return $countones(St0Bits);
      GroupAguSt2, GroupCopySt2: return $countones(St2Bits);
      GroupPfuSpec, GroupPfuCom: return field_width(index);
      GroupPfuVbr: return PcWidth - VbrLsb;
      default: return WordWidth;
    endcase
  endfunction

  // Position of the n-th set bit of a mask
  function automatic int unsigned mask_bit(input word_t mask, input int unsigned n);
    int unsigned seen;
    seen = 0;
    for (int unsigned position = 0; position < WordWidth; position++) begin
      if (mask[position]) begin
        if (seen == n) return position;
        seen++;
      end
    end
    return 0;
  endfunction

  function automatic reg_idx_e register_of(input group_e group, input int unsigned index);
    unique case (group)
      GroupDuAcc: return reg_idx_e'(RegA0 + 6'(index));
      GroupDuT: return reg_idx_e'(RegT0 + 6'(index));
      GroupDuTrn: return reg_idx_e'(RegTrn0 + 6'(index));
      GroupDuSt0: return RegSt0;
      GroupAguSpec, GroupAguCom: return reg_idx_e'(RegR0 + 6'(index));
      GroupAguBsa, GroupCopyBsa: return reg_idx_e'(RegBsa0 + 6'(index));
      GroupAguBk, GroupCopyBk: return reg_idx_e'(RegBk0 + 6'(index));
      GroupAguSt2, GroupCopySt2: return RegSt2;
      GroupPfuSpec, GroupPfuCom: return flow_field_reg(flow_par_t'(1) << index);
      default: return RegVbr;
    endcase
  endfunction

  function automatic string file_of(input group_e group);
    unique case (group)
      GroupDuAcc, GroupDuT, GroupDuTrn, GroupDuSt0: return "du";
      GroupAguSpec: return "agu.spec";
      GroupAguCom: return "agu.com";
      GroupAguBsa, GroupAguBk, GroupAguSt2: return "agu";
      GroupCopyBsa, GroupCopyBk, GroupCopySt2: return "regs";
      GroupPfuSpec: return "pfu.spec";
      GroupPfuCom: return "pfu.com";
      default: return "pfu";
    endcase
  endfunction

  // Name and bit position in the register as software sees it
  function automatic string bit_name(input group_e group, input int unsigned index,
                                     input int unsigned position);
    string name;
    name = register_of(group, index).name();
    name = name.substr(3, name.len() - 1).tolower();
    if ((group == GroupPfuSpec || group == GroupPfuCom) && index == 3) begin
      return position == 8 ? "rpt flag" : $sformatf("rptc bit %0d", position);
    end else if ((group == GroupPfuSpec || group == GroupPfuCom) && (index == 6 || index == 9) &&
                 position == PcWidth) begin
      return $sformatf("%s flag", index == 6 ? "rptb0" : "rptb1");
    end
    return $sformatf("%s bit %0d", name, position);
  endfunction

  // ---------------------------------------------------------------------------
  // FLIPS
  // ---------------------------------------------------------------------------
  function automatic void flip_flow(input bit committed, input int unsigned field,
                                    input int unsigned position);
    flow_state_t state;
    state = committed ? tb_top.u_dut.u_core.u_pfu.com_q[0] : tb_top.u_dut.u_core.u_pfu.spec_q[0];
    unique case (field)
      0: state.st1[position] = ~state.st1[position];
      1: state.reta[position] = ~state.reta[position];
      2: state.cfct[position] = ~state.cfct[position];
      3: begin
        if (position < 8) state.rptc[position] = ~state.rptc[position];
        else state.rpt_active = ~state.rpt_active;
      end
      4, 7: state.level[field/7].brc[position] = ~state.level[field/7].brc[position];
      5, 8: state.level[field/8].rsa[position] = ~state.level[field/8].rsa[position];
      default: begin
        if (position < PcWidth) begin
          state.level[field/9].rea[position] = ~state.level[field/9].rea[position];
        end else begin
          state.level[field/9].active = ~state.level[field/9].active;
        end
      end
    endcase
    if (committed) tb_top.u_dut.u_core.u_pfu.com_q[0] = state;
    else tb_top.u_dut.u_core.u_pfu.spec_q[0] = state;
  endfunction

  function automatic void flip_data(input group_e group, input int unsigned index,
                                    input int unsigned position);
    unique case (group)
      GroupDuAcc: begin
        tb_top.u_dut.u_core.u_du.u_regs.acc_q[index][position] =
            ~tb_top.u_dut.u_core.u_du.u_regs.acc_q[index][position];
      end
      GroupDuT: begin
        tb_top.u_dut.u_core.u_du.u_regs.t_q[index][position] =
            ~tb_top.u_dut.u_core.u_du.u_regs.t_q[index][position];
      end
      GroupDuTrn: begin
        tb_top.u_dut.u_core.u_du.u_regs.trn_q[index][position] =
            ~tb_top.u_dut.u_core.u_du.u_regs.trn_q[index][position];
      end
      GroupDuSt0: begin
        tb_top.u_dut.u_core.u_du.u_regs.st0_q[0][position] =
            ~tb_top.u_dut.u_core.u_du.u_regs.st0_q[0][position];
      end
      GroupAguSpec: begin
        tb_top.u_dut.u_core.u_agu.spec_q[index][position] =
            ~tb_top.u_dut.u_core.u_agu.spec_q[index][position];
      end
      GroupAguCom: begin
        tb_top.u_dut.u_core.u_agu.com_q[index][position] =
            ~tb_top.u_dut.u_core.u_agu.com_q[index][position];
      end
      GroupAguBsa: begin
        tb_top.u_dut.u_core.u_agu.bsa_q[index][position] =
            ~tb_top.u_dut.u_core.u_agu.bsa_q[index][position];
      end
      GroupAguBk: begin
        tb_top.u_dut.u_core.u_agu.bk_q[index][position] =
            ~tb_top.u_dut.u_core.u_agu.bk_q[index][position];
      end
      GroupAguSt2: begin
        tb_top.u_dut.u_core.u_agu.st2_q[0][position] =
            ~tb_top.u_dut.u_core.u_agu.st2_q[0][position];
      end
      GroupCopyBsa: begin
        tb_top.u_dut.u_core.u_regs.bsa_q[index][position] =
            ~tb_top.u_dut.u_core.u_regs.bsa_q[index][position];
      end
      GroupCopyBk: begin
        tb_top.u_dut.u_core.u_regs.bk_q[index][position] =
            ~tb_top.u_dut.u_core.u_regs.bk_q[index][position];
      end
      GroupCopySt2: begin
        tb_top.u_dut.u_core.u_regs.st2_q[0][position] =
            ~tb_top.u_dut.u_core.u_regs.st2_q[0][position];
      end
      GroupPfuSpec: flip_flow(1'b0, index, position);
      GroupPfuCom: flip_flow(1'b1, index, position);
      default: begin
        tb_top.u_dut.u_core.u_pfu.vbr_q[0][position] = ~tb_top.u_dut.u_core.u_pfu.vbr_q[0][position];
      end
    endcase
  endfunction

  function automatic void flip_parity(input group_e group, input int unsigned index);
    unique case (group)
      GroupDuAcc: begin
        tb_top.u_dut.u_core.u_du.u_regs.acc_par_q[index] =
            ~tb_top.u_dut.u_core.u_du.u_regs.acc_par_q[index];
      end
      GroupDuT: begin
        tb_top.u_dut.u_core.u_du.u_regs.t_par_q[index] =
            ~tb_top.u_dut.u_core.u_du.u_regs.t_par_q[index];
      end
      GroupDuTrn: begin
        tb_top.u_dut.u_core.u_du.u_regs.trn_par_q[index] =
            ~tb_top.u_dut.u_core.u_du.u_regs.trn_par_q[index];
      end
      GroupDuSt0: begin
        tb_top.u_dut.u_core.u_du.u_regs.st0_par_q[0] =
            ~tb_top.u_dut.u_core.u_du.u_regs.st0_par_q[0];
      end
      GroupAguSpec: begin
        tb_top.u_dut.u_core.u_agu.spec_par_q[index] =
            ~tb_top.u_dut.u_core.u_agu.spec_par_q[index];
      end
      GroupAguCom: begin
        tb_top.u_dut.u_core.u_agu.com_par_q[index] = ~tb_top.u_dut.u_core.u_agu.com_par_q[index];
      end
      GroupAguBsa: begin
        tb_top.u_dut.u_core.u_agu.bsa_par_q[index] = ~tb_top.u_dut.u_core.u_agu.bsa_par_q[index];
      end
      GroupAguBk: begin
        tb_top.u_dut.u_core.u_agu.bk_par_q[index] = ~tb_top.u_dut.u_core.u_agu.bk_par_q[index];
      end
      GroupAguSt2: begin
        tb_top.u_dut.u_core.u_agu.st2_par_q[0] = ~tb_top.u_dut.u_core.u_agu.st2_par_q[0];
      end
      GroupCopyBsa: begin
        tb_top.u_dut.u_core.u_regs.bsa_par_q[index] = ~tb_top.u_dut.u_core.u_regs.bsa_par_q[index];
      end
      GroupCopyBk: begin
        tb_top.u_dut.u_core.u_regs.bk_par_q[index] = ~tb_top.u_dut.u_core.u_regs.bk_par_q[index];
      end
      GroupCopySt2: begin
        tb_top.u_dut.u_core.u_regs.st2_par_q[0] = ~tb_top.u_dut.u_core.u_regs.st2_par_q[0];
      end
      GroupPfuSpec: begin
        tb_top.u_dut.u_core.u_pfu.spec_par_q[0][index] =
            ~tb_top.u_dut.u_core.u_pfu.spec_par_q[0][index];
      end
      GroupPfuCom: begin
        tb_top.u_dut.u_core.u_pfu.com_par_q[0][index] =
            ~tb_top.u_dut.u_core.u_pfu.com_par_q[0][index];
      end
      default: begin
        tb_top.u_dut.u_core.u_pfu.vbr_par_q[0] = ~tb_top.u_dut.u_core.u_pfu.vbr_par_q[0];
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // CAMPAIGN INTERFACE
  // ---------------------------------------------------------------------------
  function automatic int unsigned bits();
    int unsigned total;
    total = 0;
    for (int unsigned group = 0; group < NumGroups; group++) begin
      for (int unsigned index = 0; index < registers(group_e'(group)); index++) begin
        total += data_width(group_e'(group), index) + 1;
      end
    end
    return total;
  endfunction

  // Flip bit n in place and name it
  function automatic string flip(int unsigned n);
    int unsigned rest;
    rest = n;
    for (int unsigned group_index = 0; group_index < NumGroups; group_index++) begin
      group_e group;
      group = group_e'(group_index);
      for (int unsigned index = 0; index < registers(group); index++) begin
        int unsigned width;
        width = data_width(group, index);
        if (rest < width) begin
          int unsigned position;
          position = rest;
          unique case (group)
            GroupDuSt0: position = mask_bit(St0Bits, rest);
            GroupAguSt2, GroupCopySt2: position = mask_bit(St2Bits, rest);
            GroupPfuVbr: position = rest + VbrLsb;
            GroupPfuSpec, GroupPfuCom: if (index == 0) position = mask_bit(St1Bits, rest);
            default: ;
          endcase
          flip_data(group, index, position);
          return $sformatf("%s %s", file_of(group), bit_name(group, index, position));
        end else if (rest == width) begin
          string name;
          flip_parity(group, index);
          name = register_of(group, index).name();
          return $sformatf("%s %s parity", file_of(group), name.substr(3, name.len() - 1).tolower());
        end
        rest -= width + 1;
      end
    end
    $fatal(1, "tb_reg_upset: bit %0d of %0d does not exist", n, bits());
    return "";
  endfunction

endmodule
