// Packet decode at the queue head: pair extraction, pair legality and merge of both instructions.
`include "hii_assert.svh"

module hii_decode
  import hii_pkg::*;
  import hii_decode_pkg::*;
(
    input  iq_window_t window_i,
    input  logic       user_i,       // speculative mode
    output packet_t    pkt_o,        // valid once the window holds every byte it needs
    output logic       btb_taken_o,  // BTB mark on the last byte of the packet
    output logic       btb_wrong_o   // BTB mark where no predicted branch ends
);

  localparam int unsigned SlotBytes = MaxPacketBytes;

  // ---------------------------------------------------------------------------
  // WINDOW
  // ---------------------------------------------------------------------------
  logic [WindowBytes-1:0] byte_valid;
  logic [WindowBytes-1:0] byte_error;
  logic [WindowBytes-1:0] byte_mark;
  logic [WindowBytes-1:0][7:0] byte_data;

  for (genvar index = 0; index < WindowBytes; index++) begin : gen_byte
    assign byte_valid[index] = window_i.bytes[index].valid;
    assign byte_error[index] = window_i.bytes[index].err != FetchOk;
    assign byte_mark[index]  = window_i.bytes[index].btb_taken;
    assign byte_data[index]  = window_i.bytes[index].data;
  end

  // ---------------------------------------------------------------------------
  // INSTRUCTION BOUNDARIES
  // ---------------------------------------------------------------------------
  logic [2:0] len1;
  logic [2:0] len2;
  logic [3:0] pair_len;
  logic pairable1;  // the first instruction looks at the P bit of the next
  logic next_valid;  // byte after the first instruction, whose P bit decides the pair
  logic next_error;
  logic pair;
  logic [SlotBytes-1:0][7:0] code1;
  logic [SlotBytes-1:0][7:0] code2;

  assign len1  = insn_length(byte_data[0]);
  assign code1 = byte_data[SlotBytes-1:0];

  // Second instruction starts at byte len1 (1 to 6)
  always_comb begin
    code2 = '0;
    for (int index = 0; index < SlotBytes; index++) begin
      for (int shift = 1; shift <= SlotBytes; shift++) begin
        if (32'(len1) == shift && index + shift < WindowBytes) begin
          code2[index] = byte_data[index+shift];
        end
      end
    end
  end

  assign next_valid = byte_valid[len1];
  assign next_error = byte_error[len1];
  assign len2 = insn_length(code2[0]);
  assign pair_len = 4'(len1) + 4'(len2);
  assign pair = pairable1 && next_valid && !next_error && code2[0][7];

  // ---------------------------------------------------------------------------
  // INSTRUCTION DECODERS
  // ---------------------------------------------------------------------------
  packet_t op1;
  packet_t op2;
  hii_decode_pkg::insn_info_t info1;
  hii_decode_pkg::insn_info_t info2;

  hii_decode_insn u_insn1 (
      .code_i(code1),
      .op_o  (op1),
      .info_o(info1)
  );

  hii_decode_insn u_insn2 (
      .code_i(code2),
      .op_o  (op2),
      .info_o(info2)
  );

  // A first instruction with P set is an illegal packet of its own and never looks further
  assign pairable1 = info1.pairable && !byte_data[0][7];

  // Flow fields of the second instruction are never used, since a flow second is illegal
  logic unused_info;
  assign unused_info = ^{info1.second_ok, info2.pairable, info2.target_kind, info2.target_offset,
                         info2.branch};

  // ---------------------------------------------------------------------------
  // BYTES NEEDED AND FETCH FAULTS
  // ---------------------------------------------------------------------------
  logic [WindowBytes-1:0] in_first;  // bytes of the first instruction
  logic [WindowBytes-1:0] in_second;  // bytes of the second instruction
  logic [WindowBytes-1:0] in_next;  // P byte looked at by a pairable first instruction
  logic [WindowBytes-1:0] fault_hit;
  logic fetch_fault;
  logic fault_in_second;
  fetch_err_e fetch_err;
  logic [1:0] fault_word;  // word of the lowest byte in error, counted from the word of pc
  logic [2:0] pair_last;
  logic bytes_present;

  always_comb begin
    for (int index = 0; index < WindowBytes; index++) begin
      in_first[index]  = index < 32'(len1);
      in_next[index]   = pairable1 && index == 32'(len1);
      in_second[index] = pair && index > 32'(len1) && index < 32'(pair_len);
    end
  end

  assign fault_hit   = byte_valid & byte_error & (in_first | in_next | in_second);
  assign fetch_fault = fault_hit != '0;

  // Lowest byte in error
  always_comb begin
    fetch_err = FetchOk;
    fault_in_second = 1'b0;
    fault_word = '0;
    for (int index = WindowBytes - 1; index >= 0; index--) begin
      if (fault_hit[index]) begin
        fetch_err = window_i.bytes[index].err;
        fault_in_second = in_second[index];
        fault_word = 2'((4'(window_i.pc[1:0]) + 4'(index)) >> 2);
      end
    end
  end

  assign pair_last = pair_len > 4'(WindowBytes) ? 3'(WindowBytes - 1) : 3'(pair_len - 4'd1);

  always_comb begin
    if (!pairable1) begin
      bytes_present = byte_valid[len1-3'd1];
    end else if (!next_valid) begin
      bytes_present = 1'b0;
    end else if (!pair) begin
      bytes_present = 1'b1;
    end else begin
      bytes_present = byte_valid[pair_last];
    end
  end

  // ---------------------------------------------------------------------------
  // PAIR LEGALITY
  // ---------------------------------------------------------------------------
  logic pair_units_over;
  logic pair_ports_over;
  logic pair_dst_conflict;
  logic pair_illegal;
  logic illegal;
  logic privileged;

  assign pair_units_over = 3'(info1.mac_lanes) + 3'(info2.mac_lanes) > 3'd2
      || (info1.alu && info2.alu) || (info1.shift && info2.shift) || (info1.au && info2.au)
      || (info1.ad && info2.ad);

  // A bit operation and a memory move take their word from port C, so two of them cannot pair
  assign pair_ports_over = 3'(info1.reads) + 3'(info2.reads) > 3'd2 || (info1.coef && info2.coef)
      || 3'(info1.writes) + 3'(info2.writes) > 3'd2 || (info1.port_c && info2.port_c);

  assign pair_dst_conflict = (info1.dst & info2.dst) != '0 || (info1.flags & info2.flags) != '0;

  assign pair_illegal = pair_len > 4'(MaxPacketBytes) || !info2.second_ok || info2.illegal
      || pair_units_over || pair_ports_over || pair_dst_conflict;

  assign illegal = byte_data[0][7] || info1.illegal || (pair && pair_illegal);
  assign privileged = user_i && (info1.privileged || (pair && info2.privileged));

  // ---------------------------------------------------------------------------
  // PORT ASSIGNMENT
  // ---------------------------------------------------------------------------
  // The first instruction reads on C and writes on E. The second moves to D and F behind it,
  // except that a bit operation or memory move keeps C and moves the first one's read to D.
  // The second store always goes to F, which is written after E when both hit one word.
  function automatic packet_t read_to_port_d(packet_t op);
    packet_t moved;
    moved = op;
    moved.rd_d = op.rd_c;
    moved.rd_c = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (op.mac[lane].x_sel == SrcMemC) moved.mac[lane].x_sel = SrcMemD;
      if (op.mov[lane].src_sel == SrcMemC) moved.mov[lane].src_sel = SrcMemD;
    end
    if (op.alu.src_sel == SrcMemC) moved.alu.src_sel = SrcMemD;
    return moved;
  endfunction

  function automatic packet_t write_to_port_f(packet_t op);
    packet_t moved;
    moved = op;
    moved.wr_f = op.wr_e;
    moved.st_f = op.st_e;
    moved.wr_e = '0;
    moved.st_e = '0;
    moved.wr_e_is_rd_c = 1'b0;
    return moved;
  endfunction

  packet_t first;
  packet_t second;
  packet_t merged;
  logic first_to_d;
  logic second_to_d;
  logic [3:0] len;

  assign first_to_d  = pair && info2.port_c && info1.reads != '0;
  assign second_to_d = info1.reads == 2'd1 && !info2.port_c;

  always_comb begin
    first  = first_to_d ? read_to_port_d(op1) : op1;

    second = '0;
    if (pair) begin
      second = second_to_d ? read_to_port_d(op2) : op2;
      if (info1.writes != '0) second = write_to_port_f(second);

      // MAC lane 1 and move slot 1
      if (info1.mac_lanes != '0) begin
        second.mac[1] = second.mac[0];
        second.mac[0] = '0;
      end
      second.mov[1] = second.mov[0];
      second.mov[0] = '0;

      // pointer reads follow the first instruction's
      unique case (info1.ptr_reads)
        2'd0: ;
        2'd1: begin
          second.ptr_rd[2] = second.ptr_rd[1];
          second.ptr_rd[1] = second.ptr_rd[0];
          second.ptr_rd[0] = '0;
        end
        default: begin
          second.ptr_rd[2] = second.ptr_rd[0];
          second.ptr_rd[1] = '0;
          second.ptr_rd[0] = '0;
        end
      endcase
    end

    // Units are exclusive in a legal pair, so unused fields are zero and OR merges
    merged = first | second;
  end

  // ---------------------------------------------------------------------------
  // PACKET
  // ---------------------------------------------------------------------------
  fault_e fault;
  pc_t target_sum;
  pc_t target;
  logic btb_taken;
  logic branch_backward;

  // A fetch fault in the first instruction or its P byte ends the packet there, since the
  // bytes behind it may not be present yet.
  logic pair_kept;

  assign pair_kept = pair && !(fetch_fault && !fault_in_second);

  always_comb begin
    if (fault_hit[0]) begin
      len = 4'd1;
    end else if (pair_kept) begin
      len = pair_len;
    end else begin
      len = 4'(len1);
    end
  end

  always_comb begin
    if (fetch_fault) begin
      unique case (fetch_err)
        FetchEcc: fault = FaultEcc;
        FetchBus: fault = FaultFetchBus;
        FetchMpu: fault = FaultMpuFetch;
        FetchParity: fault = FaultParity;
        default: fault = FaultFetchAccess;
      endcase
    end else if (illegal) begin
      fault = FaultIllegal;
    end else if (privileged) begin
      fault = FaultPrivilege;
    end else begin
      fault = FaultNone;
    end
  end

  assign target_sum = window_i.pc
      + (info1.target_kind == TargetBlock ? info1.target_offset + pc_t'(len) : info1.target_offset);
  assign target = info1.target_kind == TargetAbs ? info1.target_offset : target_sum;
  assign branch_backward = info1.target_offset[PcWidth-1];

  assign btb_taken = len <= 4'(WindowBytes) && byte_mark[3'(len-4'd1)];

  // A faulting packet keeps its decoded registers and flow fields, so that the fault, the
  // deepest path of the stage, feeds only the valid bits used from AD on. Its interlocks are
  // then merely conservative, and its D-stage flow effects are undone by the flush at W.
  always_comb begin
    pkt_o = merged;
    pkt_o.flow.target = info1.target_kind == TargetNone ? '0 : target;
    unique case (merged.flow.kind)
      FlowB, FlowCall, FlowRet, FlowReti: pkt_o.flow.pred_taken = 1'b1;
      FlowBcc, FlowCcall: pkt_o.flow.pred_taken = branch_backward || btb_taken;
      default: pkt_o.flow.pred_taken = 1'b0;
    endcase

    if (fault != FaultNone) begin
      pkt_o.rd_b.valid = 1'b0;
      pkt_o.rd_c.valid = 1'b0;
      pkt_o.rd_d.valid = 1'b0;
      pkt_o.wr_e.valid = 1'b0;
      pkt_o.wr_f.valid = 1'b0;
      pkt_o.wr_e_is_rd_c = 1'b0;
      pkt_o.adop.valid = 1'b0;
      pkt_o.mac[0].valid = 1'b0;
      pkt_o.mac[1].valid = 1'b0;
      pkt_o.alu.valid = 1'b0;
      pkt_o.shift.valid = 1'b0;
      pkt_o.au.valid = 1'b0;
      pkt_o.mov[0].valid = 1'b0;
      pkt_o.mov[1].valid = 1'b0;
      pkt_o.bitop.valid = 1'b0;
      pkt_o.st_e.sel = StNone;
      pkt_o.st_f.sel = StNone;
    end

    pkt_o.valid = byte_valid[0] && (bytes_present || fetch_fault);
    pkt_o.pc = window_i.pc;
    pkt_o.len = len;
    pkt_o.user = user_i;
    pkt_o.fault = fault;
    pkt_o.fetch_ecc = fetch_fault && fetch_err == FetchEcc;
    pkt_o.ecc_word = fault_word;
    pkt_o.paired = pair_kept;
  end

  // ---------------------------------------------------------------------------
  // BTB MARKS
  // ---------------------------------------------------------------------------
  logic [WindowBytes-1:0] mark_inside;  // bytes a mark cannot end
  logic mark_last_first;

  always_comb begin
    for (int index = 0; index < WindowBytes; index++) begin
      mark_inside[index] = index < 32'(len1) - 1 || (pairable1 && index == 32'(len1) - 1)
          || (pair && index >= 32'(len1) && index < 32'(pair_len));
    end
  end

  assign mark_last_first = byte_valid[len1-3'd1] && byte_mark[len1-3'd1] && !pairable1
      && !info1.branch;

  assign btb_taken_o = pkt_o.valid && btb_taken;
  assign btb_wrong_o = (byte_valid & byte_mark & mark_inside) != '0 || mark_last_first;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  logic [WindowBytes-2:0] window_gap;  // a valid byte behind an invalid or marked one

  for (genvar index = 0; index < WindowBytes - 1; index++) begin : gen_gap
    assign window_gap[index] = byte_valid[index+1] && (!byte_valid[index] || byte_mark[index]);
  end

  logic legal_packet;
  logic [2:0] pair_ptr_reads;
  logic packet_quiet;  // no memory access or register write from AD on

  assign legal_packet = pkt_o.valid && pkt_o.fault == FaultNone;
  assign pair_ptr_reads = 3'(info1.ptr_reads) + 3'(info2.ptr_reads);
  assign packet_quiet = !pkt_o.rd_b.valid && !pkt_o.rd_c.valid && !pkt_o.rd_d.valid
      && !pkt_o.wr_e.valid && !pkt_o.wr_f.valid && !pkt_o.adop.valid && !pkt_o.au.valid
      && !pkt_o.mov[0].valid && !pkt_o.mov[1].valid;

  `HII_ASSERT_COMB(WindowContiguous_A, window_gap == '0)
  `HII_ASSERT_COMB(LegalPacketFits_A, !legal_packet || pkt_o.len <= 4'(MaxPacketBytes))
  `HII_ASSERT_COMB(LegalPairPointerReads_A,
                   !legal_packet || !pair || pair_ptr_reads <= 3'(PtrReads))
  `HII_ASSERT_COMB(FaultHasNoEffect_A, pkt_o.fault == FaultNone || packet_quiet)

endmodule
