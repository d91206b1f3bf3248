// Proof harness of the pipeline interlocks: stage registers advance as in hii_core.
module formal_hazard
  import hii_pkg::*;
  import hii_core_pkg::*;
#(
    parameter int unsigned REGS  = 4,    // registers a packet may name
    parameter bit          COVER = 1'b0
) (
    input logic                clk_i,
    input logic                rst_ni,
    // D candidate
    input logic                d_valid_i,
    input logic                d_entry_i,
    input reg_use_t            d_regs_i,
    input logic                d_alt_block_i,
    input logic                d_stop_i,
    input logic     [4:0]      d_mem_valid_i,   // rd_b, rd_c, rd_d, wr_e, wr_f
    input logic     [4:0]      d_mem_wide_i,
    input logic     [4:0][2:0] d_mem_addr_i,
    input logic                d_mmr_i,
    input logic                d_window_i,      // the memops sit in the register window
    // stalls and restarts
    input logic                dm_ac1_hold_i,
    input logic                dm_w_hold_i,
    input logic                r_ext_wait_i,
    input logic                w_space_wait_i,
    input logic                wait_flush_i,
    input logic                w_flush_i,
    input logic                r_mispredict_i,
    input logic                preempt_i,
    input logic                ac1_keep_i,
    input logic                w_commit_i
);

  localparam int unsigned IdWidth = 4;

  // ---------------------------------------------------------------------------
  // STAGE REGISTERS
  // ---------------------------------------------------------------------------
  // Each dispatched packet takes the next id, so that the monitors can follow it.
  packet_t [NumStages-1:1] pkt_q;
  logic [NumStages-1:1] mmr_q;
  logic [NumStages-1:1][IdWidth-1:0] id_q;
  logic [IdWidth-1:0] next_id_q;
  packet_t d_pkt;
  logic dispatch;
  logic ac1_read_ok;
  stage_vec_t hold;
  stage_vec_t flush;

  hii_hazard u_hazard (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .d_valid_i     (d_valid_i),
      .d_entry_i     (d_entry_i),
      .d_regs_i      (d_regs_i),
      .d_alt_block_i (d_alt_block_i),
      .d_stop_i      (d_stop_i),
      .pkt_i         (pkt_q),
      .mmr_i         (mmr_q),
      .dm_ac1_hold_i (dm_ac1_hold_i),
      .dm_w_hold_i   (dm_w_hold_i),
      .r_ext_wait_i  (r_ext_wait_i),
      .w_space_wait_i(w_space_wait_i),
      .wait_flush_i  (wait_flush_i),
      .w_flush_i     (w_flush_i),
      .r_mispredict_i(r_mispredict_i),
      .preempt_i     (preempt_i),
      .ac1_keep_i    (ac1_keep_i),
      .w_commit_i    (w_commit_i),
      .ac1_read_ok_o (ac1_read_ok),
      .hold_o        (hold),
      .flush_o       (flush)
  );

  function automatic memop_t memop(input logic valid, input logic wide, input logic [2:0] addr,
                                   input logic window);
    memop_t op;
    op       = '0;
    op.valid = valid;
    op.wide  = wide;
    op.addr  = window ? MmrBase + daddr_t'(addr) : daddr_t'(addr);
    return op;
  endfunction

  always_comb begin
    d_pkt       = '0;
    d_pkt.valid = 1'b1;
    d_pkt.regs  = d_regs_i;
    d_pkt.rd_b  = memop(d_mem_valid_i[0], d_mem_wide_i[0], d_mem_addr_i[0], d_window_i);
    d_pkt.rd_c  = memop(d_mem_valid_i[1], d_mem_wide_i[1], d_mem_addr_i[1], d_window_i);
    d_pkt.rd_d  = memop(d_mem_valid_i[2], d_mem_wide_i[2], d_mem_addr_i[2], d_window_i);
    d_pkt.wr_e  = memop(d_mem_valid_i[3], d_mem_wide_i[3], d_mem_addr_i[3], d_window_i);
    d_pkt.wr_f  = memop(d_mem_valid_i[4], d_mem_wide_i[4], d_mem_addr_i[4], d_window_i);
  end

  assign dispatch = d_valid_i && !hold[StD] && !flush[StD];

  // The update rule of the stage registers in hii_core
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_q     <= '0;
      mmr_q     <= '0;
      id_q      <= '0;
      next_id_q <= '0;
    end else begin
      for (int unsigned stage = 1; stage < NumStages; stage++) begin
        if (hold[stage]) begin
          if (flush[stage]) begin
            pkt_q[stage].valid <= 1'b0;
          end
        end else if (hold[stage-1] || flush[stage-1]) begin
          pkt_q[stage].valid <= 1'b0;
        end else if (stage == 1) begin
          pkt_q[stage] <= d_pkt;
          pkt_q[stage].valid <= dispatch;
          mmr_q[stage] <= d_mmr_i;
          id_q[stage] <= next_id_q;
        end else begin
          pkt_q[stage] <= pkt_q[stage-1];
          mmr_q[stage] <= mmr_q[stage-1];
          id_q[stage]  <= id_q[stage-1];
        end
      end
      if (dispatch) begin
        next_id_q <= next_id_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MONITORS
  // ---------------------------------------------------------------------------
  logic [NumStages-1:1] valid;
  logic [NumStages-1:1] advance;  // the packet leaves its stage this cycle
  stage_vec_t full;  // D always counts as full

  assign full = {valid, 1'b1};

  for (genvar stage = 1; stage < NumStages; stage++) begin : gen_valid
    assign valid[stage]   = pkt_q[stage].valid;
    assign advance[stage] = valid[stage] && !hold[stage] && !flush[stage];
  end

  function automatic logic touches(input memop_t rd, input memop_t wr);
    return rd.valid && wr.valid &&
        (rd.wide || wr.wide ? rd.addr[DataAddrWidth-1:1] == wr.addr[DataAddrWidth-1:1] :
                              rd.addr == wr.addr);
  endfunction

  function automatic logic reads_store(input packet_t reader, input packet_t writer);
    logic hit;
    hit = 1'b0;
    for (int unsigned port = 0; port < 3; port++) begin
      memop_t rd;
      rd = port == 0 ? reader.rd_b : port == 1 ? reader.rd_c : reader.rd_d;
      hit |= touches(rd, writer.wr_e) || touches(rd, writer.wr_f);
    end
    return hit;
  endfunction

  // Register hazards of each rule, by the stage of the older writer
  logic d_stale;  // D reads or AD touches a register an older packet writes later
  logic ad_stale;  // a packet in AD meets an older writer of its AD registers
  logic r_stale;  // R leaves while X writes its condition operands
  logic ac1_stale;  // AC1 reads DTCM while an older store to the word is not written

  always_comb begin
    d_stale   = 1'b0;
    ad_stale  = 1'b0;
    r_stale   = 1'b0;
    ac1_stale = 1'b0;
    for (int unsigned stage = 1; stage < NumStages; stage++) begin
      if (valid[stage]) begin
        if (|(d_regs_i.rd_d & pkt_q[stage].regs.wr_w)) begin
          d_stale = 1'b1;
        end
        if (stage < 32'(StW) && |((d_regs_i.rd_ad | d_regs_i.wr_ad) & pkt_q[stage].regs.wr_w)) begin
          d_stale = 1'b1;
        end
        if (stage > 32'(StAd) && valid[StAd] &&
            |((pkt_q[StAd].regs.rd_ad | pkt_q[StAd].regs.wr_ad) & pkt_q[stage].regs.wr_w)) begin
          ad_stale = 1'b1;
        end
        if (stage > 32'(StAc1) && valid[StAc1] && reads_store(pkt_q[StAc1], pkt_q[stage])) begin
          ac1_stale = 1'b1;
        end
      end
    end
    r_stale = valid[StX] && |(pkt_q[StR].regs.rd_r & pkt_q[StX].regs.wr_w);
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  // Last cycle's pipeline, to follow each packet over one clock
  logic started_q;
  logic [NumStages-1:1] valid_q;
  logic [NumStages-1:1][IdWidth-1:0] id_prev_q;
  stage_vec_t hold_q;
  stage_vec_t flush_q;
  logic dispatch_q;
  logic [IdWidth-1:0] dispatch_id_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q     <= 1'b1;
    valid_q       <= valid;
    id_prev_q     <= id_q;
    hold_q        <= hold;
    flush_q       <= flush;
    dispatch_q    <= dispatch && rst_ni;
    dispatch_id_q <= next_id_q;
  end

  always @(posedge clk_i) begin
    // reset in the first cycle only
    assume (rst_ni == started_q);
    // small register set
    for (int unsigned index = REGS; index < NumRegIdx; index++) begin
      assume (!d_regs_i.rd_d[index] && !d_regs_i.rd_ad[index] && !d_regs_i.rd_r[index] &&
              !d_regs_i.rd_x[index] && !d_regs_i.wr_ad[index] && !d_regs_i.wr_w[index]);
    end
    if (rst_ni) begin
      // contract of the program flow unit
      assume (!(w_flush_i && hold[StW]));
      assume (!(r_mispredict_i && hold[StR]));
      assume (!wait_flush_i || r_ext_wait_i || valid[StW] && w_space_wait_i);
      assume (!(d_valid_i && d_entry_i && valid[StAd]));
      assume (!(preempt_i && (w_flush_i || r_mispredict_i)));
      assume (!w_commit_i || valid[StW]);
      assume (!w_flush_i || valid[StW]);
      assume (!r_mispredict_i || valid[StR]);
      // an entry waits for no register of an older packet
      assume (!d_entry_i || d_regs_i.rd_d == '0 && d_regs_i.rd_ad == '0 && d_regs_i.wr_ad == '0);

      // release only when the registers are written
      assert (!(dispatch && d_stale));
      assert (!ad_stale);
      assert (!(advance[StR] && r_stale));
      assert (!(valid[StAc1] && ac1_read_ok && ac1_stale));
      assert (!(advance[StAc1] && ac1_stale));

      // a hold stops its stage and the full stages behind it up to the first
      // bubble, and never an empty stage
      for (int unsigned stage = 1; stage < NumStages; stage++) begin
        assert (!hold[stage] || !full[stage-1] || hold[stage-1]);
        assert (valid[stage] || !hold[stage]);
      end
      assert (!(d_valid_i && d_stop_i) || hold[StD]);
      assert (!(valid[StAc1] && dm_ac1_hold_i) || hold[StAc1]);
      assert (!(valid[StR] && r_ext_wait_i) || hold[StR]);
      assert (!(valid[StW] && (dm_w_hold_i || w_space_wait_i)) || hold[StW]);
      if (COVER) begin
        cover (dispatch && hold_q[StD] && valid_q[StAd] && |pkt_q[StAd].regs.wr_w);
        cover (&valid && hold[StW]);
        cover (hold[StW] && valid[StX] && !valid[StR] && advance[StAc2] && dispatch);
        cover (advance[StR] && valid[StW] && |(pkt_q[StR].regs.rd_r & pkt_q[StW].regs.wr_w));
        cover (valid[StAc1] && !ac1_read_ok && ac1_stale);
        cover (valid[StR] && hold[StR] && flush[StR]);
      end
    end

    // nothing lost or duplicated: a packet stays, moves one stage on, leaves
    // from W, or goes with a flush of its stage
    if (started_q && rst_ni) begin
      for (int unsigned stage = 1; stage < NumStages; stage++) begin
        if (valid_q[stage] && !flush_q[stage]) begin
          if (hold_q[stage]) begin
            assert (valid[stage] && id_q[stage] == id_prev_q[stage]);
          end else if (stage < NumStages - 1) begin
            assert (valid[stage+1] && id_q[stage+1] == id_prev_q[stage]);
          end
        end
        if (valid[stage]) begin
          if (stage == 1) begin
            assert (dispatch_q && id_q[stage] == dispatch_id_q ||
                    valid_q[stage] && hold_q[stage] && id_q[stage] == id_prev_q[stage]);
          end else begin
            assert (valid_q[stage-1] && !hold_q[stage-1] && !flush_q[stage-1] &&
                    id_q[stage] == id_prev_q[stage-1] ||
                    valid_q[stage] && hold_q[stage] && id_q[stage] == id_prev_q[stage]);
          end
        end
      end
    end
  end
`endif

endmodule
