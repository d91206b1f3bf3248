// Proof harness of the repeat counters: the whole flow unit runs a small symbolic program.
module formal_repeat
  import hii_pkg::*;
  import hii_core_pkg::*;
#(
    parameter int unsigned SLOTS = 8,  // packets of the program, two bytes each from address 0
    parameter bit COVER = 1'b0,
    parameter int unsigned COUNT_WIDTH = 2
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    // program: kind (0 plain, 1 rpt, 2 rptb), count and slot of the body's last packet
    input logic [SLOTS-1:0][            1:0] prog_kind_i,
    input logic [SLOTS-1:0][COUNT_WIDTH-1:0] prog_count_i,
    input logic [SLOTS-1:0][            2:0] prog_last_i,
    // queue head valid, the queue holds the body of a loop, and D hold
    input logic                              fetch_valid_i,
    input logic                              body_held_i,
    input logic                              d_hold_i
);

  localparam int unsigned PacketBytes = 2;
  localparam logic [1:0] KindRpt = 2'd1;
  localparam logic [1:0] KindRptb = 2'd2;

  // ---------------------------------------------------------------------------
  // FLOW UNIT
  // ---------------------------------------------------------------------------
  iq_window_t window;
  packet_t dec_pkt;
  stage_vec_t hold;
  logic d_dispatch;
  packet_t d_pkt;
  side_t d_side;
  logic [3:0] consume;
  redirect_t redirect;
  loop_level_t [1:0] loop;
  logic loop_back;  // the queue restarts at a held loop start

  // verilator lint_off UNUSEDSIGNAL
  logic user, d_valid, d_entry, d_alt_block, loop_load, r_mispredict, w_commit, w_flush;
  logic vbr_par_bad, preempt, wait_take, idle;
  reg_use_t d_regs;
  logic [1:0] alt_release;
  alt_fill_t alt_fill;
  btb_update_t btb_update;
  packet_t r_pkt;
  side_t r_side;
  reg_write_t [9:0] w_pfu;
  flow_state_t com_state;
  flow_par_t com_par_bad;
  pc_t vbr;
  irq_answer_t irq_answer;
  kept_level_t wait_level;
  // verilator lint_on UNUSEDSIGNAL

  assign hold = stage_vec_t'(d_hold_i) << StD;

  hii_pfu u_pfu (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fetch_en_i     (1'b1),
      .boot_addr_i    ('0),
      .window_i       (window),
      .dec_pkt_i      (dec_pkt),
      .dec_btb_taken_i(1'b0),
      .dec_btb_wrong_i(1'b0),
      .user_o         (user),
      .d_valid_o      (d_valid),
      .d_entry_o      (d_entry),
      .d_regs_o       (d_regs),
      .d_alt_block_o  (d_alt_block),
      .alt_free_i     (2'b11),
      .alt_left_i     ('0),
      .alt_older_i    (1'b0),
      .itcm_ext_i     (1'b0),
      .alt_release_o  (alt_release),
      .hold_i         (hold),
      .d_dispatch_o   (d_dispatch),
      .d_pkt_o        (d_pkt),
      .d_side_o       (d_side),
      .consume_o      (consume),
      .redirect_o     (redirect),
      .alt_fill_o     (alt_fill),
      .btb_update_o   (btb_update),
      .loop_o         (loop),
      .loop_load_o    (loop_load),
      .loop_back_i    (loop_back),
      .pkt_i          ('0),
      .side_i         ('0),
      .acc_r_i        ('0),
      .t_r_i          ('0),
      .st0_r_i        ('0),
      .r_par_bad_i    ('0),
      .r_mispredict_o (r_mispredict),
      .r_pkt_o        (r_pkt),
      .r_side_o       (r_side),
      .w_fault_i      (FaultNone),
      .w_watch_i      (1'b0),
      .dbg_write_i    (1'b0),
      .w_commit_o     (w_commit),
      .w_flush_o      (w_flush),
      .w_ext_i        ('0),
      .w_pfu_o        (w_pfu),
      .com_state_o    (com_state),
      .com_par_bad_o  (com_par_bad),
      .vbr_o          (vbr),
      .vbr_par_bad_o  (vbr_par_bad),
      .irq_offer_i    ('0),
      .irq_wake_i     (1'b0),
      .irq_answer_o   (irq_answer),
      .ac1_keep_i     (1'b0),
      .preempt_o      (preempt),
      .wait_ready_i   (1'b0),
      .wait_pc_i      ('0),
      .wait_take_o    (wait_take),
      .wait_level_o   (wait_level),
      .idle_o         (idle)
  );

  // ---------------------------------------------------------------------------
  // QUEUE AND DECODE
  // ---------------------------------------------------------------------------
  // The head follows redirects and consumed bytes at once, and the decoder
  // reads the program slot at the head. The queue is empty until the first
  // redirect, which starts fetch from the boot address. Where it holds the
  // body, the queue loops back as hii_iq does: at the last packet of a level
  // that loops back, level 1 first, the head restarts at the level's start
  // when the packet is consumed.
  pc_t head_pc_q;
  logic fetching_q;
  logic [1:0] head_kind;
  logic [COUNT_WIDTH-1:0] head_count;
  pc_t head_last;
  logic [1:0] level_back;
  pc_t back_start;

  for (genvar level = 0; level < 2; level++) begin : gen_back
    assign level_back[level] = loop[level].active && head_pc_q == loop[level].last &&
        loop[level].count != '0;
  end

  assign loop_back  = body_held_i && |level_back;
  assign back_start = level_back[1] ? loop[1].start : loop[0].start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_pc_q  <= '0;
      fetching_q <= 1'b0;
    end else if (redirect.valid) begin
      head_pc_q  <= redirect.target;
      fetching_q <= 1'b1;
    end else if (loop_back && consume != '0) begin
      head_pc_q <= back_start;
    end else begin
      head_pc_q <= head_pc_q + pc_t'(consume);
    end
  end

  repeat_program #(
      .SLOTS       (SLOTS),
      .PACKET_BYTES(PacketBytes),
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
    window = '0;
    window.pc = head_pc_q;
    for (int unsigned index = 0; index < WindowBytes; index++) begin
      window.bytes[index].valid = fetch_valid_i && fetching_q;
    end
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

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  logic ref_repeat;
  logic [1:0] ref_active;

  repeat_reference #(
      .PACKET_BYTES(PacketBytes),
      .COVER       (COVER),
      .COUNT_WIDTH (COUNT_WIDTH)
  ) u_reference (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dispatch_i     (d_dispatch),
      .pc_i           (head_pc_q),
      .kind_i         (head_kind),
      .count_i        (head_count),
      .last_i         (head_last),
      .fault_i        (d_pkt.fault),
      .next_pc_i      (d_side.next_pc),
      .repeat_i       (consume == '0),
      .rpt_active_i   (d_side.state.rpt_active),
      .rptc_i         (d_side.state.rptc),
      .level_i        (loop),
      .rpt_now_i      (u_pfu.spec.rpt_active),
      .rptc_now_i     (u_pfu.spec.rptc),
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
  logic started_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always @(posedge clk_i) begin
    // reset in the first cycle only
    assume (rst_ni == started_q);
    // an rptb with both levels active is illegal
    if (d_dispatch && !ref_repeat && head_kind == KindRptb) begin
      assume (!(&ref_active));
    end
    if (COVER) begin
      cover (d_dispatch && loop_back && consume != '0);
    end
  end
`endif

endmodule
