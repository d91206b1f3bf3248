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
    GroupMpu,
    GroupIcfg,
    GroupXpage,
    GroupIcctrl,
    GroupWdt,
    GroupScrub,
    GroupDbg,
    NumGroups
  } group_e;

  // Configuration registers follow the core's register files, so that a draw
  // can keep to the core's bits alone
  localparam group_e FirstConfig = GroupMpu;
  localparam int unsigned MpuFields = 4;
  localparam int unsigned AttrField = 3;
  localparam int unsigned IcfgBits = 5;  // enable, edge and three priority bits
  localparam int unsigned XpageBits = 15;
  localparam int unsigned IcctrlBits = 2;
  localparam daddr_t WdtCtrlAddr = MmrErrBase + 16'h0040;
  localparam int unsigned ScrubCtrlBits = 2;
  // Debug parts: DBG_CTRL, then bits 15:0 and 31:16 of each BPn and WPn, each with its parity bit
  localparam int unsigned DbgCtrlBits = hii_dbg_pkg::CtrlWidth;
  localparam int unsigned DbgBreakpoints = hii_dbg_pkg::Breakpoints;
  localparam int unsigned DbgWatchpoints = hii_dbg_pkg::Watchpoints;
  localparam int unsigned DbgParts = 1 + 2 * (DbgBreakpoints + DbgWatchpoints);
  localparam int unsigned DbgWp0Part = 1 + 2 * DbgBreakpoints;

  // Bits 15, 14 and 5:0 of MPU_ATTR and bits 0, 1 and 6:4 of ICFG are stored
  function automatic int unsigned attr_position(input int unsigned n);
    return n < 6 ? n : n + 8;
  endfunction

  function automatic int unsigned icfg_position(input int unsigned n);
    return n < 2 ? n : n + 2;
  endfunction

  function automatic int unsigned irq_lines();
    return $bits(tb_top.u_dut.gen_tile[0].u_tile.u_intc.enable_q);
  endfunction

  // Entry upset last, for the model and the campaign
  group_e flipped_group = NumGroups;
  int unsigned flipped_index = 0;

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
      GroupMpu: return MpuRegions * MpuFields;
      GroupIcfg: return irq_lines();
      GroupWdt, GroupScrub: return 2;
      GroupDbg: return DbgParts;
      default: return 1;
    endcase
  endfunction

  // Width of a flow parity field: st1 modes, reta, cfct, rptc with its flag,
  // then brc, rsa and rea with its flag of each level
  function automatic int unsigned field_width(input int unsigned field);
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
    unique case (group)
      GroupDuAcc: return AccWidth;
      GroupDuSt0: return $countones(St0Bits);
      GroupAguSt2, GroupCopySt2: return $countones(St2Bits);
      GroupPfuSpec, GroupPfuCom: return field_width(index);
      GroupPfuVbr: return PcWidth - VbrLsb;
      GroupMpu: return index % MpuFields == AttrField ? 8 : WordWidth;
      GroupIcfg: return IcfgBits;
      GroupXpage: return XpageBits;
      GroupIcctrl: return IcctrlBits;
      GroupWdt: return index == 0 ? 1 : WordWidth;
      GroupScrub: return index == 0 ? ScrubCtrlBits : WordWidth;
      GroupDbg: begin
        if (index == 0) return DbgCtrlBits;
        return index < DbgWp0Part && index % 2 == 0 ? 8 : WordWidth;
      end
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
      GroupPfuVbr: return "pfu";
      GroupMpu: return "mpu";
      GroupIcfg: return "icfg";
      GroupXpage: return "xpage";
      GroupIcctrl: return "icctrl";
      GroupScrub: return "scrub";
      GroupDbg: return "dbg";
      default: return "wdt";
    endcase
  endfunction

  function automatic bit is_config(input group_e group);
    return group >= FirstConfig && group < NumGroups;
  endfunction

  // Register window address of a configuration entry
  function automatic daddr_t config_address(input group_e group, input int unsigned index);
    unique case (group)
      GroupMpu: return MmrMpuBase + daddr_t'(index);
      GroupIcfg: return MmrIntcBase + daddr_t'(index);
      GroupXpage: return MmrXmemBase;
      GroupIcctrl: return MmrCacheBase;
      GroupScrub: return MmrDmemBase + daddr_t'(index);
      GroupDbg: return daddr_t'(hii_dbg_pkg::RegDbgCtrl) + daddr_t'((index + 1) / 2);
      default: return WdtCtrlAddr + daddr_t'(index);
    endcase
  endfunction

  function automatic string config_name(input group_e group, input int unsigned index);
    string fields[MpuFields] = '{"mpu_lo", "mpu_hi", "mpu_ext", "mpu_attr"};
    unique case (group)
      GroupMpu: return $sformatf("%s%0d", fields[index%MpuFields], index / MpuFields);
      GroupIcfg: return $sformatf("icfg%0d", index);
      GroupXpage: return "xpage";
      GroupIcctrl: return "icctrl";
      GroupScrub: return index == 0 ? "scrub_ctrl" : "scrub_rate";
      GroupDbg: begin
        if (index == 0) return "dbg_ctrl";
        if (index < DbgWp0Part) return $sformatf("bp%0d part %0d", (index - 1) / 2, (index - 1) % 2);
        return $sformatf("wp%0d part %0d", (index - DbgWp0Part) / 2, (index - DbgWp0Part) % 2);
      end
      default: return index == 0 ? "wdt_ctrl" : "wdt_load";
    endcase
  endfunction

  // Name and bit position in the register as software sees it
  function automatic string bit_name(input group_e group, input int unsigned index,
                                     input int unsigned position);
    string name;
    if (is_config(group)) return $sformatf("%s bit %0d", config_name(group, index), position);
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
    state = committed ? tb_top.u_dut.gen_tile[0].u_tile.u_core.u_pfu.com_q[0] : tb_top.u_dut.gen_tile[0].u_tile.u_core.u_pfu.spec_q[0];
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
    if (committed) tb_top.u_dut.gen_tile[0].u_tile.u_core.u_pfu.com_q[0] = state;
    else tb_top.u_dut.gen_tile[0].u_tile.u_core.u_pfu.spec_q[0] = state;
  endfunction

  // ux is the lowest attribute bit of a region, above start and last
  localparam int unsigned AttrLsb = 48;

  function automatic void flip_mpu(input int unsigned index, input int unsigned position);
    mpu_region_t region;
    int unsigned attr;
    region = tb_top.u_dut.gen_tile[0].u_tile.u_mpu.cfg_q[index/MpuFields];
    unique case (index % MpuFields)
      0: region.start[position] = ~region.start[position];
      1: region.last[position] = ~region.last[position];
      2: begin
        if (position < 8) region.start[16+position] = ~region.start[16+position];
        else region.last[8+position] = ~region.last[8+position];
      end
      default: begin
        attr = AttrLsb + (position < 6 ? position : position - 8);
        region[attr] = ~region[attr];
      end
    endcase
    tb_top.u_dut.gen_tile[0].u_tile.u_mpu.cfg_q[index/MpuFields] = region;
  endfunction

  function automatic void flip_dbg(input int unsigned index, input int unsigned position);
    int unsigned point;
    int unsigned part;
    if (index == 0) begin
      tb_top.u_dut.gen_tile[0].u_tile.u_dbg.ctrl_q[position] = ~tb_top.u_dut.gen_tile[0].u_tile.u_dbg.ctrl_q[position];
    end else if (index < DbgWp0Part) begin
      point = (index - 1) / 2;
      part  = (index - 1) % 2;
      tb_top.u_dut.gen_tile[0].u_tile.u_dbg.bp_addr_q[point][16*part+position] =
          ~tb_top.u_dut.gen_tile[0].u_tile.u_dbg.bp_addr_q[point][16*part+position];
    end else begin
      point = (index - DbgWp0Part) / 2;
      part  = (index - DbgWp0Part) % 2;
      if (part == 0) begin
        tb_top.u_dut.gen_tile[0].u_tile.u_dbg.wp_addr_q[point][position] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_dbg.wp_addr_q[point][position];
      end else begin
        tb_top.u_dut.gen_tile[0].u_tile.u_dbg.wp_mask_q[point][position] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_dbg.wp_mask_q[point][position];
      end
    end
  endfunction

  function automatic void flip_dbg_parity(input int unsigned index);
    int unsigned point;
    int unsigned part;
    if (index == 0) begin
      tb_top.u_dut.gen_tile[0].u_tile.u_dbg.ctrl_par_q = ~tb_top.u_dut.gen_tile[0].u_tile.u_dbg.ctrl_par_q;
    end else if (index < DbgWp0Part) begin
      point = (index - 1) / 2;
      part  = (index - 1) % 2;
      tb_top.u_dut.gen_tile[0].u_tile.u_dbg.bp_par_q[point][part] = ~tb_top.u_dut.gen_tile[0].u_tile.u_dbg.bp_par_q[point][part];
    end else begin
      point = (index - DbgWp0Part) / 2;
      part  = (index - DbgWp0Part) % 2;
      tb_top.u_dut.gen_tile[0].u_tile.u_dbg.wp_par_q[point][part] = ~tb_top.u_dut.gen_tile[0].u_tile.u_dbg.wp_par_q[point][part];
    end
  endfunction

  function automatic void flip_config(input group_e group, input int unsigned index,
                                      input int unsigned position);
    unique case (group)
      GroupMpu: flip_mpu(index, position);
      GroupIcfg: begin
        if (position == 0) begin
          tb_top.u_dut.gen_tile[0].u_tile.u_intc.enable_q[index] = ~tb_top.u_dut.gen_tile[0].u_tile.u_intc.enable_q[index];
        end else if (position == 1) begin
          tb_top.u_dut.gen_tile[0].u_tile.u_intc.edge_q[index] = ~tb_top.u_dut.gen_tile[0].u_tile.u_intc.edge_q[index];
        end else begin
          tb_top.u_dut.gen_tile[0].u_tile.u_intc.prio_q[index][position-4] =
              ~tb_top.u_dut.gen_tile[0].u_tile.u_intc.prio_q[index][position-4];
        end
      end
      GroupXpage: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_xmem.page_q[position] = ~tb_top.u_dut.gen_tile[0].u_tile.u_xmem.page_q[position];
      end
      GroupIcctrl: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_icache.ctrl_q[position] = ~tb_top.u_dut.gen_tile[0].u_tile.u_icache.ctrl_q[position];
      end
      GroupScrub: begin
        if (index == 0) begin
          tb_top.u_dut.u_dmem.u_scrub.ctrl_q[position] =
              ~tb_top.u_dut.u_dmem.u_scrub.ctrl_q[position];
        end else begin
          tb_top.u_dut.u_dmem.u_scrub.rate_q[position] =
              ~tb_top.u_dut.u_dmem.u_scrub.rate_q[position];
        end
      end
      GroupDbg: flip_dbg(index, position);
      default: begin
        if (index == 0) begin
          tb_top.u_dut.gen_tile[0].u_tile.u_err_unit.wdt_enable_q = ~tb_top.u_dut.gen_tile[0].u_tile.u_err_unit.wdt_enable_q;
        end else begin
          tb_top.u_dut.gen_tile[0].u_tile.u_err_unit.wdt_load_q[position] =
              ~tb_top.u_dut.gen_tile[0].u_tile.u_err_unit.wdt_load_q[position];
        end
      end
    endcase
  endfunction

  function automatic void flip_config_parity(input group_e group, input int unsigned index);
    unique case (group)
      GroupMpu: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_mpu.par_q[index/MpuFields][index%MpuFields] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_mpu.par_q[index/MpuFields][index%MpuFields];
      end
      GroupIcfg: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_intc.cfg_par_q[index] = ~tb_top.u_dut.gen_tile[0].u_tile.u_intc.cfg_par_q[index];
      end
      GroupXpage: tb_top.u_dut.gen_tile[0].u_tile.u_xmem.page_par_q = ~tb_top.u_dut.gen_tile[0].u_tile.u_xmem.page_par_q;
      GroupIcctrl: tb_top.u_dut.gen_tile[0].u_tile.u_icache.ctrl_par_q = ~tb_top.u_dut.gen_tile[0].u_tile.u_icache.ctrl_par_q;
      GroupScrub: begin
        if (index == 0) begin
          tb_top.u_dut.u_dmem.u_scrub.ctrl_par_q = ~tb_top.u_dut.u_dmem.u_scrub.ctrl_par_q;
        end else begin
          tb_top.u_dut.u_dmem.u_scrub.rate_par_q = ~tb_top.u_dut.u_dmem.u_scrub.rate_par_q;
        end
      end
      GroupDbg: flip_dbg_parity(index);
      default: begin
        if (index == 0) begin
          tb_top.u_dut.gen_tile[0].u_tile.u_err_unit.wdt_enable_par_q = ~tb_top.u_dut.gen_tile[0].u_tile.u_err_unit.wdt_enable_par_q;
        end else begin
          tb_top.u_dut.gen_tile[0].u_tile.u_err_unit.wdt_load_par_q = ~tb_top.u_dut.gen_tile[0].u_tile.u_err_unit.wdt_load_par_q;
        end
      end
    endcase
  endfunction

  function automatic void flip_data(input group_e group, input int unsigned index,
                                    input int unsigned position);
    if (is_config(group)) begin
      flip_config(group, index, position);
      return;
    end
    unique case (group)
      GroupDuAcc: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_du.u_regs.acc_q[index][position] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_du.u_regs.acc_q[index][position];
      end
      GroupDuT: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_du.u_regs.t_q[index][position] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_du.u_regs.t_q[index][position];
      end
      GroupDuTrn: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_du.u_regs.trn_q[index][position] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_du.u_regs.trn_q[index][position];
      end
      GroupDuSt0: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_du.u_regs.st0_q[0][position] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_du.u_regs.st0_q[0][position];
      end
      GroupAguSpec: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_agu.spec_q[index][position] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_agu.spec_q[index][position];
      end
      GroupAguCom: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_agu.com_q[index][position] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_agu.com_q[index][position];
      end
      GroupAguBsa: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_agu.bsa_q[index][position] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_agu.bsa_q[index][position];
      end
      GroupAguBk: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_agu.bk_q[index][position] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_agu.bk_q[index][position];
      end
      GroupAguSt2: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_agu.st2_q[0][position] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_agu.st2_q[0][position];
      end
      GroupCopyBsa: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_regs.bsa_q[index][position] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_regs.bsa_q[index][position];
      end
      GroupCopyBk: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_regs.bk_q[index][position] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_regs.bk_q[index][position];
      end
      GroupCopySt2: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_regs.st2_q[0][position] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_regs.st2_q[0][position];
      end
      GroupPfuSpec: flip_flow(1'b0, index, position);
      GroupPfuCom: flip_flow(1'b1, index, position);
      default: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_pfu.vbr_q[0][position] = ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_pfu.vbr_q[0][position];
      end
    endcase
  endfunction

  function automatic void flip_parity(input group_e group, input int unsigned index);
    if (is_config(group)) begin
      flip_config_parity(group, index);
      return;
    end
    unique case (group)
      GroupDuAcc: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_du.u_regs.acc_par_q[index] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_du.u_regs.acc_par_q[index];
      end
      GroupDuT: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_du.u_regs.t_par_q[index] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_du.u_regs.t_par_q[index];
      end
      GroupDuTrn: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_du.u_regs.trn_par_q[index] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_du.u_regs.trn_par_q[index];
      end
      GroupDuSt0: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_du.u_regs.st0_par_q[0] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_du.u_regs.st0_par_q[0];
      end
      GroupAguSpec: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_agu.spec_par_q[index] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_agu.spec_par_q[index];
      end
      GroupAguCom: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_agu.com_par_q[index] = ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_agu.com_par_q[index];
      end
      GroupAguBsa: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_agu.bsa_par_q[index] = ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_agu.bsa_par_q[index];
      end
      GroupAguBk: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_agu.bk_par_q[index] = ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_agu.bk_par_q[index];
      end
      GroupAguSt2: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_agu.st2_par_q[0] = ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_agu.st2_par_q[0];
      end
      GroupCopyBsa: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_regs.bsa_par_q[index] = ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_regs.bsa_par_q[index];
      end
      GroupCopyBk: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_regs.bk_par_q[index] = ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_regs.bk_par_q[index];
      end
      GroupCopySt2: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_regs.st2_par_q[0] = ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_regs.st2_par_q[0];
      end
      GroupPfuSpec: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_pfu.spec_par_q[0][index] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_pfu.spec_par_q[0][index];
      end
      GroupPfuCom: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_pfu.com_par_q[0][index] =
            ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_pfu.com_par_q[0][index];
      end
      default: begin
        tb_top.u_dut.gen_tile[0].u_tile.u_core.u_pfu.vbr_par_q[0] = ~tb_top.u_dut.gen_tile[0].u_tile.u_core.u_pfu.vbr_par_q[0];
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // CAMPAIGN INTERFACE
  // ---------------------------------------------------------------------------
  function automatic int unsigned group_bits(input group_e group);
    int unsigned total;
    total = 0;
    for (int unsigned index = 0; index < registers(group); index++) begin
      total += data_width(group, index) + 1;
    end
    return total;
  endfunction

  function automatic int unsigned bits();
    int unsigned total;
    total = 0;
    for (int unsigned group = 0; group < NumGroups; group++) total += group_bits(group_e'(group));
    return total;
  endfunction

  // The last config_bits() of bits() are the configuration registers
  function automatic int unsigned config_bits();
    int unsigned total;
    total = 0;
    for (int unsigned group = FirstConfig; group < NumGroups; group++) begin
      total += group_bits(group_e'(group));
    end
    return total;
  endfunction

  // Address of the configuration entry upset, or an empty text for a core register
  function automatic string config_text();
    if (!is_config(flipped_group)) return "";
    return $sformatf(" cfg_addr=%04h", config_address(flipped_group, flipped_index));
  endfunction

  // The upset MPU register or XPAGE holds bad parity as stored now, so a packet that
  // consumes it faults with slot 10 (Configuration parity)
  function automatic bit slot10_entry_bad();
    unique case (flipped_group)
      GroupMpu: return tb_top.u_dut.gen_tile[0].u_tile.u_mpu.entry_error[flipped_index];
      GroupXpage: begin
        return config_parity_error(tb_top.u_dut.gen_tile[0].u_tile.u_xmem.page_q, tb_top.u_dut.gen_tile[0].u_tile.u_xmem.page_par_q);
      end
      default: return 1'b0;
    endcase
  endfunction

  // Register, data bit or parity and name of bit n, walking the groups as bits() counts them
  function automatic string locate(input int unsigned n, output group_e group,
                                   output int unsigned index, output int unsigned position,
                                   output bit parity);
    int unsigned rest;
    rest = n;
    for (int unsigned group_index = 0; group_index < NumGroups; group_index++) begin
      group = group_e'(group_index);
      for (index = 0; index < registers(group); index++) begin
        int unsigned width;
        string name;
        width = data_width(group, index);
        if (rest < width) begin
          position = rest;
          parity = 1'b0;
          unique case (group)
            GroupDuSt0: position = mask_bit(St0Bits, rest);
            GroupAguSt2, GroupCopySt2: position = mask_bit(St2Bits, rest);
            GroupPfuVbr: position = rest + VbrLsb;
            GroupPfuSpec, GroupPfuCom: if (index == 0) position = mask_bit(St1Bits, rest);
            GroupMpu: if (index % MpuFields == AttrField) position = attr_position(rest);
            GroupIcfg: position = icfg_position(rest);
            default: ;
          endcase
          return $sformatf("%s %s", file_of(group), bit_name(group, index, position));
        end else if (rest == width) begin
          position = 0;
          parity = 1'b1;
          if (is_config(group)) begin
            return $sformatf("%s %s parity", file_of(group), config_name(group, index));
          end
          name = register_of(group, index).name();
          return $sformatf("%s %s parity", file_of(group), name.substr(3, name.len() - 1).tolower());
        end
        rest -= width + 1;
      end
    end
    $fatal(1, "tb_reg_upset: bit %0d of %0d does not exist", n, bits());
    return "";
  endfunction

  // Flip bit n in place and name it
  function automatic string flip(int unsigned n);
    group_e group;
    int unsigned index;
    int unsigned position;
    bit parity;
    string name;
    name = locate(n, group, index, position, parity);
    flipped_group = group;
    flipped_index = index;
    if (parity) flip_parity(group, index);
    else flip_data(group, index, position);
    return name;
  endfunction

  // Bit whose name is given (as the upset lines print it), or bits() when there is none
  function automatic int unsigned find(input string wanted);
    group_e group;
    int unsigned index;
    int unsigned position;
    bit parity;
    for (int unsigned n = 0; n < bits(); n++) begin
      if (locate(n, group, index, position, parity) == wanted) return n;
    end
    return bits();
  endfunction

endmodule
