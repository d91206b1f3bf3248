// Proof harness of the repeat counters on the D-stage packet logic, with the speculative state
// held as hii_pfu holds it between dispatches.
module formal_dispatch
  import hii_pkg::*;
  import hii_core_pkg::*;
#(
    parameter int unsigned SLOTS       = 8,
    parameter int unsigned COUNT_WIDTH = 2,
    parameter bit          COVER       = 1'b0,
    parameter bit          INDUCTIVE   = 1'b0   // properly nested bodies and the invariants below
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic [SLOTS-1:0][            1:0] prog_kind_i,
    input logic [SLOTS-1:0][COUNT_WIDTH-1:0] prog_count_i,
    input logic [SLOTS-1:0][            2:0] prog_last_i,
    input logic                              dispatch_i     // D dispatches the packet at the head
);

  localparam int unsigned PacketBytes = 2;
  localparam int unsigned PassWidth = COUNT_WIDTH + 1;
  localparam logic [1:0] KindPlain = 2'd0;
  localparam logic [1:0] KindRpt = 2'd1;
  localparam logic [1:0] KindRptb = 2'd2;

  // ---------------------------------------------------------------------------
  // D STAGE
  // ---------------------------------------------------------------------------
  // The head address and the speculative state follow each dispatch, and
  // hold still otherwise.
  pc_t head_pc_q;
  flow_state_t spec_q;
  logic [1:0] head_kind;
  logic [COUNT_WIDTH-1:0] head_count;
  pc_t head_last;
  packet_t dec_pkt;
  logic valid;
  packet_t pkt;
  side_t side;
  logic repeat_again;

  // verilator lint_off UNUSEDSIGNAL
  redirect_t redirect;
  logic loop_load;
  logic npc_loop;
  // verilator lint_on UNUSEDSIGNAL

  repeat_program #(
      .SLOTS       (SLOTS),
      .PACKET_BYTES(PacketBytes),
      .NESTED      (INDUCTIVE),
      .COUNT_WIDTH (COUNT_WIDTH)
  ) u_program (
      .clk_i       (clk_i),
      .prog_kind_i (prog_kind_i),
      .prog_count_i(prog_count_i),
      .prog_last_i (prog_last_i),
      .pc_i        (head_pc_q),
      .kind_o      (head_kind),
      .count_o     (head_count),
      .last_o      (head_last)
  );

  always_comb begin
    dec_pkt = '0;
    dec_pkt.valid = 1'b1;
    dec_pkt.pc = head_pc_q;
    dec_pkt.len = 4'(PacketBytes);
    dec_pkt.flow.count = word_t'(head_count);
    if (head_kind == KindRpt) begin
      dec_pkt.flow.kind = FlowRpt;
    end else if (head_kind == KindRptb) begin
      dec_pkt.flow.kind   = FlowRptb;
      dec_pkt.flow.target = head_last;
    end
  end

  hii_pfu_dispatch u_dispatch (
      .pc_i           (head_pc_q),
      .dec_pkt_i      (dec_pkt),
      .dec_btb_taken_i(1'b0),
      .spec_i         (spec_q),
      .vbr_i          ('0),
      .entry_i        (1'b0),
      .entry_req_i    ('0),
      .window_ready_i (dispatch_i),
      .alt_tag_i      (1'b0),
      .bcc_next_i     (1'b0),
      .valid_o        (valid),
      .pkt_o          (pkt),
      .side_o         (side),
      .repeat_o       (repeat_again),
      .redirect_o     (redirect),
      .loop_load_o    (loop_load),
      .npc_loop_o     (npc_loop)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_pc_q <= '0;
      spec_q    <= '0;
    end else if (valid) begin
      head_pc_q <= side.next_pc;
      spec_q    <= side.state;
    end
  end

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  loop_level_t [1:0] level;
  logic ref_repeat;
  logic [1:0] ref_active;

  for (genvar index = 0; index < 2; index++) begin : gen_level
    assign level[index] = '{
            active: spec_q.level[index].active,
            start: spec_q.level[index].rsa,
            last: spec_q.level[index].rea,
            count: spec_q.level[index].brc
        };
  end

  repeat_reference #(
      .PACKET_BYTES(PacketBytes),
      .COVER       (COVER),
      .COUNT_WIDTH (COUNT_WIDTH)
  ) u_reference (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dispatch_i     (valid),
      .pc_i           (head_pc_q),
      .kind_i         (head_kind),
      .count_i        (head_count),
      .last_i         (head_last),
      .fault_i        (pkt.fault),
      .next_pc_i      (side.next_pc),
      .repeat_i       (repeat_again),
      .rpt_active_i   (side.state.rpt_active),
      .rptc_i         (side.state.rptc),
      .level_i        (level),
      .rpt_now_i      (spec_q.rpt_active),
      .rptc_now_i     (spec_q.rptc),
      .entry_i        (1'b0),
      .ret_i          (1'b0),
      .free_next_i    (1'b0),
      .frame_cfct_i   ('0),
      .restore_i      (1'b0),
      .restore_state_i('0),
      .repeat_o       (ref_repeat),
      .level_active_o (ref_active),
      .state_o        ()
  );

  // ---------------------------------------------------------------------------
  // ASSUMPTIONS
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  function automatic logic [1:0] kind_at(input pc_t pc);
    return pc < pc_t'(PacketBytes * SLOTS) ? prog_kind_i[pc[1+:$clog2(SLOTS)]] : KindPlain;
  endfunction

  function automatic logic [COUNT_WIDTH-1:0] count_at(input pc_t pc);
    return prog_count_i[pc[1+:$clog2(SLOTS)]];
  endfunction

  function automatic pc_t last_at(input pc_t pc);
    return pc_t'(PacketBytes) * pc_t'(prog_last_i[pc[1+:$clog2(SLOTS)]]);
  endfunction

  logic started_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always @(posedge clk_i) begin
    // reset in the first cycle only
    assume (rst_ni == started_q);
    // an rptb with both levels active is illegal
    if (valid && !ref_repeat && head_kind == KindRptb) begin
      assume (!(&ref_active));
    end

    // INVARIANTS
    // What the repeat state holds follows from the program and the head, so
    // that induction does not start from a state no program reaches.
    if (INDUCTIVE && rst_ni && started_q) begin
      assert (head_pc_q[0] == 1'b0 && u_reference.rpt_pc_q[0] == 1'b0);
      assert (u_reference.ref_level_q[0].start[0] == 1'b0 && u_reference.ref_level_q[1].start[0] == 1'b0);
      if (u_reference.rpt_watch_q) begin
        assert (u_reference.rpt_pc_q >= pc_t'(PacketBytes) && kind_at(
            u_reference.rpt_pc_q - pc_t'(PacketBytes)
        ) == KindRpt && u_reference.rpt_total_q == 9'(count_at(
            u_reference.rpt_pc_q - pc_t'(PacketBytes)
        )) + 9'd1);
        assert (u_reference.ref_rpt_q == (head_pc_q == u_reference.rpt_pc_q));
      end else begin
        assert (!u_reference.ref_rpt_q);
      end
      for (int unsigned index = 0; index < 2; index++) begin
        if (u_reference.ref_level_q[index].active) begin
          assert (u_reference.ref_level_q[index].start >= pc_t'(PacketBytes) && kind_at(
              u_reference.ref_level_q[index].start - pc_t'(PacketBytes)
          ) == KindRptb);
          assert (u_reference.ref_level_q[index].last == last_at(
              u_reference.ref_level_q[index].start - pc_t'(PacketBytes)
          ));
          assert (u_reference.total_q[index] == PassWidth'(count_at(
              u_reference.ref_level_q[index].start - pc_t'(PacketBytes)
          )) + PassWidth'(1));
          assert (head_pc_q >= u_reference.ref_level_q[index].start &&
                  head_pc_q <= u_reference.ref_level_q[index].last);
          // the first packet is next exactly when a pass has not counted yet
          assert ((32'(u_reference.passes_q[index]) + 32'(u_reference.ref_level_q[index].count) +
                   1 == 32'(u_reference.total_q[index])) ==
                  (head_pc_q == u_reference.ref_level_q[index].start));
        end
      end
      if (u_reference.ref_level_q[1].active) begin
        assert (u_reference.ref_level_q[0].active &&
                u_reference.ref_level_q[0].start < u_reference.ref_level_q[1].start &&
                u_reference.ref_level_q[1].last <= u_reference.ref_level_q[0].last);
      end
    end
  end
`endif

endmodule
