// Hiiumaa-DSP core: fetch, decode and the seven execution stages.
`include "hii_assert.svh"

module hii_core
  import hii_pkg::*;
  import hii_core_pkg::*;
#(
    parameter int unsigned ITCM_WORDS = 8192,
    parameter int unsigned DTCM_WORDS = 32768,
    parameter int unsigned DTCM_BANKS = 16,
    parameter bit          CLUSTER    = 1'b0    // cluster build: shared DTCM and cluster registers
) (
    input logic clk_i,
    input logic rst_ni,
    input logic fetch_en_i,
    input pc_t boot_addr_i,
    // ITCM fetch port
    output ifetch_req_t itcm_req_o,
    input logic itcm_gnt_i,
    input ifetch_rsp_t itcm_rsp_i,
    input logic itcm_ext_i,  // a slave or debug access to the ITCM is present
    // instruction cache port
    output ifetch_req_t icache_req_o,
    output logic icache_user_o,
    output logic icache_inval_o,  // isync: invalidate every line
    input logic icache_gnt_i,
    input ifetch_rsp_t icache_rsp_i,
    output logic icache_cancel_o,  // drop every cache word in flight
    input logic icache_wait_i,  // the oldest cache word waits for its refill
    // DTCM core side
    output dm_read_t dm_rd_b_o,
    output dm_read_t dm_rd_c_o,
    output dm_read_t dm_rd_d_o,
    output logic dm_ac1_valid_o,
    output logic dm_ac1_advance_o,
    output logic dm_ac2_advance_o,
    output logic dm_r_advance_o,
    output logic dm_flush_o,
    input logic dm_ac1_hold_i,
    input dm_rdata_t dm_rdata_b_i,
    input dm_rdata_t dm_rdata_c_i,
    input dm_rdata_t dm_rdata_d_i,
    output dm_write_t dm_wr_e_o,
    output dm_write_t dm_wr_f_o,
    output dm_banks_t dm_banks_o,  // registered banks of AC1 and W, cluster build only
    input logic dm_w_hold_i,
    input logic dm_w_force_i,  // a starved DMA or debug request takes the banks
    // registers of the other units
    output mmr_req_t mmr_req_o,
    input mmr_rsp_t mmr_rsp_i,
    output logic mmr_commit_o,  // the packet of the last register read commits
    output logic mmr_cancel_o,  // that packet is flushed or faults
    // external data unit
    output xld_req_t xld_req_o,
    input xld_rsp_t xld_rsp_i,
    output logic xld_keep_o,  // the packet waiting in R is flushed
    output kept_level_t xld_keep_level_o,
    output xld_commit_t xld_commit_o,
    output xst_pair_t xst_req_o,  // posted at W, port E first
    input xst_free_t xst_free_i,
    input logic xmem_idle_i,  // nothing buffered or awaiting a response
    input mpu_cfg_t mpu_cfg_i,
    input logic [MpuRegions-1:0] mpu_region_bad_i,
    input logic xpage_bad_i,  // XPAGE has bad parity
    // interrupts and sleep
    input irq_offer_t irq_offer_i,
    output irq_answer_t irq_answer_o,
    input logic irq_wake_i,
    output logic core_idle_o,  // asleep with nothing outstanding
    // debug run control
    input run_req_t run_req_i,
    output run_rsp_t run_rsp_o,
    input reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,
    input bp_set_t bp_i,
    input wp_set_t wp_i,
    input logic halt_on_reset_i,
    output logic halted_o,
    output logic d_hold_o,  // a packet waits in D
    // register parity events
    output err_event_t err_event_o,
    output ifetch_req_t itcm_fault_o,  // ITCM word of a packet that faults at W on its code
    input logic itcm_fault_ack_i,  // the ITCM's event for that word is in the error unit
    output trace_t trace_o
);

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  // Helpers look at a few fields of whole memops and read data.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic in_mmr(input daddr_t addr);
    return addr >= MmrBase && addr <= MmrLast;
  endfunction

  function automatic logic in_ext(input daddr_t addr);
    return addr >= ExtDataBase;
  endfunction

  function automatic logic in_dtcm(input daddr_t addr);
    return 32'(addr) < DTCM_WORDS;
  endfunction

  // Banks of a store as the data memory maps them, the second one for a pair only
  localparam int unsigned DtcmAddrWidth = $clog2(DTCM_WORDS);
  localparam int unsigned DtcmBankWidth = $clog2(DTCM_BANKS);
  localparam int unsigned DtcmRowWidth = DtcmAddrWidth - DtcmBankWidth;

  function automatic logic [1:0][DtcmBankWidth-1:0] store_banks(input memop_t op);
    logic [DtcmAddrWidth-1:0] addr;
    addr = op.addr[DtcmAddrWidth-1:0];
    store_banks[0] = {addr[DtcmAddrWidth-1:DtcmRowWidth+1], addr[0] && !op.wide};
    store_banks[1] = {addr[DtcmAddrWidth-1:DtcmRowWidth+1], 1'b1};
  endfunction

  function automatic logic stores_meet(input memop_t first, input memop_t second);
    logic [1:0][DtcmBankWidth-1:0] first_banks;
    logic [1:0][DtcmBankWidth-1:0] second_banks;
    logic [1:0] first_used;
    logic [1:0] second_used;
    first_banks  = store_banks(first);
    second_banks = store_banks(second);
    first_used   = {first.wide, 1'b1};
    second_used  = {second.wide, 1'b1};
    stores_meet  = 1'b0;
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        if (first_used[i] && second_used[j] && first_banks[i] == second_banks[j]) begin
          stores_meet = 1'b1;
        end
      end
    end
    stores_meet &= first.valid && second.valid && in_dtcm(first.addr) && in_dtcm(second.addr);
  endfunction

  // Store into the core window at ssp or vbr
  function automatic logic guarded_store(input memop_t op);
    return op.valid && op.addr >= MmrCoreBase && op.addr < MmrCoreBase + 16'h0080 &&
           (op.addr[6:1] == RegSsp || op.addr[6:1] == RegVbr);
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // STAGE REGISTERS
  // ---------------------------------------------------------------------------
  packet_t [NumStages-1:1] pkt_q;
  side_t [NumStages-1:1] side_q;
  packet_t [NumStages-1:1] pkt_in;  // what each stage takes when it advances
  side_t [NumStages-1:1] side_in;

  stage_vec_t hold;
  stage_vec_t flush;
  logic wait_flush;  // an entry flushes a packet waiting for the external data unit

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_q  <= '0;
      side_q <= '0;
    end else begin
      for (int unsigned stage = 1; stage < NumStages; stage++) begin
        if (hold[stage]) begin
          if (flush[stage]) begin
            pkt_q[stage].valid <= 1'b0;
          end
        end else if (hold[stage-1] || flush[stage-1]) begin
          pkt_q[stage].valid <= 1'b0;
        end else begin
          pkt_q[stage]  <= pkt_in[stage];
          side_q[stage] <= side_in[stage];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FETCH AND QUEUE
  // ---------------------------------------------------------------------------
  redirect_t         redirect;
  alt_fill_t         alt_fill;
  logic        [1:0] alt_free;
  logic        [1:0] alt_release;
  loop_level_t [1:0] loop;
  logic              loop_load;
  logic              loop_back;
  btb_update_t       btb_update;
  iq_window_t        window;
  logic        [3:0] consume;
  logic              fetch_alt;
  logic        [1:0] alt_done;
  logic        [3:0] alt_left;  // words each fill has still to request
  logic              alt_older;
  pc_t               mpu_addr;
  logic              mpu_user;
  logic              mpu_fetch_ok;
  logic              mpu_fetch_parity;

  hii_fetch #(
      .ItcmBytes (4 * ITCM_WORDS),
      .BtbEntries(16)
  ) u_fetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .itcm_req_o        (itcm_req_o),
      .itcm_gnt_i        (itcm_gnt_i),
      .itcm_rsp_i        (itcm_rsp_i),
      .icache_req_o      (icache_req_o),
      .icache_user_o     (icache_user_o),
      .icache_gnt_i      (icache_gnt_i),
      .icache_rsp_i      (icache_rsp_i),
      .icache_cancel_o   (icache_cancel_o),
      .icache_wait_i     (icache_wait_i),
      .fetch_alt_o       (fetch_alt),
      .itcm_ext_i        (itcm_ext_i),
      .mpu_addr_o        (mpu_addr),
      .mpu_user_o        (mpu_user),
      .mpu_fetch_ok_i    (mpu_fetch_ok),
      .mpu_fetch_parity_i(mpu_fetch_parity),
      .redirect_i        (redirect),
      .alt_fill_i        (alt_fill),
      .alt_free_o        (alt_free),
      .alt_done_o        (alt_done),
      .alt_left_o        (alt_left),
      .alt_older_o       (alt_older),
      .alt_release_i     (alt_release),
      .loop_i            (loop),
      .loop_load_i       (loop_load),
      .loop_back_o       (loop_back),
      .btb_update_i      (btb_update),
      .window_o          (window),
      .consume_i         (consume != '0),
      .consume_len_i     (consume)
  );

  // ---------------------------------------------------------------------------
  // D
  // ---------------------------------------------------------------------------
  packet_t dec_pkt;
  logic    dec_btb_taken;
  logic    dec_btb_wrong;
  logic    user;

  hii_decode u_decode (
      .window_i   (window),
      .user_i     (user),
      .pkt_o      (dec_pkt),
      .btb_taken_o(dec_btb_taken),
      .btb_wrong_o(dec_btb_wrong)
  );

  logic              d_valid;
  logic              d_entry;
  reg_use_t          d_regs;
  logic              d_alt_block;
  logic              d_dispatch;
  packet_t           d_pkt;
  side_t             d_side;
  logic              r_mispredict;
  packet_t           r_pkt_out;
  side_t             r_side_out;
  fault_e            w_fault;
  logic              w_commit;
  logic              w_flush;
  ext_writes_t       w_ext;
  reg_write_t  [9:0] w_pfu;
  flow_state_t       com_state;
  flow_par_t         com_par_bad;
  pc_t               vbr;
  logic              vbr_par_bad;
  acc_t        [3:0] acc_r;
  word_t       [3:0] t_r;
  word_t             st0_r;
  reg_mask_t         r_par_bad;
  logic              preempt;
  logic              ac1_keep;
  logic              wait_ready;
  pc_t               wait_pc;
  logic              entry_wait_flush;
  kept_level_t       entry_wait_level;
  logic              pfu_idle;

  // debug run control
  logic              run_stop;  // D keeps its program packet
  logic              run_skip;  // the next program packet passes its breakpoint and watchpoints
  logic              run_reg_access;
  reg_idx_e          run_reg_index;
  logic              w_watch;  // W drops a watched packet and restarts at it
  logic              ac1_watch;
  irq_offer_t        run_irq_offer;
  reg_write_t        dbg_write;
  acc_t              dbg_value;
  logic              dbg_exists;

  hii_pfu u_pfu (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fetch_en_i     (fetch_en_i),
      .boot_addr_i    (boot_addr_i),
      .window_i       (window),
      .dec_pkt_i      (dec_pkt),
      .dec_btb_taken_i(dec_btb_taken),
      .dec_btb_wrong_i(dec_btb_wrong),
      .user_o         (user),
      .d_valid_o      (d_valid),
      .d_entry_o      (d_entry),
      .d_regs_o       (d_regs),
      .d_alt_block_o  (d_alt_block),
      .alt_free_i     (alt_free),
      .alt_left_i     (alt_left),
      .alt_older_i    (alt_older),
      .itcm_ext_i     (itcm_ext_i),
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
      .pkt_i          (pkt_q),
      .side_i         (side_q),
      .acc_r_i        (acc_r),
      .t_r_i          (t_r),
      .st0_r_i        (st0_r),
      .r_par_bad_i    (r_par_bad),
      .r_mispredict_o (r_mispredict),
      .r_pkt_o        (r_pkt_out),
      .r_side_o       (r_side_out),
      .w_fault_i      (w_fault),
      .w_watch_i      (w_watch),
      .dbg_write_i    (dbg_write.valid),
      .w_commit_o     (w_commit),
      .w_flush_o      (w_flush),
      .w_ext_i        (w_ext),
      .w_pfu_o        (w_pfu),
      .com_state_o    (com_state),
      .com_par_bad_o  (com_par_bad),
      .vbr_o          (vbr),
      .vbr_par_bad_o  (vbr_par_bad),
      .irq_offer_i    (run_irq_offer),
      .irq_wake_i     (irq_wake_i),
      .irq_answer_o   (irq_answer_o),
      .ac1_keep_i     (ac1_keep),
      .preempt_o      (preempt),
      .wait_ready_i   (wait_ready),
      .wait_pc_i      (wait_pc),
      .wait_take_o    (entry_wait_flush),
      .wait_level_o   (entry_wait_level),
      .idle_o         (pfu_idle)
  );

  always_comb begin
    pkt_in[StAd] = d_pkt;
    pkt_in[StAd].valid = d_dispatch;
    side_in[StAd] = d_side;
    side_in[StAd].nowatch = run_skip;
    // Decode gives slot 10 only for a fetch word denied for MPU parity
    side_in[StAd].cfg_parity = !d_entry && dec_pkt.fault == FaultParity &&
        d_pkt.fault == FaultParity;
  end

  // ---------------------------------------------------------------------------
  // AD
  // ---------------------------------------------------------------------------
  localparam int unsigned ReplayStages = 5;  // W, X, R, AC2, AC1

  packet_t                                    ad_pkt;
  logic                                       ad_mmr;
  logic                                       ad_advance;
  word_t                                      t0;
  word_t                                      t1;
  logic      [             1:0]               t_par_bad;
  reg_idx_e                                   ad_par_reg;
  logic                                       ad_frame_bad;
  w_writes_t                                  w_writes;
  ad_write_t [ReplayStages-1:0][AdWrites-1:0] replay;
  reg_idx_e                                   agu_rd_idx;
  acc_t                                       agu_rd_val;
  logic                                       agu_rd_par_bad;

  assign ad_advance = pkt_q[StAd].valid && !hold[StAd] && !flush[StAd];

  // An interrupt take also keeps AC2 and a reading AC1, which a mispredict flushes.
  // The sp step of a ccall not yet resolved in R is left out, as it is in AD.
  always_comb begin
    replay[0] = pkt_q[StW].valid ? pkt_q[StW].ad_wr : '0;
    replay[1] = pkt_q[StX].valid ? pkt_q[StX].ad_wr : '0;
    replay[2] = pkt_q[StR].valid ? r_pkt_out.ad_wr : '0;
    replay[3] = pkt_q[StAc2].valid && !flush[StAc2] && pkt_q[StAc2].flow.kind != FlowCcall ?
        pkt_q[StAc2].ad_wr : '0;
    replay[4] = pkt_q[StAc1].valid && !flush[StAc1] && pkt_q[StAc1].flow.kind != FlowCcall ?
        pkt_q[StAc1].ad_wr : '0;
  end

  hii_agu #(
      .DTCM_WORDS   (DTCM_WORDS),
      .REPLAY_STAGES(ReplayStages)
  ) u_agu (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ad_pkt_i    (pkt_q[StAd]),
      .ad_advance_i(ad_advance),
      .ad_pkt_o    (ad_pkt),
      .ad_mmr_o    (ad_mmr),
      .par_reg_o   (ad_par_reg),
      .frame_bad_o (ad_frame_bad),
      .t0_i        (t0),
      .t1_i        (t1),
      .t_par_bad_i (t_par_bad),
      .st1_i       (side_q[StAd].state.st1),
      .w_writes_i  (w_writes),
      .w_commit_i  (w_commit || dbg_write.valid),
      .flush_i     (w_flush || wait_flush),
      .mispredict_i(r_mispredict || preempt),
      .replay_i    (replay),
      .rd_idx_i    (agu_rd_idx),
      .rd_val_o    (agu_rd_val),
      .rd_par_bad_o(agu_rd_par_bad)
  );

  always_comb begin
    pkt_in[StAc1] = ad_pkt;
    side_in[StAc1] = side_q[StAd];
    side_in[StAc1].mmr = ad_mmr;
    if (pkt_q[StAd].fault == FaultNone && ad_pkt.fault == FaultParity) begin
      side_in[StAc1].par_reg = ad_par_reg;
    end
    if (ad_pkt.fault == FaultNone) begin
      // an entry frame must lie wholly in the DTCM, or the entry falls back to slot 14
      if (side_q[StAd].entry inside {EntryFault, EntryIrq} && !(in_dtcm(
              ad_pkt.wr_e.addr
          ) && in_dtcm(
              ad_pkt.wr_f.addr | 16'h0001
          ))) begin
        pkt_in[StAc1].fault = FaultDataAccess;
      end else if (ad_frame_bad) begin
        side_in[StAc1].frame_fault = FaultDataAccess;
      end else if (ad_pkt.user && (guarded_store(ad_pkt.wr_e) || guarded_store(ad_pkt.wr_f))) begin
        if (pkt_q[StAd].flow.kind == FlowCcall) begin
          side_in[StAc1].frame_fault = FaultPrivilege;
        end else begin
          pkt_in[StAc1].fault = FaultPrivilege;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AC1 AND AC2
  // ---------------------------------------------------------------------------
  logic            ac1_read_ok;
  logic            ac1_parity_fault;
  reg_idx_e        ac1_parity_reg;
  logic            x_parity_fault;
  reg_idx_e        x_parity_reg;
  logic            ac1_live;
  logic            ac1_window_go;
  logic            ac1_window_hold;  // window reads of the AC1 packet are left after this one
  logic            ac1_window_started;
  logic     [31:0] mmr_rdata_b;
  logic     [31:0] mmr_rdata_c;
  logic     [31:0] mmr_rdata_d;
  logic            mmr_error;
  logic            mmr_tail;
  logic            ac1_mpu_read_ok;
  logic            ac1_mpu_write_ok;
  logic            ac1_mpu_ok;
  logic            ac1_mpu_read_parity;
  logic            ac1_mpu_write_parity;

  // The DTCM reads of a packet that the MPU denies still go out, so that the MPU stays off
  // the bank request path, and their data is dropped. Register-window reads wait for it.
  hii_mpu_check u_mpu_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (mpu_cfg_i),
      .region_bad_i  (mpu_region_bad_i),
      .fetch_addr_i  (mpu_addr),
      .fetch_user_i  (mpu_user),
      .fetch_ok_o    (mpu_fetch_ok),
      .fetch_parity_o(mpu_fetch_parity),
      .pkt_i         (pkt_q[StAc1]),
      .read_ok_o     (ac1_mpu_read_ok),
      .write_ok_o    (ac1_mpu_write_ok),
      .read_parity_o (ac1_mpu_read_parity),
      .write_parity_o(ac1_mpu_write_parity),
      .ok_o          (ac1_mpu_ok)
  );

  // A cluster-register access waits in AC1 for the posted external stores, as an external load
  // does in R, so that a semaphore release or a doorbell cannot overtake them. It makes no
  // DTCM read meanwhile, so an interrupt take can still flush it.
  logic     ac1_cluster_wait;
  logic     cluster_write_held;  // a cluster-register store waits for the write responses
  mmr_req_t regs_mmr_req;

  if (CLUSTER) begin : gen_cluster_wait
    logic     w_cluster_ext;
    logic     hold_write;
    mmr_req_t held_req_q;

    // verilator lint_off UNUSEDSIGNAL
    function automatic logic cluster_op(input memop_t op);
      return op.valid && op.addr[DataAddrWidth-1:4] == MmrClusterBase[DataAddrWidth-1:4];
    endfunction

    function automatic logic ext_op(input memop_t op);
      return op.valid && in_ext(op.addr);
    endfunction
    // verilator lint_on UNUSEDSIGNAL

    always_comb begin
      memop_t [4:0] ops;
      logic         cluster_access;
      ops = {
        pkt_q[StAc1].rd_b,
        pkt_q[StAc1].rd_c,
        pkt_q[StAc1].rd_d,
        pkt_q[StAc1].wr_e,
        pkt_q[StAc1].wr_f
      };
      cluster_access = 1'b0;
      for (int unsigned op = 0; op < 5; op++) begin
        cluster_access |= cluster_op(ops[op]);
      end
      ac1_cluster_wait = pkt_q[StAc1].valid && (cluster_access && !xmem_idle_i ||
                                                cluster_write_held);
    end

    // A packet that stores to the cluster registers and to the external window posts its own
    // external store at commit, so its register store is kept and made once the write buffer
    // is empty. Every packet waits in AC1 until then, which keeps the register bus free for it
    // and orders the younger accesses after it.
    always_comb begin
      memop_t [1:0] stores;
      stores = {pkt_q[StW].wr_e, pkt_q[StW].wr_f};
      w_cluster_ext = (cluster_op(stores[0]) || cluster_op(stores[1])) &&
          (ext_op(stores[0]) || ext_op(stores[1]));
    end
    assign hold_write = regs_mmr_req.valid && regs_mmr_req.write && w_cluster_ext;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cluster_write_held <= 1'b0;
      end else begin
        cluster_write_held <= hold_write || cluster_write_held && !xmem_idle_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (hold_write) begin
        held_req_q <= regs_mmr_req;
      end
    end

    always_comb begin
      mmr_req_o = regs_mmr_req;
      if (cluster_write_held) begin
        mmr_req_o = xmem_idle_i ? held_req_q : '0;
      end else if (w_cluster_ext) begin
        mmr_req_o = '0;
      end
    end

    `HII_ASSERT(HeldAfterStore_A, hold_write |=> cluster_write_held && !xmem_idle_i, clk_i, rst_ni)
    `HII_ASSERT(HeldAlone_A, cluster_write_held |-> !regs_mmr_req.valid, clk_i, rst_ni)
  end else begin : gen_no_cluster_wait
    assign ac1_cluster_wait   = 1'b0;
    assign cluster_write_held = 1'b0;
    assign mmr_req_o          = regs_mmr_req;
  end

  assign ac1_live = pkt_q[StAc1].valid && pkt_q[StAc1].fault == FaultNone && ac1_read_ok &&
      !ac1_cluster_wait && !ac1_window_hold;

  // Window reads before the last one are made while the packet's DTCM reads wait
  assign ac1_window_go = pkt_q[StAc1].valid && pkt_q[StAc1].fault == FaultNone && ac1_read_ok &&
      !ac1_cluster_wait && ac1_mpu_ok && !dm_ac1_hold_i && !flush[StAc1];

  // verilator lint_off UNUSEDSIGNAL
  function automatic dm_read_t dtcm_read(input memop_t op, input logic live);
    dm_read_t read;
    read.valid = live && op.valid && in_dtcm(op.addr);
    read.addr  = op.addr;
    read.wide  = op.wide;
    return read;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // An interrupt take flushes AC1 like a mispredict. The data memory can drop a read that
  // AC1 has started only together with the reads of AC2 and R, so the take keeps such a
  // packet while an older packet in AC2 or R reads the DTCM, and otherwise flushes the
  // memory's read stages in the next cycle. That flush comes from a flop, to keep the take
  // off the data memory's paths, and meanwhile the stage, empty after the take, still shows
  // the dropped request unchanged and asks for nothing. A packet that has made a register-window
  // read is kept too, and it reads the DTCM only with its last window read.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic reads_dtcm(input packet_t pkt);
    return pkt.valid && (dtcm_read(pkt.rd_b, 1'b1).valid || dtcm_read(pkt.rd_c, 1'b1).valid ||
                         dtcm_read(pkt.rd_d, 1'b1).valid);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic dm_drop_q;  // the read that the take flushed from AC1 is dropped now

  assign dm_rd_b_o = dtcm_read(pkt_q[StAc1].rd_b, ac1_live || dm_drop_q);
  assign dm_rd_c_o = dtcm_read(pkt_q[StAc1].rd_c, ac1_live || dm_drop_q);
  assign dm_rd_d_o = dtcm_read(pkt_q[StAc1].rd_d, ac1_live || dm_drop_q);

  logic ac1_dtcm;
  logic ac1_started;
  logic ac1_started_q;
  logic dm_reads_ahead;  // AC2 or R has DTCM reads under way

  assign ac1_dtcm = reads_dtcm(pkt_q[StAc1]);
  assign ac1_started = ac1_dtcm && (ac1_live || ac1_started_q);
  assign dm_reads_ahead = reads_dtcm(pkt_q[StAc2]) || reads_dtcm(pkt_q[StR]);
  assign ac1_keep = ac1_started && dm_reads_ahead || ac1_window_started;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ac1_started_q <= 1'b0;
      dm_drop_q <= 1'b0;
    end else begin
      ac1_started_q <= ac1_started && hold[StAc1] && !flush[StAc1];
      dm_drop_q <= preempt && ac1_started && !ac1_keep;
    end
  end

  // An empty stage does not hold, so each advance names a packet that moves on
  assign dm_ac1_valid_o = ac1_live;
  assign dm_ac1_advance_o = pkt_q[StAc1].valid && !hold[StAc1] && !flush[StAc1];
  assign dm_ac2_advance_o = pkt_q[StAc2].valid && !hold[StAc2] && !flush[StAc2];
  assign dm_r_advance_o = !hold[StR] && !flush[StR];
  assign dm_flush_o = w_flush || r_mispredict || wait_flush || dm_drop_q;

  always_comb begin
    pkt_in[StAc2]  = pkt_q[StAc1];
    side_in[StAc2] = side_q[StAc1];
    if (pkt_q[StAc1].fault == FaultNone) begin
      if (ac1_mpu_read_parity || ac1_mpu_write_parity && pkt_q[StAc1].flow.kind != FlowCcall) begin
        pkt_in[StAc2].fault = FaultParity;
        side_in[StAc2].cfg_parity = 1'b1;
      end else if (!ac1_mpu_read_ok) begin
        pkt_in[StAc2].fault = FaultMpuRead;
      end else if (!ac1_mpu_write_ok && pkt_q[StAc1].flow.kind == FlowCcall) begin
        side_in[StAc2].mpu_deny   = 1'b1;
        side_in[StAc2].cfg_parity = ac1_mpu_write_parity;
      end else if (!ac1_mpu_write_ok) begin
        pkt_in[StAc2].fault = FaultMpuWrite;
      end else if (ac1_parity_fault) begin
        pkt_in[StAc2].fault = FaultParity;
        side_in[StAc2].par_reg = ac1_parity_reg;
      end
    end
    side_in[StAc2].watch = ac1_watch;
    side_in[StAc2].mmr_data_b = mmr_rdata_b;
    side_in[StAc2].mmr_data_c = mmr_rdata_c;
    side_in[StAc2].mmr_data_d = mmr_rdata_d;
    side_in[StAc2].mmr_error = mmr_error;
    pkt_in[StR] = pkt_q[StAc2];
    side_in[StR] = side_q[StAc2];
  end

  // ---------------------------------------------------------------------------
  // R
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [31:0] operand(input memop_t op, input dm_rdata_t rdata,
                                          input logic [31:0] window_data,
                                          input logic [31:0] ext_data);
    if (in_ext(op.addr)) begin
      return ext_data;
    end
    return in_mmr(op.addr) ? window_data : rdata.data;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic uncorrectable(input memop_t op, input dm_rdata_t rdata);
    return op.valid && in_dtcm(op.addr) && (op.wide ? |rdata.uncorr : rdata.uncorr[0]);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic r_uncorrectable;

  assign r_uncorrectable = uncorrectable(
      r_pkt_out.rd_b, dm_rdata_b_i
  ) || uncorrectable(
      r_pkt_out.rd_c, dm_rdata_c_i
  ) || uncorrectable(
      r_pkt_out.rd_d, dm_rdata_d_i
  );

  // Frame fault of a ccall, chosen ahead of the condition. Slots 12 and 3 were found in AD and
  // outrank the MPU.
  fault_e r_frame_fault;

  always_comb begin
    r_frame_fault = side_q[StR].frame_fault;
    if (r_frame_fault == FaultNone && side_q[StR].mpu_deny) begin
      r_frame_fault = side_q[StR].cfg_parity ? FaultParity : FaultMpuWrite;
    end
  end

  // external load answers
  logic      r_ext_wait;
  xld_data_t r_ext_data;
  logic      r_ext_abort;
  logic      r_ext_err;
  logic      r_ext_parity;

  always_comb begin
    packet_t pkt;
    pkt = r_pkt_out;
    side_in[StX] = r_side_out;
    side_in[StX].opnd_b = operand(pkt.rd_b, dm_rdata_b_i, side_q[StR].mmr_data_b, r_ext_data[0]);
    side_in[StX].opnd_c = operand(pkt.rd_c, dm_rdata_c_i, side_q[StR].mmr_data_c, r_ext_data[1]);
    side_in[StX].opnd_d = operand(pkt.rd_d, dm_rdata_d_i, side_q[StR].mmr_data_d, r_ext_data[2]);
    // A ccall pushes its frame only when taken, so a frame fault is taken only then
    if (pkt.fault == FaultNone && r_frame_fault != FaultNone &&
        (pkt.wr_e.valid || pkt.wr_f.valid)) begin
      pkt.fault = r_frame_fault;
    end else if (pkt.fault == FaultNone && (r_uncorrectable || r_ext_abort)) begin
      pkt.fault = FaultEcc;
    end else if (pkt.fault == FaultNone && r_ext_err) begin
      pkt.fault = r_ext_parity ? FaultParity : FaultLoadBus;
      side_in[StX].cfg_parity = r_ext_parity;
    end
    // A ccall that is not taken drops its frame's MPU parity denial and watchpoint match
    side_in[StX].cfg_parity = side_in[StX].cfg_parity && pkt.fault == FaultParity;
    if (pkt.flow.kind == FlowCcall && !pkt.wr_e.valid && !pkt.wr_f.valid) begin
      side_in[StX].watch = 1'b0;
    end
    pkt_in[StX] = pkt;
  end

  // ---------------------------------------------------------------------------
  // X
  // ---------------------------------------------------------------------------
  logic                      x_advance;
  acc_t       [         1:0] ext_src;
  acc_t                      st_ext_e;
  acc_t                      st_ext_f;
  word_t      [PtrReads-1:0] ptr_val;
  reg_write_t [         5:0] du_writes;
  logic       [        31:0] st_data_e;
  logic       [        31:0] st_data_f;
  logic                      parity_fault;
  reg_idx_e                  parity_reg;
  reg_idx_e                  du_rd_idx;
  acc_t                      du_rd_val;
  logic                      du_rd_par_bad;

  assign x_advance = pkt_q[StX].valid && !hold[StX] && !flush[StX];

  for (genvar index = 0; index < PtrReads; index++) begin : gen_ptr_val
    assign ptr_val[index] = pkt_q[StX].ptr_rd[index].value;
  end

  hii_du u_du (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .x_pkt_i         (pkt_q[StX]),
      .x_advance_i     (x_advance),
      .opnd_b_i        (side_q[StX].opnd_b),
      .opnd_c_i        (side_q[StX].opnd_c),
      .opnd_d_i        (side_q[StX].opnd_d),
      .st1_i           (side_q[StX].state.st1),
      .ext_src_i       (ext_src),
      .st_ext_e_i      (st_ext_e),
      .st_ext_f_i      (st_ext_f),
      .frame_i         (side_q[StX].frame),
      .ptr_val_i       (ptr_val),
      .w_writes_o      (du_writes),
      .w_st_data_e_o   (st_data_e),
      .w_st_data_f_o   (st_data_f),
      .w_parity_fault_o(parity_fault),
      .w_parity_reg_o  (parity_reg),
      .w_commit_i      (w_commit || dbg_write.valid),
      .w_results_i     (w_commit),
      .w_window_i      (w_writes[WSlotWindow+:2]),
      .flush_i         (w_flush || wait_flush),
      .acc_r_o         (acc_r),
      .t_r_o           (t_r),
      .st0_r_o         (st0_r),
      .r_par_bad_o     (r_par_bad),
      .t0_o            (t0),
      .t1_o            (t1),
      .t_par_bad_o     (t_par_bad),
      .rd_idx_i        (du_rd_idx),
      .rd_val_o        (du_rd_val),
      .rd_par_bad_o    (du_rd_par_bad)
  );

  always_comb begin
    pkt_in[StW]  = pkt_q[StX];
    side_in[StW] = side_q[StX];
    if (pkt_q[StX].fault == FaultNone && x_parity_fault) begin
      pkt_in[StW].fault = FaultParity;
      side_in[StW].par_reg = x_parity_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // W
  // ---------------------------------------------------------------------------
  logic w_leave;
  logic w_store;

  // Two stores of one packet on one bank take W two cycles, E first. The banks are compared
  // on the X packet, so that the W hold starts from a flop rather than from the arbiter.
  logic x_split;
  logic w_split_q;
  logic w_split;
  logic w_force_hold;  // W stores wait for a starved DMA or debug request
  logic w_space_wait;  // W waits for write-buffer space

  assign x_split = stores_meet(pkt_q[StX].wr_e, pkt_q[StX].wr_f);

  // A window store cannot take its AXI address from a bad XPAGE
  logic w_xpage_fault;

  assign w_xpage_fault = xpage_bad_i && pkt_q[StW].valid && (pkt_q[StW].wr_e.valid && in_ext(
      pkt_q[StW].wr_e.addr
  ) || pkt_q[StW].wr_f.valid && in_ext(
      pkt_q[StW].wr_f.addr
  ));
  assign w_split = w_split_q && w_store;
  assign w_force_hold = dm_w_force_i && (dm_wr_e_o.valid || dm_wr_f_o.valid);

  // In the cluster build the shared DTCM also holds W for the other core's requests, so the
  // core takes its hold from there and keeps no split flop of its own.
  logic w_hold;

  if (CLUSTER) begin : gen_shared_w_hold
    logic unused_split;

    assign w_split_q = 1'b0;
    assign w_hold = dm_w_hold_i;
    assign unused_split = ^{w_split, w_force_hold, x_split};
  end else begin : gen_own_w_hold
    // A split waiting for write-buffer space takes its two cycles after the wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        w_split_q <= 1'b0;
      end else begin
        w_split_q <= x_advance && x_split ||
            w_split_q && (w_space_wait || w_force_hold) && !flush[StW];
      end
    end

    assign w_hold = w_split || w_force_hold;
  end

  assign w_leave = pkt_q[StW].valid && !hold[StW];
  assign w_store = pkt_q[StW].valid && w_fault == FaultNone && pkt_q[StW].flow.kind != FlowTrap &&
      !w_space_wait && !side_q[StW].watch;
  assign w_fault = pkt_q[StW].fault != FaultNone ? pkt_q[StW].fault :
                   parity_fault || w_xpage_fault ? FaultParity : FaultNone;

  hii_core_regs #(
      .DTCM_WORDS(DTCM_WORDS)
  ) u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .agu_rd_idx_o(agu_rd_idx),
      .agu_rd_val_i(agu_rd_val),
      .agu_rd_par_bad_i(agu_rd_par_bad),
      .du_rd_idx_o(du_rd_idx),
      .du_rd_val_i(du_rd_val),
      .du_rd_par_bad_i(du_rd_par_bad),
      .com_state_i(com_state),
      .com_par_bad_i(com_par_bad),
      .x_parity_fault_o(x_parity_fault),
      .x_parity_reg_o(x_parity_reg),
      .ac1_parity_fault_o(ac1_parity_fault),
      .ac1_parity_reg_o(ac1_parity_reg),
      .vbr_i(vbr),
      .vbr_par_bad_i(vbr_par_bad),
      .x_pkt_i(pkt_q[StX]),
      .ext_src_o(ext_src),
      .st_ext_e_o(st_ext_e),
      .st_ext_f_o(st_ext_f),
      .ac1_pkt_i(pkt_q[StAc1]),
      .ac1_go_i(ac1_window_go),
      .ac1_advance_i(dm_ac1_advance_o && pkt_q[StAc1].valid && pkt_q[StAc1].fault == FaultNone &&
                     ac1_mpu_ok),
      .ac1_leave_i(pkt_q[StAc1].valid && (!hold[StAc1] || flush[StAc1])),
      .ac1_hold_o(ac1_window_hold),
      .ac1_started_o(ac1_window_started),
      .mmr_rdata_b_o(mmr_rdata_b),
      .mmr_rdata_c_o(mmr_rdata_c),
      .mmr_rdata_d_o(mmr_rdata_d),
      .mmr_error_o(mmr_error),
      .mmr_req_o(regs_mmr_req),
      .mmr_rsp_i(mmr_rsp_i),
      .mmr_tail_o(mmr_tail),
      .r_pkt_i(pkt_q[StR]),
      .w_pkt_i(pkt_q[StW]),
      .w_side_i(side_q[StW]),
      .w_leave_i(w_leave && !w_watch),
      .w_commit_i(w_commit),
      .w_store_i(w_store),
      .w_fault_i(w_fault),
      .du_writes_i(du_writes),
      .st_data_e_i(st_data_e),
      .st_data_f_i(st_data_f),
      .w_ext_o(w_ext),
      .w_pfu_i(w_pfu),
      .w_writes_o(w_writes),
      .dm_wr_e_o(dm_wr_e_o),
      .dm_wr_f_o(dm_wr_f_o),
      .xst_req_o(xst_req_o),
      .dbg_sel_i(run_reg_access),
      .dbg_idx_i(run_reg_index),
      .dbg_write_i(dbg_write),
      .dbg_value_o(dbg_value),
      .dbg_exists_o(dbg_exists),
      .trace_o(trace_o)
  );

  // ---------------------------------------------------------------------------
  // REGISTER PARITY AND FETCH BUS EVENTS
  // ---------------------------------------------------------------------------
  // One event when W takes a parity fault, also for an entry whose frame push
  // falls back to slot 14. The register is the first one that failed on the
  // way down the pipeline. A packet that faults on refill bytes with an error
  // response reports the fetch bus error at its own address.
  reg_idx_e w_parity_reg;
  logic     w_cfg_parity;

  assign w_parity_reg = pkt_q[StW].fault == FaultParity ? side_q[StW].par_reg : parity_reg;
  assign w_cfg_parity = pkt_q[StW].fault == FaultParity ? side_q[StW].cfg_parity :
      !parity_fault && w_xpage_fault;

  always_comb begin
    err_event_o = '0;
    if (w_leave && w_fault == FaultParity && !w_cfg_parity) begin
      err_event_o.valid    = 1'b1;
      err_event_o.array    = reg_array(w_parity_reg);
      err_event_o.kind     = ErrParity;
      err_event_o.addr     = pkt_q[StW].pc;
      err_event_o.syndrome = 7'(w_parity_reg);
    end else if (w_leave && w_fault == FaultFetchBus) begin
      err_event_o.valid = 1'b1;
      err_event_o.array = ArrAxi;
      err_event_o.kind  = ErrFetchBus;
      err_event_o.addr  = pkt_q[StW].pc;
    end
  end

  // The ITCM reports an uncorrectable code word when the packet that used it reaches W, and
  // never for a word that fetch read ahead. The packet waits in W until the event is in the
  // error unit, so that a handler reads its capture. Nothing flushes a packet in W that holds
  // no store, so every report sent has its packet leave.
  logic [PcWidth-3:0] w_fault_word;
  logic w_fetch_ecc;
  logic w_report_sent_q;
  logic w_report_wait;

  assign w_fault_word  = pkt_q[StW].pc[PcWidth-1:2] + (PcWidth - 2)'(pkt_q[StW].ecc_word);
  assign w_fetch_ecc   = pkt_q[StW].valid && pkt_q[StW].fetch_ecc;
  assign w_report_wait = w_fetch_ecc && !(w_report_sent_q && itcm_fault_ack_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_report_sent_q <= 1'b0;
    end else begin
      w_report_sent_q <= w_fetch_ecc && !w_leave;
    end
  end

  always_comb begin
    itcm_fault_o       = '0;
    itcm_fault_o.valid = w_fetch_ecc && !w_report_sent_q;
    itcm_fault_o.addr  = {w_fault_word, 2'b00};
  end

  // ---------------------------------------------------------------------------
  // EXTERNAL LOADS AND WRITE-BUFFER SPACE
  // ---------------------------------------------------------------------------
  hii_core_xload u_xload (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .hold_i           (hold),
      .flush_i          (flush),
      .r_pkt_i          (pkt_q[StR]),
      .x_pkt_i          (pkt_q[StX]),
      .w_pkt_i          (pkt_q[StW]),
      .r_fault_i        (r_pkt_out.fault),
      .r_uncorrectable_i(r_uncorrectable),
      .x_advance_i      (x_advance),
      .w_commit_i       (w_commit),
      .xld_req_o        (xld_req_o),
      .xld_rsp_i        (xld_rsp_i),
      .xmem_idle_i      (xmem_idle_i),
      .xst_free_i       (xst_free_i),
      .xld_keep_o       (xld_keep_o),
      .xld_keep_level_o (xld_keep_level_o),
      .xld_commit_o     (xld_commit_o),
      .ext_wait_o       (r_ext_wait),
      .ext_data_o       (r_ext_data),
      .ext_abort_o      (r_ext_abort),
      .ext_err_o        (r_ext_err),
      .ext_parity_o     (r_ext_parity),
      .w_space_o        (w_space_wait),
      .wait_take_i      (entry_wait_flush),
      .wait_level_i     (entry_wait_level),
      .wait_ready_o     (wait_ready),
      .wait_pc_o        (wait_pc),
      .wait_flush_o     (wait_flush)
  );

  // ---------------------------------------------------------------------------
  // INTERLOCKS
  // ---------------------------------------------------------------------------
  logic [NumStages-1:1] stage_mmr;

  always_comb begin
    for (int unsigned stage = 1; stage < NumStages; stage++) begin
      stage_mmr[stage] = side_q[stage].mmr;
    end
    stage_mmr[StAd] = ad_mmr;
  end

  hii_hazard u_hazard (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .d_valid_i     (d_valid),
      .d_entry_i     (d_entry),
      .d_regs_i      (d_regs),
      .d_alt_block_i (d_alt_block),
      .d_stop_i      (run_stop),
      .pkt_i         (pkt_q),
      .mmr_i         (stage_mmr),
      .dm_ac1_hold_i (dm_ac1_hold_i || ac1_cluster_wait || ac1_window_hold),
      .dm_w_hold_i   (w_hold || w_report_wait),
      .r_ext_wait_i  (r_ext_wait),
      .w_space_wait_i(w_space_wait),
      .wait_flush_i  (wait_flush),
      .w_flush_i     (w_flush),
      .r_mispredict_i(r_mispredict),
      .preempt_i     (preempt),
      .ac1_keep_i    (ac1_keep),
      .w_commit_i    (w_commit),
      .ac1_read_ok_o (ac1_read_ok),
      .hold_o        (hold),
      .flush_o       (flush)
  );

  // ---------------------------------------------------------------------------
  // DTCM BANK VECTORS
  // ---------------------------------------------------------------------------
  // The shared DTCM orders the two cores by the banks of each core's AC1 reads and W stores.
  // Both vectors are decoded a stage early and move with their packet, so that the other
  // core's holds start from these flops rather than from this core's address logic.
  dm_banks_t banks_q;

  if (CLUSTER) begin : gen_banks
    localparam int unsigned IndexWidth = $clog2(MaxDtcmBanks);

    // Only the bank bits of the address take part
    // verilator lint_off UNUSEDSIGNAL
    function automatic logic [1:0][MaxDtcmBanks-1:0] word_banks(
        input daddr_t addr, input logic valid, input logic wide);
      logic [DtcmAddrWidth-1:0] word;
      logic [1:0][MaxDtcmBanks-1:0] banks;
      word = addr[DtcmAddrWidth-1:0];
      banks = '0;
      banks[0][IndexWidth'({word[DtcmAddrWidth-1:DtcmRowWidth+1], word[0]&&!wide})] = valid &&
          in_dtcm(addr);
      banks[1][IndexWidth'({word[DtcmAddrWidth-1:DtcmRowWidth+1], 1'b1})] = valid && wide &&
          in_dtcm(addr);
      return banks;
    endfunction
    // verilator lint_on UNUSEDSIGNAL

    dm_banks_t banks_d;
    logic x_store_live;  // what W will know of its stores, from flops of X

    assign x_store_live = pkt_q[StX].valid && pkt_q[StX].fault == FaultNone &&
        pkt_q[StX].flow.kind != FlowTrap && !side_q[StX].watch;

    always_comb begin
      memop_t [2:0] reads;
      logic [1:0][MaxDtcmBanks-1:0] banks;
      reads = {pkt_in[StAc1].rd_d, pkt_in[StAc1].rd_c, pkt_in[StAc1].rd_b};
      for (int unsigned port = 0; port < 3; port++) begin
        banks = word_banks(reads[port].addr, pkt_in[StAc1].valid && reads[port].valid,
                           reads[port].wide);
        banks_d.rd[port] = banks[0] | banks[1];
      end
      banks_d.wr[0] = word_banks(pkt_q[StX].wr_e.addr, x_store_live && pkt_q[StX].wr_e.valid,
                                 pkt_q[StX].wr_e.wide);
      banks_d.wr[1] = word_banks(pkt_q[StX].wr_f.addr, x_store_live && pkt_q[StX].wr_f.valid,
                                 pkt_q[StX].wr_f.wide);
    end

    // Each vector follows the valid bit of its stage register
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        banks_q <= '0;
      end else begin
        if (hold[StAc1]) begin
          if (flush[StAc1]) begin
            banks_q.rd <= '0;
          end
        end else if (hold[StAd] || flush[StAd]) begin
          banks_q.rd <= '0;
        end else begin
          banks_q.rd <= banks_d.rd;
        end
        if (hold[StW]) begin
          if (flush[StW]) begin
            banks_q.wr <= '0;
          end
        end else if (hold[StX] || flush[StX]) begin
          banks_q.wr <= '0;
        end else begin
          banks_q.wr <= banks_d.wr;
        end
      end
    end

    // Every request of the core is in its vectors. A read that a take has dropped is still
    // shown for a cycle after its stage was flushed, but AC1 asks for nothing then.
    logic [2:0][1:0][MaxDtcmBanks-1:0] read_need;
    logic [1:0][1:0][MaxDtcmBanks-1:0] store_need;

    assign read_need[0] = word_banks(
        dm_rd_b_o.addr, dm_rd_b_o.valid && dm_ac1_valid_o, dm_rd_b_o.wide
    );
    assign read_need[1] = word_banks(
        dm_rd_c_o.addr, dm_rd_c_o.valid && dm_ac1_valid_o, dm_rd_c_o.wide
    );
    assign read_need[2] = word_banks(
        dm_rd_d_o.addr, dm_rd_d_o.valid && dm_ac1_valid_o, dm_rd_d_o.wide
    );
    assign store_need[0] = word_banks(dm_wr_e_o.addr, dm_wr_e_o.valid, dm_wr_e_o.wide);
    assign store_need[1] = word_banks(dm_wr_f_o.addr, dm_wr_f_o.valid, dm_wr_f_o.wide);

    for (genvar port = 0; port < 3; port++) begin : gen_read_check
      `HII_ASSERT(ReadInBanks_A,
                  ((read_need[port][0] | read_need[port][1]) & ~banks_q.rd[port]) == '0, clk_i,
                  rst_ni)
    end

    for (genvar port = 0; port < 2; port++) begin : gen_store_check
      `HII_ASSERT(StoreInBanks_A, (store_need[port] & ~banks_q.wr[port]) == '0, clk_i, rst_ni)
    end

    `HII_ASSERT(WHoldWithStore_A, dm_w_hold_i |-> banks_q.wr != '0, clk_i, rst_ni)
  end else begin : gen_no_banks
    assign banks_q = '0;
  end

  assign dm_banks_o = banks_q;

  // ---------------------------------------------------------------------------
  // REGISTER READ OUTCOME
  // ---------------------------------------------------------------------------
  // A register read is made as its packet leaves AC1 with every older packet committed, and
  // younger packets other than an entry wait in D, so the reading packet is the oldest one in
  // AC1 to W until it commits, is flushed or leaves W with a fault.
  if (CLUSTER) begin : gen_read_outcome
    logic read_made;
    logic read_open_q;
    logic read_cancel;

    assign read_made = mmr_req_o.valid && !mmr_req_o.write;

    always_comb begin
      read_cancel = 1'b0;
      if (pkt_q[StW].valid) begin
        read_cancel = w_leave && !w_commit || flush[StW];
      end else if (pkt_q[StX].valid) begin
        read_cancel = flush[StX];
      end else if (pkt_q[StR].valid) begin
        read_cancel = flush[StR];
      end else if (pkt_q[StAc2].valid) begin
        read_cancel = flush[StAc2];
      end else begin
        read_cancel = flush[StAc1];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_open_q <= 1'b0;
      end else begin
        read_open_q <= read_made || read_open_q && !w_commit && !read_cancel;
      end
    end

    assign mmr_commit_o = read_open_q && w_commit;
    assign mmr_cancel_o = read_open_q && read_cancel;

    `HII_ASSERT(ReadOneOpen_A, !(read_made && read_open_q && !ac1_window_started), clk_i, rst_ni)
    `HII_ASSERT(ReadOpenInFlight_A,
                read_open_q |-> pkt_q[StAc1].valid || pkt_q[StAc2].valid || pkt_q[StR].valid ||
                    pkt_q[StX].valid || pkt_q[StW].valid,
                clk_i, rst_ni)
    `HII_ASSERT(ReadCommitInW_A, mmr_commit_o |-> pkt_q[StW].valid, clk_i, rst_ni)
  end else begin : gen_no_read_outcome
    assign mmr_commit_o = 1'b0;
    assign mmr_cancel_o = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // DEBUG RUN CONTROL AND SLEEP
  // ---------------------------------------------------------------------------
  hii_core_run u_run (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .run_req_i         (run_req_i),
      .run_rsp_o         (run_rsp_o),
      .reg_req_i         (reg_req_i),
      .reg_rsp_o         (reg_rsp_o),
      .bp_i              (bp_i),
      .wp_i              (wp_i),
      .halt_on_reset_i   (halt_on_reset_i),
      .halted_o          (halted_o),
      .irq_offer_i       (irq_offer_i),
      .irq_offer_o       (run_irq_offer),
      .window_pc_i       (window.pc),
      .d_valid_i         (d_valid),
      .d_entry_i         (d_entry),
      .d_dispatch_i      (d_dispatch),
      .pkt_i             (pkt_q),
      .side_i            (side_q),
      .preempt_i         (preempt),
      .w_flush_i         (w_flush),
      .r_mispredict_i    (r_mispredict),
      .w_leave_i         (w_leave),
      .w_fault_i         (w_fault),
      .stop_o            (run_stop),
      .skip_o            (run_skip),
      .ac1_watch_o       (ac1_watch),
      .w_watch_o         (w_watch),
      .reg_access_o      (run_reg_access),
      .reg_index_o       (run_reg_index),
      .dbg_write_o       (dbg_write),
      .dbg_value_i       (dbg_value),
      .dbg_exists_i      (dbg_exists),
      .itcm_req_valid_i  (itcm_req_o.valid),
      .itcm_gnt_i        (itcm_gnt_i),
      .itcm_rsp_valid_i  (itcm_rsp_i.valid),
      .icache_req_valid_i(icache_req_o.valid),
      .icache_gnt_i      (icache_gnt_i),
      .icache_rsp_valid_i(icache_rsp_i.valid),
      .icache_cancel_i   (icache_cancel_o),
      .icache_inval_i    (icache_inval_o),
      .trace_valid_i     (trace_o.valid),
      .mmr_valid_i       (mmr_req_o.valid || cluster_write_held),
      .pfu_idle_i        (pfu_idle),
      .idle_o            (core_idle_o)
  );

  assign d_hold_o = d_valid && hold[StD];

  // The cache drops its lines in the cycle of the isync redirect, before any younger fetch
  assign icache_inval_o = redirect.valid && redirect.kind == RedirSync;

  // ---------------------------------------------------------------------------
  // UNUSED
  // ---------------------------------------------------------------------------
  logic unused_signals;

  assign unused_signals = ^{fetch_alt, alt_done, dm_w_hold_i};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic w_mpu_fault;
  logic mmr_read;
  logic mmr_write;

  assign w_mpu_fault = pkt_q[StW].valid && pkt_q[StW].fault inside {FaultMpuRead, FaultMpuWrite};
  assign mmr_read = regs_mmr_req.valid && !regs_mmr_req.write;
  assign mmr_write = regs_mmr_req.valid && regs_mmr_req.write;

  logic w_writes_any;

  always_comb begin
    w_writes_any = 1'b0;
    for (int unsigned slot = 0; slot < WWrites; slot++) begin
      w_writes_any |= w_writes[slot].valid;
    end
  end

  `HII_ASSERT(ReportedPacketLeaves_A, w_report_sent_q |-> !flush[StW], clk_i, rst_ni)
  `HII_ASSERT(FetchEccFaults_A, w_fetch_ecc |-> pkt_q[StW].fault == FaultEcc, clk_i, rst_ni)
  `HII_ASSERT(TraceOnePerCycle_A, !trace_o.valid || $past(w_leave), clk_i, rst_ni)
  if (!CLUSTER) begin : gen_own_w_hold_check
    `HII_ASSERT(SplitMatchesMemory_A, (w_split || w_force_hold) == dm_w_hold_i, clk_i, rst_ni)
    `HII_ASSERT(SplitOneCycle_A, w_split && !w_force_hold |=> !w_split, clk_i, rst_ni)
  end
  `HII_ASSERT(NoStoreFromFault_A, !(dm_wr_e_o.valid || dm_wr_f_o.valid) || w_store, clk_i, rst_ni)
  `HII_ASSERT(FaultedPacketSilent_A, w_fault == FaultNone || !w_writes_any, clk_i, rst_ni)
  `HII_ASSERT(ParityEventOnFault_A, !err_event_o.valid || !w_commit, clk_i, rst_ni)
  `HII_ASSERT(
      NoReadFromFaulted_A,
      !(dm_rd_b_o.valid || dm_rd_c_o.valid || dm_rd_d_o.valid) || pkt_q[StAc1].fault == FaultNone,
      clk_i, rst_ni)
  `HII_ASSERT(ExtStoresFit_A, 32'(xst_req_o[0].valid) + 32'(xst_req_o[1].valid) <= 32'(xst_free_i),
              clk_i, rst_ni)
  `HII_ASSERT(ExtStoresClean_A, xst_req_o[0].valid || xst_req_o[1].valid |-> w_commit, clk_i,
              rst_ni)
  `HII_ASSERT(MpuDeniedNoWindowRead_A, !mmr_read || ac1_mpu_ok, clk_i, rst_ni)
  // the cycle after a take that dropped an AC1 read, no stage holds a DTCM read
  `HII_ASSERT(DropAlone_A, !dm_drop_q || !pkt_q[StAc1].valid && !dm_reads_ahead, clk_i, rst_ni)
  `HII_ASSERT(MpuFaultNoStore_A,
              !w_mpu_fault || !(dm_wr_e_o.valid || dm_wr_f_o.valid || mmr_write), clk_i, rst_ni)
  `HII_ASSERT(WindowWriteCommits_A, !mmr_write || w_commit || mmr_tail, clk_i, rst_ni)
  `HII_ASSERT(WindowReadKept_A, !(ac1_window_started && flush[StAc1]), clk_i, rst_ni)
  logic core_busy;

  assign core_busy = dm_rd_b_o.valid || dm_rd_c_o.valid || dm_rd_d_o.valid || dm_wr_e_o.valid ||
      dm_wr_f_o.valid || err_event_o.valid;

  `HII_ASSERT(SleepQuiet_A, core_idle_o |-> !core_busy, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(TraceValidKnown_A, trace_o.valid, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(ErrEventValidKnown_A, err_event_o.valid, clk_i, rst_ni)

endmodule
