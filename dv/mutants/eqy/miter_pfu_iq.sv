module miter_pfu_iq
  import hii_pkg::*;
  import hii_core_pkg::*;
#(
    localparam int unsigned Entries = 16,
    localparam int unsigned WordAddrWidth = PcWidth - 2
) (
    input logic clk_i,
    input logic rst_ni,

    // flow unit
    input logic                       fetch_en_i,
    input pc_t                        boot_addr_i,
    input packet_t                    dec_pkt_i,
    input logic                       dec_btb_taken_i,
    input logic                       dec_btb_wrong_i,
    input logic       [          1:0] alt_free_i,
    input logic       [          3:0] alt_left_i,
    input logic                       alt_older_i,
    input logic                       itcm_ext_i,
    input stage_vec_t                 hold_i,
    input packet_t    [NumStages-1:1] pkt_i,
    input side_t      [NumStages-1:1] side_i,
    input acc_t       [          3:0] acc_r_i,
    input word_t      [          3:0] t_r_i,
    input word_t                      st0_r_i,
    input reg_mask_t                  r_par_bad_i,
    input fault_e                     w_fault_i,
    input logic                       w_watch_i,
    input logic                       dbg_write_i,
    input reg_write_t [          6:0] w_ext_i,
    input irq_offer_t                 irq_offer_i,
    input logic                       irq_wake_i,
    input logic                       ac1_keep_i,
    input logic                       wait_ready_i,
    input pc_t                        wait_pc_i,

    // queue
    input logic                                     fill_valid_i,
    input logic       [    WordAddrWidth-1:0]       fill_word_i,
    input logic       [                 31:0]       fill_data_i,
    input fetch_err_e                               fill_err_i,
    input logic                                     fill_user_i,
    input logic       [                  1:0]       fill_first_i,
    input logic                                     fill_taken_i,
    input logic       [                  1:0]       fill_taken_offset_i,
    input logic       [                  2:0]       alt_valid_i,
    input logic       [                  2:0][31:0] alt_data_i,
    input fetch_err_e [                  2:0]       alt_err_i,
    input logic       [                  2:0]       alt_taken_i,
    input logic       [                  2:0][ 1:0] alt_taken_offset_i,
    input logic                                     alt_whole_i,
    input logic       [$clog2(Entries+1)-1:0]       in_flight_i
);

  // ---------------------------------------------------------------------------
  // FLOW UNIT
  // ---------------------------------------------------------------------------
  // The loop levels, redirects and consumes of both queues come from one flow
  // unit, which reads the window of the unmutated queue as in hii_core.
  iq_window_t [1:0] window;
  logic [1:0] loop_back;
  logic [1:0] redirect_hit;
  logic [1:0][$clog2(Entries+1)-1:0] free;
  logic [3:0] consume;
  redirect_t redirect;
  loop_level_t [1:0] loop;

  // verilator lint_off UNUSEDSIGNAL
  logic user, d_valid, d_entry, d_alt_block, d_dispatch, loop_load, r_mispredict;
  logic w_commit, w_flush, vbr_par_bad, preempt, wait_take, idle;
  reg_use_t d_regs;
  logic [1:0] alt_release;
  packet_t d_pkt;
  packet_t r_pkt;
  side_t d_side;
  side_t r_side;
  alt_fill_t alt_fill;
  btb_update_t btb_update;
  reg_write_t [9:0] w_pfu;
  flow_state_t com_state;
  flow_par_t com_par_bad;
  pc_t vbr;
  irq_answer_t irq_answer;
  kept_level_t wait_level;
  // verilator lint_on UNUSEDSIGNAL

  hii_pfu u_pfu (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fetch_en_i     (fetch_en_i),
      .boot_addr_i    (boot_addr_i),
      .window_i       (window[0]),
      .dec_pkt_i      (dec_pkt_i),
      .dec_btb_taken_i(dec_btb_taken_i),
      .dec_btb_wrong_i(dec_btb_wrong_i),
      .user_o         (user),
      .d_valid_o      (d_valid),
      .d_entry_o      (d_entry),
      .d_regs_o       (d_regs),
      .d_alt_block_o  (d_alt_block),
      .alt_free_i     (alt_free_i),
      .alt_left_i     (alt_left_i),
      .alt_older_i    (alt_older_i),
      .itcm_ext_i     (itcm_ext_i),
      .alt_release_o  (alt_release),
      .hold_i         (hold_i),
      .d_dispatch_o   (d_dispatch),
      .d_pkt_o        (d_pkt),
      .d_side_o       (d_side),
      .consume_o      (consume),
      .redirect_o     (redirect),
      .alt_fill_o     (alt_fill),
      .btb_update_o   (btb_update),
      .loop_o         (loop),
      .loop_load_o    (loop_load),
      .loop_back_i    (loop_back[0]),
      .pkt_i          (pkt_i),
      .side_i         (side_i),
      .acc_r_i        (acc_r_i),
      .t_r_i          (t_r_i),
      .st0_r_i        (st0_r_i),
      .r_par_bad_i    (r_par_bad_i),
      .r_mispredict_o (r_mispredict),
      .r_pkt_o        (r_pkt),
      .r_side_o       (r_side),
      .w_fault_i      (w_fault_i),
      .w_watch_i      (w_watch_i),
      .dbg_write_i    (dbg_write_i),
      .w_commit_o     (w_commit),
      .w_flush_o      (w_flush),
      .w_ext_i        (w_ext_i),
      .w_pfu_o        (w_pfu),
      .com_state_o    (com_state),
      .com_par_bad_o  (com_par_bad),
      .vbr_o          (vbr),
      .vbr_par_bad_o  (vbr_par_bad),
      .irq_offer_i    (irq_offer_i),
      .irq_wake_i     (irq_wake_i),
      .irq_answer_o   (irq_answer),
      .ac1_keep_i     (ac1_keep_i),
      .preempt_o      (preempt),
      .wait_ready_i   (wait_ready_i),
      .wait_pc_i      (wait_pc_i),
      .wait_take_o    (wait_take),
      .wait_level_o   (wait_level),
      .idle_o         (idle)
  );

  // ---------------------------------------------------------------------------
  // QUEUES
  // ---------------------------------------------------------------------------
  hii_iq #(
      .Entries(Entries)
  ) gold (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .fill_valid_i       (fill_valid_i),
      .fill_word_i        (fill_word_i),
      .fill_data_i        (fill_data_i),
      .fill_err_i         (fill_err_i),
      .fill_user_i        (fill_user_i),
      .fill_first_i       (fill_first_i),
      .fill_taken_i       (fill_taken_i),
      .fill_taken_offset_i(fill_taken_offset_i),
      .alt_valid_i        (alt_valid_i),
      .alt_data_i         (alt_data_i),
      .alt_err_i          (alt_err_i),
      .alt_taken_i        (alt_taken_i),
      .alt_taken_offset_i (alt_taken_offset_i),
      .redirect_i         (redirect),
      .alt_whole_i        (alt_whole_i),
      .redirect_hit_o     (redirect_hit[0]),
      .loop_i             (loop),
      .loop_back_o        (loop_back[0]),
      .window_o           (window[0]),
      .consume_i          (consume != '0),
      .consume_len_i      (consume),
      .in_flight_i        (in_flight_i),
      .free_o             (free[0])
  );

  hii_iq #(
      .Entries(Entries)
  ) mutant (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .fill_valid_i       (fill_valid_i),
      .fill_word_i        (fill_word_i),
      .fill_data_i        (fill_data_i),
      .fill_err_i         (fill_err_i),
      .fill_user_i        (fill_user_i),
      .fill_first_i       (fill_first_i),
      .fill_taken_i       (fill_taken_i),
      .fill_taken_offset_i(fill_taken_offset_i),
      .alt_valid_i        (alt_valid_i),
      .alt_data_i         (alt_data_i),
      .alt_err_i          (alt_err_i),
      .alt_taken_i        (alt_taken_i),
      .alt_taken_offset_i (alt_taken_offset_i),
      .redirect_i         (redirect),
      .alt_whole_i        (alt_whole_i),
      .redirect_hit_o     (redirect_hit[1]),
      .loop_i             (loop),
      .loop_back_o        (loop_back[1]),
      .window_o           (window[1]),
      .consume_i          (consume != '0),
      .consume_len_i      (consume),
      .in_flight_i        (in_flight_i),
      .free_o             (free[1])
  );

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  logic started_q;
  logic settled_q;

  initial started_q = 1'b0;
  initial settled_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    settled_q <= started_q;
  end

  // The queue words are not reset. Both copies stand for one array, so they
  // start with the same contents.
  always @(posedge clk_i) begin
    // reset in the first cycle only
    assume (rst_ni == started_q);
    if (!started_q) begin
      for (int i = 0; i < Entries; i++) begin
        assume (gold.entry_q[i] == mutant.entry_q[i]);
      end
    end
  end

  // The copies differ only in retain_q in the first cycle after reset, when
  // the flow unit holds both loop levels inactive. Both copies then compute
  // the same retain_d, and every register agrees from the next cycle on.
  // The register asserts make the equality inductive.
  always @(posedge clk_i) begin
    // OUTPUTS
    assert (window[0] == window[1]);
    assert (loop_back[0] == loop_back[1]);
    assert (redirect_hit[0] == redirect_hit[1]);
    assert (free[0] == free[1]);

    // LEVELS IN THE FIRST CYCLE
    if (started_q && !settled_q) begin
      assert (!loop[0].active && !loop[1].active);
    end

    // REGISTERS
    for (int i = 0; i < Entries; i++) begin
      assert (gold.entry_q[i] == mutant.entry_q[i]);
    end
    assert (gold.wr_q == mutant.wr_q);
    assert (gold.rd_q == mutant.rd_q);
    assert (gold.base_q == mutant.base_q);
    assert (gold.offset_q == mutant.offset_q);
    assert (gold.pc_q == mutant.pc_q);
    assert (gold.pending_q == mutant.pending_q);
    assert (gold.overrun_q == mutant.overrun_q);
    assert (gold.retain_level_q == mutant.retain_level_q);
    assert (gold.retain_start_q == mutant.retain_start_q);
    assert (gold.head_q == mutant.head_q);
    assert (gold.mark_q == mutant.mark_q);
    assert (gold.mark_ptr_q[0] == mutant.mark_ptr_q[0]);
    assert (gold.mark_ptr_q[1] == mutant.mark_ptr_q[1]);
    assert (gold.mark_start_q[0] == mutant.mark_start_q[0]);
    assert (gold.mark_start_q[1] == mutant.mark_start_q[1]);
    assert (gold.branch_q == mutant.branch_q);
    assert (gold.branch_ptr_q == mutant.branch_ptr_q);
    assert (gold.branch_start_q == mutant.branch_start_q);
    assert (gold.branch_pc_q == mutant.branch_pc_q);
    assert (gold.jump_q == mutant.jump_q);
    assert (gold.jump_pc_q == mutant.jump_pc_q);
    assert (gold.branch_predict_q == mutant.branch_predict_q);
    assert (gold.jump_predict_q == mutant.jump_predict_q);
    assert (gold.hist_q == mutant.hist_q);
    if (settled_q) begin
      assert (gold.retain_q == mutant.retain_q);
    end
  end

endmodule

config miter_pfu_iq_mutant; design work.miter_pfu_iq;
    default liblist work; instance miter_pfu_iq.mutant liblist mutant; endconfig
