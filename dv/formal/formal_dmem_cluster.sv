// Proof harness of the cluster DTCM: two cores, DMA, debug and the scrubber on the banks.
module formal_dmem_cluster #(
    parameter int unsigned DTCM_WORDS = 64,
    parameter int unsigned BANKS = 8,
    parameter bit DMA = 1'b1,  // DMA and debug may ask
    parameter int unsigned CHECK = 0  // 0 grants, 1 read wait, 2 store wait, 3 DMA bound, 4 covers
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input hii_pkg::dm_read_t  [1:0]             rd_b_i,
    input hii_pkg::dm_read_t  [1:0]             rd_c_i,
    input hii_pkg::dm_read_t  [1:0]             rd_d_i,
    input logic               [1:0]             ac1_valid_i,
    input logic               [1:0]             ac1_advance_i,
    input logic               [1:0]             flush_i,
    input hii_pkg::dm_write_t [1:0]             wr_e_i,
    input hii_pkg::dm_write_t [1:0]             wr_f_i,
    input hii_pkg::tcm_req_t                    ext_req_i,
    input logic                                 ext_keep_i,
    input hii_pkg::mmr_req_t  [1:0]             mmr_req_i
);

  import hii_pkg::*;

  localparam int unsigned Cores = 2;
  localparam int unsigned AddrWidth = $clog2(DTCM_WORDS);
  localparam int unsigned BankWidth = $clog2(BANKS);
  localparam int unsigned RowWidth = AddrWidth - BankWidth;
  localparam int unsigned StarveLimit = 8;  // Requests that meet: DMA or debug against a core
  localparam int unsigned CrossBound = 2;  // Sharing the DTCM: wait on the other core
  localparam int unsigned ReqE = 1;
  localparam int unsigned ReqRead = ReqE + 2 * Cores;
  localparam int unsigned Requesters = ReqRead + 3 * Cores + 4 + 2;  // write-back, scrub, DMA

  logic [1:0] ac1_hold;
  logic [1:0] w_hold;
  logic [1:0] w_force;
  logic ext_ready;
  tcm_rsp_t ext_rsp;
  dm_rdata_t [1:0] rdata_b, rdata_c, rdata_d;
  mmr_rsp_t [1:0] mmr_rsp;
  logic itcm_scrub_en;
  err_event_t [1:0] err_event;
  err_event_t cfg_event;
  dm_banks_t [1:0] banks;

  hii_dmem #(
      .DTCM_WORDS(DTCM_WORDS),
      .BANKS     (BANKS),
      .CORES     (Cores)
  ) u_dmem (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ram_rst_ni     (rst_ni),
      .rd_b_i         (rd_b_i),
      .rd_c_i         (rd_c_i),
      .rd_d_i         (rd_d_i),
      .ac1_valid_i    (ac1_valid_i),
      .ac1_advance_i  (ac1_advance_i),
      .ac1_hold_o     (ac1_hold),
      .ac2_advance_i  (2'b11),
      .r_advance_i    (2'b11),
      .flush_i        (flush_i),
      .rdata_b_o      (rdata_b),
      .rdata_c_o      (rdata_c),
      .rdata_d_o      (rdata_d),
      .wr_e_i         (wr_e_i),
      .wr_f_i         (wr_f_i),
      .w_hold_o       (w_hold),
      .w_force_o      (w_force),
      .banks_i        (banks),
      .ext_req_i      (ext_req_i),
      .ext_ready_o    (ext_ready),
      .ext_rsp_o      (ext_rsp),
      .ext_keep_i     (ext_keep_i),
      .mmr_req_i      (mmr_req_i),
      .mmr_rsp_o      (mmr_rsp),
      .itcm_scrub_en_o(itcm_scrub_en),
      .err_event_o    (err_event),
      .cfg_event_o    (cfg_event)
  );

  // BANK VECTORS
  // The core registers them with the packet. AC1 and W keep their requests while they stay,
  // so the vectors decoded here from the requests are those registered a stage ahead.
  function automatic logic [MaxDtcmBanks-1:0] bank_bit(logic [AddrWidth-1:0] word);
    return MaxDtcmBanks'(1) << {word[AddrWidth-1:RowWidth+1], word[0]};
  endfunction

  function automatic logic [MaxDtcmBanks-1:0] read_banks(dm_read_t read);
    logic [AddrWidth-1:0] word;
    word = read.addr[AddrWidth-1:0];
    if (!read.valid) begin
      return '0;
    end
    if (read.wide) begin
      return bank_bit({word[AddrWidth-1:1], 1'b0}) | bank_bit({word[AddrWidth-1:1], 1'b1});
    end
    return bank_bit(word);
  endfunction

  for (genvar core = 0; core < Cores; core++) begin : gen_vectors
    for (genvar port = 0; port < 2; port++) begin : gen_store
      dm_write_t write;
      logic [AddrWidth-1:0] word;

      assign write = port == 0 ? wr_e_i[core] : wr_f_i[core];
      assign word = write.addr[AddrWidth-1:0];
      assign banks[core].wr[port][0] = !write.valid ? '0 :
          bank_bit({word[AddrWidth-1:1], word[0] && !write.wide});
      assign banks[core].wr[port][1] = write.valid && write.wide ?
          bank_bit({word[AddrWidth-1:1], 1'b1}) : '0;
    end
    assign banks[core].rd[0] = read_banks(rd_b_i[core]);
    assign banks[core].rd[1] = read_banks(rd_c_i[core]);
    assign banks[core].rd[2] = read_banks(rd_d_i[core]);
  end

  // LOSSES TO THE OTHER CORE
  // A request loses to the other core in a cycle in which it is not granted and one of its
  // banks goes to the other core or is kept for it.
  logic [1:0][BANKS-1:0] core_taken;
  logic [1:0] read_loss;
  logic [1:0] store_loss;

  always_comb begin
    for (int unsigned core = 0; core < Cores; core++) begin
      core_taken[core] = '0;
      for (int unsigned port = 0; port < 3; port++) begin
        if (u_dmem.grant[ReqRead+3*core+port]) begin
          core_taken[core] |= u_dmem.rd_need[3*core+port];
        end
      end
      for (int unsigned port = 0; port < 2; port++) begin
        if (u_dmem.grant[ReqE+2*core+port]) begin
          core_taken[core] |= u_dmem.wr_need[2*core+port][0] | u_dmem.wr_need[2*core+port][1];
        end
      end
    end
    for (int unsigned core = 0; core < Cores; core++) begin
      logic [BANKS-1:0] other;
      other = core_taken[1-core] | u_dmem.cross_block[core];
      read_loss[core]  = 1'b0;
      store_loss[core] = 1'b0;
      for (int unsigned port = 0; port < 3; port++) begin
        if (u_dmem.rd_pending[3*core+port] && !u_dmem.grant[ReqRead+3*core+port] &&
            |(u_dmem.rd_need[3*core+port] & other)) begin
          read_loss[core] = 1'b1;
        end
      end
      for (int unsigned port = 0; port < 2; port++) begin
        if (u_dmem.wr_pending[2*core+port] != '0 && !u_dmem.grant[ReqE+2*core+port] &&
            |((u_dmem.wr_need[2*core+port][0] | u_dmem.wr_need[2*core+port][1]) & other)) begin
          store_loss[core] = 1'b1;
        end
      end
    end
  end

  // HALF GRANTS AND SHARED BANKS
  // Every requester with two words drives both banks or neither, and no bank has two drivers
  logic half_grant;
  logic shared_bank;

  always_comb begin
    half_grant = 1'b0;
    for (int unsigned req = 0; req < Requesters; req++) begin
      if (&u_dmem.req_valid[req] &&
          u_dmem.u_arb.select[req][0] != '0 && u_dmem.u_arb.select[req][1] == '0 ||
          &u_dmem.req_valid[req] &&
          u_dmem.u_arb.select[req][0] == '0 && u_dmem.u_arb.select[req][1] != '0) begin
        half_grant = 1'b1;
      end
    end
    shared_bank = |(core_taken[0] & core_taken[1]);
  end

  // MONITOR STATE
  logic [1:0][3:0] read_lost_q;  // cycles the packet in AC1 has lost to the other core
  logic [1:0][3:0] store_lost_q;  // cycles the packet in W has lost to the other core
  logic [3:0] waited_q;
  logic [1:0][2:0] rd_held_q;
  dm_read_t [1:0][2:0] rd_q;
  dm_write_t [1:0] wr_e_q, wr_f_q;
  logic [1:0] w_held_q;
  tcm_req_t ext_req_q;
  logic ext_waiting_q;
  logic [1:0] forced;  // forced, and asked in the cycle before

  assign forced = u_dmem.gen_cross.u_cross.forced_o & u_dmem.gen_cross.u_cross.live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_lost_q   <= '0;
      store_lost_q  <= '0;
      waited_q      <= '0;
      w_held_q      <= '0;
      ext_waiting_q <= 1'b0;
      rd_held_q     <= '0;
      rd_q          <= '0;
      wr_e_q        <= '0;
      wr_f_q        <= '0;
      ext_req_q     <= '0;
    end else begin
      for (int unsigned core = 0; core < Cores; core++) begin
        if (ac1_advance_i[core] || flush_i[core]) begin
          read_lost_q[core] <= '0;
        end else if (read_loss[core] && read_lost_q[core] != '1) begin
          read_lost_q[core] <= read_lost_q[core] + 4'd1;
        end
        if (!w_hold[core]) begin
          store_lost_q[core] <= '0;
        end else if (store_loss[core] && store_lost_q[core] != '1) begin
          store_lost_q[core] <= store_lost_q[core] + 4'd1;
        end
        rd_held_q[core] <= {3{!ac1_advance_i[core] && !flush_i[core]}};
      end
      rd_q          <= {rd_d_i[1], rd_c_i[1], rd_b_i[1], rd_d_i[0], rd_c_i[0], rd_b_i[0]};
      waited_q      <= ext_req_i.valid && !ext_ready ? waited_q + 4'd1 : '0;
      w_held_q      <= w_hold;
      ext_waiting_q <= ext_req_i.valid && !ext_ready;
      ext_req_q     <= ext_req_i;
      wr_e_q        <= wr_e_i;
      wr_f_q        <= wr_f_i;
    end
  end

  // PROPERTIES
`ifdef FORMAL
  localparam int unsigned Decoders = 2 * 3 * Cores + 2 + 1;

  logic [Decoders-1:0][DmemCheckWidth-1:0] decoded_syndrome;

  for (genvar half = 0; half < 2; half++) begin : gen_decoded
    for (genvar port = 0; port < 3 * Cores; port++) begin : gen_port
      assign decoded_syndrome[2*port+half] =
          u_dmem.gen_rd[port].u_port.gen_dec[half].u_dec.syndrome_o;
    end
    assign decoded_syndrome[6*Cores+half] = u_dmem.u_dma.gen_ext_dec[half].u_dec.syndrome_o;
  end

  assign decoded_syndrome[Decoders-1] = u_dmem.u_scrub.u_dec.syndrome_o;

  logic started_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always @(posedge clk_i) begin
    assume (rst_ni == started_q);
    // every word read is a codeword
    assume (decoded_syndrome == '0);
    if (!DMA) begin
      assume (!ext_req_i.valid);
      assume (mmr_req_i == '0);
    end
    for (int unsigned core = 0; core < Cores; core++) begin
      // AC1 advances only when its reads are made, as the core's hold vector does
      assume (!(ac1_hold[core] && ac1_advance_i[core]));
    end
    if (started_q) begin
      for (int unsigned core = 0; core < Cores; core++) begin
        // AC1 keeps its reads until it moves on, W its stores while held
        if (rd_held_q[core][0]) begin
          assume (rd_b_i[core] == rd_q[core][0] && rd_c_i[core] == rd_q[core][1] &&
                  rd_d_i[core] == rd_q[core][2]);
        end
        if (w_held_q[core]) begin
          assume (wr_e_i[core] == wr_e_q[core] && wr_f_i[core] == wr_f_q[core]);
        end
      end
      if (ext_waiting_q) begin
        assume (ext_req_i == ext_req_q);
      end
    end
    if (started_q && rst_ni) begin
      if (CHECK == 0) begin
        assert (!half_grant);
        assert (!shared_bank);
        // a forced core that asked in the cycle before never loses to the other core, unless
        // the other core is forced as well
        for (int unsigned core = 0; core < Cores; core++) begin
          if (forced[core] && !forced[1-core]) begin
            assert (!read_loss[core]);
          end
        end
      end
      if (CHECK == 1) begin
        assert (read_lost_q[0] <= 4'(CrossBound) && read_lost_q[1] <= 4'(CrossBound));
      end
      if (CHECK == 2) begin
        assert (store_lost_q[0] <= 4'(CrossBound) && store_lost_q[1] <= 4'(CrossBound));
      end
      if (CHECK == 3) begin
        assert (waited_q < 4'(StarveLimit) || !ext_req_i.valid || ext_ready);
      end
      if (CHECK == 4) begin
        cover (&forced);
        cover (read_lost_q[0] == 4'(CrossBound) && ac1_advance_i[0]);
        cover (&u_dmem.grant[ReqE+:4] && wr_e_i[0].wide && wr_e_i[1].wide);
        cover (w_hold[0] && w_hold[1] && store_loss[0] && store_loss[1]);
      end
    end
  end
`endif

endmodule
