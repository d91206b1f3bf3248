// Banked DTCM with SECDED, core read and write ports, DMA and debug port and scrubber.
`include "hii_assert.svh"

module hii_dmem #(
    parameter int unsigned DTCM_WORDS = 32768,
    parameter int unsigned BANKS      = 16,
    parameter int unsigned CORES      = 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            ram_rst_ni,       // early reset, for the RAM gates only
    // AC1 to R
    input  hii_pkg::dm_read_t   [CORES-1:0] rd_b_i,
    input  hii_pkg::dm_read_t   [CORES-1:0] rd_c_i,
    input  hii_pkg::dm_read_t   [CORES-1:0] rd_d_i,
    input  logic                [CORES-1:0] ac1_valid_i,      // AC1 may read in this cycle
    input  logic                [CORES-1:0] ac1_advance_i,
    output logic                [CORES-1:0] ac1_hold_o,
    input  logic                [CORES-1:0] ac2_advance_i,
    input  logic                [CORES-1:0] r_advance_i,
    input  logic                [CORES-1:0] flush_i,
    output hii_pkg::dm_rdata_t  [CORES-1:0] rdata_b_o,
    output hii_pkg::dm_rdata_t  [CORES-1:0] rdata_c_o,
    output hii_pkg::dm_rdata_t  [CORES-1:0] rdata_d_o,
    // W
    input  hii_pkg::dm_write_t  [CORES-1:0] wr_e_i,
    input  hii_pkg::dm_write_t  [CORES-1:0] wr_f_i,
    output logic                [CORES-1:0] w_hold_o,
    output logic                [CORES-1:0] w_force_o,        // a forced request holds W
    // registered banks of AC1 and W, cluster build only
    input  hii_pkg::dm_banks_t  [CORES-1:0] banks_i = '0,
    // DMA and debug
    input  hii_pkg::tcm_req_t               ext_req_i,
    output logic                            ext_ready_o,
    output hii_pkg::tcm_rsp_t               ext_rsp_o,
    input  logic                            ext_keep_i,       // a request waits behind
    // scrub registers
    input  hii_pkg::mmr_req_t   [CORES-1:0] mmr_req_i,
    output hii_pkg::mmr_rsp_t   [CORES-1:0] mmr_rsp_o,
    output logic                            itcm_scrub_en_o,
    // errors
    output hii_pkg::err_event_t [CORES-1:0] err_event_o,
    output hii_pkg::err_event_t             cfg_event_o
);

  localparam int unsigned Words = DTCM_WORDS / BANKS;
  localparam int unsigned AddrWidth = $clog2(DTCM_WORDS);
  localparam int unsigned BankWidth = $clog2(BANKS);
  localparam int unsigned RowWidth = AddrWidth - BankWidth;
  localparam int unsigned DataWidth = hii_pkg::WordWidth;
  localparam int unsigned CheckWidth = hii_pkg::DmemCheckWidth;
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;
  localparam int unsigned ReadPorts = 3;
  localparam int unsigned Reads = CORES * ReadPorts;
  localparam int unsigned Stores = CORES * 2;
  localparam int unsigned WbDepth = 4;

  // Every word read counts against the event queue of its core until its check, so a read
  // starts only when the queue could take an error from every word that may still be in
  // flight: three core packets of six words (AC1, AC2, first cycle of R), and in core 0's
  // queue also three DMA beats of two words and the scrubber's word.
  localparam int unsigned EventReserve = 3 * 2 * ReadPorts + 3 * 2 + 1;
  localparam int unsigned EventDepth = EventReserve + 3;

  // Arbiter requesters in priority order: E and F of each core, then B, C and D of each core
  localparam int unsigned ReqExtForced = 0;
  localparam int unsigned ReqE = 1;
  localparam int unsigned ReqF = 2;
  localparam int unsigned ReqRead = ReqE + Stores;
  localparam int unsigned ReqWb = ReqRead + Reads;
  localparam int unsigned ReqScrub = ReqWb + WbDepth;
  localparam int unsigned ReqExt = ReqScrub + 1;
  localparam int unsigned Requesters = ReqExt + 1;

  function automatic logic [Requesters-1:0] core_requesters(input int unsigned core);
    logic [Requesters-1:0] mask;
    mask = '0;
    for (int unsigned store = 0; store < 2; store++) begin
      mask[ReqE+2*core+store] = 1'b1;
    end
    for (int unsigned port = 0; port < ReadPorts; port++) begin
      mask[ReqRead+ReadPorts*core+port] = 1'b1;
    end
    return mask;
  endfunction

  localparam logic [Requesters-1:0] FirstRequesters = core_requesters(0);
  localparam logic [Requesters-1:0] SecondRequesters = CORES == 1 ? '0 : core_requesters(1);
  localparam logic [Requesters-1:0] SharedRequesters =
      CORES == 1 ? '1 : ~(FirstRequesters | SecondRequesters);

  // ---------------------------------------------------------------------------
  // BANKS
  // ---------------------------------------------------------------------------
  logic [BANKS-1:0] sram_req;
  logic [BANKS-1:0] sram_we;
  logic [BANKS-1:0][RowWidth-1:0] sram_addr;
  logic [BANKS-1:0][CodeWidth-1:0] sram_wdata;
  logic [BANKS-1:0][CodeWidth-1:0] sram_rdata;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    hii_sram_sp #(
        .DEPTH(Words),
        .WIDTH(CodeWidth)
    ) u_sram (
        .clk_i     (clk_i),
        .ram_rst_ni(ram_rst_ni),
        .req_i     (sram_req[bank]),
        .we_i      (sram_we[bank]),
        .addr_i    (sram_addr[bank]),
        .wdata_i   (sram_wdata[bank]),
        .rdata_o   (sram_rdata[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // ARBITER
  // ---------------------------------------------------------------------------
  logic [Requesters-1:0][1:0] req_valid;
  logic [Requesters-1:0][1:0][BankWidth-1:0] req_bank;
  logic [Requesters-1:0][RowWidth-1:0] req_row;
  logic [Requesters-1:0] req_write;
  logic [Requesters-1:0][1:0][CodeWidth-1:0] req_code;
  logic [Requesters-1:0] req_block;
  logic [Requesters-1:0] grant;
  logic [CORES-1:0] read_gate;  // the event queue of the core has room for its reads
  logic read_hold;  // core and scrubber reads wait for a starved DMA or debug request
  logic ext_force;

  hii_dmem_arb #(
      .BANKS     (BANKS),
      .ROW_WIDTH (RowWidth),
      .REQUESTERS(Requesters),
      .CODE_WIDTH(CodeWidth),
      .SHARED    (SharedRequesters),
      .SECOND    (SecondRequesters)
  ) u_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (req_valid),
      .req_bank_i  (req_bank),
      .req_row_i   (req_row),
      .req_write_i (req_write),
      .req_code_i  (req_code),
      .req_block_i (req_block),
      .grant_o     (grant),
      .sram_req_o  (sram_req),
      .sram_we_o   (sram_we),
      .sram_addr_o (sram_addr),
      .sram_wdata_o(sram_wdata)
  );

  // ---------------------------------------------------------------------------
  // W STAGE WRITES
  // ---------------------------------------------------------------------------
  // A forced DMA or debug request goes ahead of W, which then writes nothing and holds for
  // that cycle. The hold follows the starvation count alone, so the core can decide it from
  // flops. Otherwise E goes first and F waits a cycle when the two share a bank, so the second
  // store of a packet lands last on a shared word. F waits even when a forced write has
  // already taken E's store of the shared bank, which keeps the split at two cycles. In the
  // cluster build a cycle in which the other core takes a bank of a W store does not count
  // as the first cycle of a split.
  hii_pkg::dm_write_t [Stores-1:0] wr;
  logic [Stores-1:0][1:0] wr_word;  // [port][half]
  logic [Stores-1:0][1:0] wr_done_q;
  logic [Stores-1:0][1:0] wr_pending;
  logic [Stores-1:0][1:0] wr_drop;  // overwritten by a forced DMA write in this cycle
  logic [Stores-1:0][1:0] wr_taken;
  logic [Stores-1:0][1:0][CodeWidth-1:0] wr_code;
  logic [BANKS-1:0] wr_banks;
  logic [CORES-1:0] w_meet;
  logic [CORES-1:0] w_force_hold;
  logic [CORES-1:0] w_split_hold;
  logic [CORES-1:0] w_split_done_q;
  logic [CORES-1:0] w_store_lost;  // the other core takes a bank of a W store
  logic [CORES-1:0][BANKS-1:0] cross_block;  // banks kept for the other core in this cycle
  logic [Stores-1:0][1:0][BANKS-1:0] wr_need;

  for (genvar core = 0; core < CORES; core++) begin : gen_core_wr
    assign wr[2*core]   = wr_e_i[core];
    assign wr[2*core+1] = wr_f_i[core];
  end

  for (genvar port = 0; port < Stores; port++) begin : gen_wr
    localparam int unsigned Core = port / 2;

    logic [AddrWidth-1:0] addr;
    logic [1:0][DataWidth-1:0] word;

    assign addr = wr[port].addr[AddrWidth-1:0];
    assign word = wr[port].data;
    assign wr_word[port][0] = wr[port].valid;
    assign wr_word[port][1] = wr[port].valid && wr[port].wide;
    assign wr_pending[port] = wr_word[port] & ~wr_done_q[port];
    assign wr_taken[port] = {2{grant[ReqE+port]}} & wr_pending[port] | wr_drop[port];

    for (genvar half = 0; half < 2; half++) begin : gen_enc
      hii_secded_enc #(
          .DATA_WIDTH (DataWidth),
          .CHECK_WIDTH(CheckWidth)
      ) u_enc (
          .data_i(word[half]),
          .code_o(wr_code[port][half])
      );
    end

    always_comb begin
      wr_need[port] = '0;
      for (int unsigned half = 0; half < 2; half++) begin
        if (req_valid[ReqE+port][half]) begin
          wr_need[port][half][req_bank[ReqE+port][half]] = 1'b1;
        end
      end
    end

    assign req_valid[ReqE+port] = wr_pending[port];
    assign req_bank[ReqE+port][0] = {addr[AddrWidth-1:RowWidth+1], addr[0] && !wr[port].wide};
    assign req_bank[ReqE+port][1] = {addr[AddrWidth-1:RowWidth+1], 1'b1};
    assign req_row[ReqE+port] = addr[RowWidth:1];
    assign req_write[ReqE+port] = 1'b1;
    assign req_code[ReqE+port] = wr_code[port];
    assign req_block[ReqE+port] = (port % 2 == 0 ? ext_force : ext_force || w_split_hold[Core]) ||
        |((wr_need[port][0] | wr_need[port][1]) & cross_block[Core]);
  end

  always_comb begin
    w_meet   = '0;
    wr_banks = '0;
    for (int unsigned core = 0; core < CORES; core++) begin
      for (int unsigned first = 0; first < 2; first++) begin
        for (int unsigned second = 0; second < 2; second++) begin
          if (wr_word[2*core][first] && wr_word[2*core+1][second] &&
              req_bank[ReqE+2*core][first] == req_bank[ReqF+2*core][second]) begin
            w_meet[core] = 1'b1;
          end
        end
      end
    end
    for (int unsigned port = 0; port < Stores; port++) begin
      for (int unsigned half = 0; half < 2; half++) begin
        if (wr_word[port][half]) begin
          wr_banks[req_bank[ReqE+port][half]] = 1'b1;
        end
      end
    end
  end

  for (genvar core = 0; core < CORES; core++) begin : gen_w_hold
    assign w_force_hold[core] = ext_force && (wr_e_i[core].valid || wr_f_i[core].valid);
    assign w_split_hold[core] = !ext_force && w_meet[core] && !w_split_done_q[core];
    assign w_hold_o[core] = w_force_hold[core] || w_split_hold[core] || w_store_lost[core];
    assign w_force_o[core] = ext_force;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_done_q[2*core+:2] <= '0;
        w_split_done_q[core] <= 1'b0;
      end else if (w_hold_o[core]) begin
        wr_done_q[2*core+:2] <= wr_done_q[2*core+:2] | wr_taken[2*core+:2];
        w_split_done_q[core] <= w_split_done_q[core] || w_split_hold[core] && !w_store_lost[core];
      end else begin
        wr_done_q[2*core+:2] <= '0;
        w_split_done_q[core] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WRITES OF THIS CYCLE
  // ---------------------------------------------------------------------------
  // Every check of a held word finds a write on its requester and grant rather than on the
  // bank mux, so the mux and its row compare stay off the paths from the grants. A bank has
  // one driver, so the answer is the same.
  logic [Requesters-1:0][1:0] req_store;

  for (genvar req = 0; req < Requesters; req++) begin : gen_store
    assign req_store[req] = {2{req_write[req]}} & req_valid[req];
  end

  function automatic logic [Requesters-1:0] writers_of(
      input logic [Requesters-1:0][1:0] store,
      input logic [Requesters-1:0][1:0][BankWidth-1:0] bank,
      input logic [Requesters-1:0][RowWidth-1:0] row, input logic [BankWidth-1:0] word_bank,
      input logic [RowWidth-1:0] word_row);
    logic [Requesters-1:0] writers;
    for (int unsigned req = 0; req < Requesters; req++) begin
      writers[req] = row[req] == word_row && (store[req][0] && bank[req][0] == word_bank ||
                                              store[req][1] && bank[req][1] == word_bank);
    end
    return writers;
  endfunction

  // The requesters compare their rows and banks beside the arbiter, and only the grants
  // arrive late
  function automatic logic written(
      input logic [Requesters-1:0] granted, input logic [Requesters-1:0][1:0] store,
      input logic [Requesters-1:0][1:0][BankWidth-1:0] bank,
      input logic [Requesters-1:0][RowWidth-1:0] row, input logic [BankWidth-1:0] word_bank,
      input logic [RowWidth-1:0] word_row);
    return |(granted & writers_of(store, bank, row, word_bank, word_row));
  endfunction

  // ---------------------------------------------------------------------------
  // READ PORTS
  // ---------------------------------------------------------------------------
  hii_pkg::dm_read_t [Reads-1:0] rd;
  hii_pkg::dm_rdata_t [Reads-1:0] rdata;
  logic [Reads-1:0] rd_pending;
  logic [Reads-1:0] rd_done;
  logic [Reads-1:0][1:0] rd_err_valid;
  logic [Reads-1:0][1:0] rd_err_uncorr;
  logic [Reads-1:0][1:0][BankWidth-1:0] rd_err_bank;
  logic [Reads-1:0][RowWidth-1:0] rd_err_row;
  logic [Reads-1:0][1:0][CheckWidth-1:0] rd_err_syndrome;
  logic [Reads-1:0][1:0] rd_wb_valid;
  logic [Reads-1:0][1:0][DataWidth-1:0] rd_wb_data;
  logic [Reads-1:0][1:0][BankWidth-1:0] rd_ac2_bank;
  logic [Reads-1:0][RowWidth-1:0] rd_ac2_row;
  logic [Reads-1:0][1:0] rd_ac1_hit;
  logic [Reads-1:0][1:0] rd_ac2_hit;
  logic [Reads-1:0][1:0] rd_write_hit;
  logic [Reads-1:0][1:0] rd_checks;
  logic [Reads-1:0][BANKS-1:0] rd_need;

  for (genvar core = 0; core < CORES; core++) begin : gen_core_rd
    assign rd[ReadPorts*core]   = rd_b_i[core];
    assign rd[ReadPorts*core+1] = rd_c_i[core];
    assign rd[ReadPorts*core+2] = rd_d_i[core];
  end

  for (genvar port = 0; port < Reads; port++) begin : gen_rd
    localparam int unsigned Core = port / ReadPorts;

    logic [RowWidth-1:0] row;

    hii_dmem_port #(
        .BANKS     (BANKS),
        .ADDR_WIDTH(AddrWidth)
    ) u_port (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .rd_i          (rd[port]),
        .ac1_valid_i   (ac1_valid_i[Core]),
        .ac1_advance_i (ac1_advance_i[Core]),
        .ac2_advance_i (ac2_advance_i[Core]),
        .r_advance_i   (r_advance_i[Core]),
        .flush_i       (flush_i[Core]),
        .req_valid_o   (req_valid[ReqRead+port]),
        .req_bank_o    (req_bank[ReqRead+port]),
        .req_row_o     (row),
        .grant_i       (grant[ReqRead+port]),
        .ac2_bank_o    (rd_ac2_bank[port]),
        .ac2_row_o     (rd_ac2_row[port]),
        .ac1_hit_i     (rd_ac1_hit[port]),
        .ac2_hit_i     (rd_ac2_hit[port]),
        .r_hit_i       (rd_write_hit[port]),
        .sram_rdata_i  (sram_rdata),
        .rdata_o       (rdata[port]),
        .err_valid_o   (rd_err_valid[port]),
        .err_uncorr_o  (rd_err_uncorr[port]),
        .err_bank_o    (rd_err_bank[port]),
        .err_row_o     (rd_err_row[port]),
        .err_syndrome_o(rd_err_syndrome[port]),
        .wb_valid_o    (rd_wb_valid[port]),
        .wb_data_o     (rd_wb_data[port]),
        .checks_o      (rd_checks[port]),
        .done_o        (rd_done[port])
    );

    for (genvar half = 0; half < 2; half++) begin : gen_write_hit
      assign rd_ac1_hit[port][half] = written(
          grant, req_store, req_bank, req_row, req_bank[ReqRead+port][half], row
      );
      assign rd_ac2_hit[port][half] = written(
          grant, req_store, req_bank, req_row, rd_ac2_bank[port][half], rd_ac2_row[port]
      );
      assign rd_write_hit[port][half] = written(
          grant, req_store, req_bank, req_row, rd_err_bank[port][half], rd_err_row[port]
      );
    end

    always_comb begin
      rd_need[port] = '0;
      for (int unsigned half = 0; half < 2; half++) begin
        if (req_valid[ReqRead+port][half]) begin
          rd_need[port][req_bank[ReqRead+port][half]] = 1'b1;
        end
      end
    end

    assign rd_pending[port] = |req_valid[ReqRead+port];
    assign req_row[ReqRead+port] = row;
    assign req_write[ReqRead+port] = 1'b0;
    assign req_code[ReqRead+port] = '0;
    assign req_block[ReqRead+port] = !read_gate[Core] || read_hold ||
        |(rd_need[port] & cross_block[Core]);
  end

  for (genvar core = 0; core < CORES; core++) begin : gen_ac1_hold
    assign rdata_b_o[core] = rdata[ReadPorts*core];
    assign rdata_c_o[core] = rdata[ReadPorts*core+1];
    assign rdata_d_o[core] = rdata[ReadPorts*core+2];
    assign ac1_hold_o[core] = |(rd_pending[ReadPorts*core+:ReadPorts] &
                                ~grant[ReqRead+ReadPorts*core+:ReadPorts]);
  end

  // ---------------------------------------------------------------------------
  // CROSS-CORE ORDER
  // ---------------------------------------------------------------------------
  // The other core's part of each hold comes from the registered bank vectors of AC1 and W,
  // the port and store flops of this unit and the flops of the cross-core order, never from
  // the other core's request ports.
  if (CORES == 1) begin : gen_one_core
    logic unused_banks;

    assign unused_banks = ^{banks_i, rd_done};
    assign cross_block  = '0;
    assign w_store_lost = '0;
  end else begin : gen_cross
    logic [CORES-1:0] read_lost;
    logic [CORES-1:0] forced;
    logic unused_cross;

    hii_dmem_cross #(
        .BANKS(BANKS)
    ) u_cross (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .banks_i     (banks_i),
        .read_done_i (rd_done),
        .store_done_i(wr_done_q),
        .read_valid_i(ac1_valid_i),
        .read_clear_i(ac1_advance_i | flush_i),
        .read_need_i (rd_need),
        .store_need_i(wr_need),
        .block_o     (cross_block),
        .read_lost_o (read_lost),
        .store_lost_o(w_store_lost),
        .forced_o    (forced)
    );

    // Only core 0's reads share the event queue with DMA and debug
    assign unused_cross = ^{read_lost, forced, rd_checks[Reads-1:ReadPorts]};
  end

  // ---------------------------------------------------------------------------
  // DMA AND DEBUG
  // ---------------------------------------------------------------------------
  localparam int unsigned FreeWidth = $clog2(EventDepth + 1);

  logic [1:0][1:0] ext_valid;  // [slot][half], slot 0 forced
  logic [1:0][BankWidth-1:0] ext_bank;
  logic [RowWidth-1:0] ext_row;
  logic ext_write;
  logic [1:0][CodeWidth-1:0] ext_code;
  logic [1:0] ext_block;
  logic [1:0][BankWidth-1:0] ext_read_bank;
  logic [RowWidth-1:0] ext_read_row;
  logic [1:0] ext_read_hit;
  logic [1:0] ext_hit;
  logic [1:0] ext_err_valid;
  logic [1:0] ext_err_uncorr;
  logic [1:0][BankWidth-1:0] ext_err_bank;
  logic [RowWidth-1:0] ext_err_row;
  logic [1:0][CheckWidth-1:0] ext_err_syndrome;
  logic [1:0] ext_wb_valid;
  logic [1:0][DataWidth-1:0] ext_wb_data;
  logic scrub_reading;
  logic ev_valid;
  logic [FreeWidth-1:0] ev_free;

  hii_dmem_dma #(
      .BANKS        (BANKS),
      .ADDR_WIDTH   (AddrWidth),
      .READ_PORTS   (ReadPorts),
      .STORES       (Stores),
      .EVENT_DEPTH  (EventDepth),
      .EVENT_RESERVE(EventReserve)
  ) u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ext_req_i      (ext_req_i),
      .ext_ready_o    (ext_ready_o),
      .ext_rsp_o      (ext_rsp_o),
      .ext_keep_i     (ext_keep_i),
      .force_o        (ext_force),
      .read_hold_o    (read_hold),
      .read_gate_i    (read_gate[0]),
      .req_valid_o    (ext_valid),
      .req_bank_o     (ext_bank),
      .req_row_o      (ext_row),
      .req_write_o    (ext_write),
      .req_code_o     (ext_code),
      .req_block_o    (ext_block),
      .grant_i        ({grant[ReqExt], grant[ReqExtForced]}),
      .w_banks_i      (wr_banks),
      .w_pending_i    (wr_pending),
      .w_bank_i       (req_bank[ReqE+:Stores]),
      .w_row_i        (req_row[ReqE+:Stores]),
      .w_drop_o       (wr_drop),
      .sram_rdata_i   (sram_rdata),
      .read_bank_o    (ext_read_bank),
      .read_row_o     (ext_read_row),
      .read_hit_i     (ext_read_hit),
      .check_hit_i    (ext_hit),
      .err_valid_o    (ext_err_valid),
      .err_uncorr_o   (ext_err_uncorr),
      .err_bank_o     (ext_err_bank),
      .err_row_o      (ext_err_row),
      .err_syndrome_o (ext_err_syndrome),
      .wb_valid_o     (ext_wb_valid),
      .wb_data_o      (ext_wb_data),
      .read_checks_i  (rd_checks[ReadPorts-1:0]),
      .scrub_reading_i(scrub_reading),
      .event_free_i   (ev_free),
      .event_valid_i  (ev_valid)
  );

  for (genvar slot = 0; slot < 2; slot++) begin : gen_ext_req
    localparam int unsigned Req = slot == 0 ? ReqExtForced : ReqExt;

    assign req_valid[Req] = ext_valid[slot];
    assign req_bank[Req]  = ext_bank;
    assign req_row[Req]   = ext_row;
    assign req_write[Req] = ext_write;
    assign req_code[Req]  = ext_code;
    assign req_block[Req] = ext_block[slot];
  end

  for (genvar half = 0; half < 2; half++) begin : gen_ext_hit
    assign ext_read_hit[half] = written(
        grant, req_store, req_bank, req_row, ext_read_bank[half], ext_read_row
    );
    assign ext_hit[half] = written(
        grant, req_store, req_bank, req_row, ext_err_bank[half], ext_err_row
    );
  end

  // ---------------------------------------------------------------------------
  // WRITE-BACK
  // ---------------------------------------------------------------------------
  localparam int unsigned WbSources = 2 * Reads + 2;

  logic [WbSources-1:0] wb_push;
  logic [WbSources-1:0][BankWidth-1:0] wb_push_bank;
  logic [WbSources-1:0][RowWidth-1:0] wb_push_row;
  logic [WbSources-1:0][DataWidth-1:0] wb_push_data;
  logic [WbDepth-1:0] wb_valid;
  logic [WbDepth-1:0][BankWidth-1:0] wb_bank;
  logic [WbDepth-1:0][RowWidth-1:0] wb_row;
  logic [WbDepth-1:0][CodeWidth-1:0] wb_code;
  logic [WbDepth-1:0] wb_hit;
  logic wb_drop;

  always_comb begin
    for (int unsigned port = 0; port < Reads; port++) begin
      for (int unsigned half = 0; half < 2; half++) begin
        wb_push[2*port+half]      = rd_wb_valid[port][half];
        wb_push_bank[2*port+half] = rd_err_bank[port][half];
        wb_push_row[2*port+half]  = rd_err_row[port];
        wb_push_data[2*port+half] = rd_wb_data[port][half];
      end
    end
    for (int unsigned half = 0; half < 2; half++) begin
      wb_push[2*Reads+half]      = ext_wb_valid[half];
      wb_push_bank[2*Reads+half] = ext_err_bank[half];
      wb_push_row[2*Reads+half]  = ext_err_row;
      wb_push_data[2*Reads+half] = ext_wb_data[half];
    end
  end

  hii_dmem_wb #(
      .BANKS     (BANKS),
      .ADDR_WIDTH(AddrWidth),
      .DEPTH     (WbDepth),
      .SOURCES   (WbSources)
  ) u_wb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (wb_push),
      .push_bank_i(wb_push_bank),
      .push_row_i (wb_push_row),
      .push_data_i(wb_push_data),
      .drop_o     (wb_drop),
      .req_valid_o(wb_valid),
      .req_bank_o (wb_bank),
      .req_row_o  (wb_row),
      .req_code_o (wb_code),
      .grant_i    (grant[ReqWb+:WbDepth]),
      .hit_i      (wb_hit)
  );

  for (genvar entry = 0; entry < WbDepth; entry++) begin : gen_wb_req
    assign wb_hit[entry] = written(
        grant, req_store, req_bank, req_row, wb_bank[entry], wb_row[entry]
    );
    assign req_valid[ReqWb+entry] = {1'b0, wb_valid[entry]};
    assign req_bank[ReqWb+entry] = {wb_bank[entry], wb_bank[entry]};
    assign req_row[ReqWb+entry] = wb_row[entry];
    assign req_write[ReqWb+entry] = 1'b1;
    assign req_code[ReqWb+entry] = {wb_code[entry], wb_code[entry]};
    assign req_block[ReqWb+entry] = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // SCRUBBER
  // ---------------------------------------------------------------------------
  logic scrub_valid;
  logic scrub_write;
  logic [BankWidth-1:0] scrub_bank;
  logic [RowWidth-1:0] scrub_row;
  logic [CodeWidth-1:0] scrub_code;
  logic scrub_hit;
  logic scrub_err_valid;
  logic scrub_err_uncorr;
  logic [BankWidth-1:0] scrub_err_bank;
  logic [RowWidth-1:0] scrub_err_row;
  logic [CheckWidth-1:0] scrub_err_syndrome;

  hii_dmem_scrub #(
      .BANKS     (BANKS),
      .ADDR_WIDTH(AddrWidth),
      .CORES     (CORES)
  ) u_scrub (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mmr_req_i      (mmr_req_i),
      .mmr_rsp_o      (mmr_rsp_o),
      .itcm_scrub_en_o(itcm_scrub_en_o),
      .read_gate_i    (read_gate[0] && !read_hold),
      .req_valid_o    (scrub_valid),
      .req_write_o    (scrub_write),
      .req_bank_o     (scrub_bank),
      .req_row_o      (scrub_row),
      .req_code_o     (scrub_code),
      .grant_i        (grant[ReqScrub]),
      .hit_i          (scrub_hit),
      .sram_rdata_i   (sram_rdata),
      .reading_o      (scrub_reading),
      .cfg_event_o    (cfg_event_o),
      .err_valid_o    (scrub_err_valid),
      .err_uncorr_o   (scrub_err_uncorr),
      .err_bank_o     (scrub_err_bank),
      .err_row_o      (scrub_err_row),
      .err_syndrome_o (scrub_err_syndrome)
  );

  assign scrub_hit = written(grant, req_store, req_bank, req_row, scrub_bank, scrub_row);

  assign req_valid[ReqScrub] = {1'b0, scrub_valid};
  assign req_bank[ReqScrub] = {scrub_bank, scrub_bank};
  assign req_row[ReqScrub] = scrub_row;
  assign req_write[ReqScrub] = scrub_write;
  assign req_code[ReqScrub] = {scrub_code, scrub_code};
  assign req_block[ReqScrub] = 1'b0;

  // ---------------------------------------------------------------------------
  // ERROR EVENTS
  // ---------------------------------------------------------------------------
  hii_dmem_events #(
      .BANKS        (BANKS),
      .ADDR_WIDTH   (AddrWidth),
      .CORES        (CORES),
      .READ_PORTS   (ReadPorts),
      .EVENT_DEPTH  (EventDepth),
      .EVENT_RESERVE(EventReserve)
  ) u_events (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .rd_err_valid_i      (rd_err_valid),
      .rd_err_uncorr_i     (rd_err_uncorr),
      .rd_err_bank_i       (rd_err_bank),
      .rd_err_row_i        (rd_err_row),
      .rd_err_syndrome_i   (rd_err_syndrome),
      .ext_err_valid_i     (ext_err_valid),
      .ext_err_uncorr_i    (ext_err_uncorr),
      .ext_err_bank_i      (ext_err_bank),
      .ext_err_row_i       (ext_err_row),
      .ext_err_syndrome_i  (ext_err_syndrome),
      .scrub_err_valid_i   (scrub_err_valid),
      .scrub_err_uncorr_i  (scrub_err_uncorr),
      .scrub_err_bank_i    (scrub_err_bank),
      .scrub_err_row_i     (scrub_err_row),
      .scrub_err_syndrome_i(scrub_err_syndrome),
      .read_gate_o         (read_gate),
      .valid_o             (ev_valid),
      .free_o              (ev_free),
      .err_event_o         (err_event_o)
  );

  // ---------------------------------------------------------------------------
  // INVARIANTS
  // ---------------------------------------------------------------------------
  `HII_ASSERT_INIT(BanksSupported_A, BANKS == 8 || BANKS == 16)
  `HII_ASSERT_INIT(
      SizeSupported_A,
      DTCM_WORDS >= 8192 && DTCM_WORDS <= 32768 && (DTCM_WORDS & (DTCM_WORDS - 1)) == 0)
  for (genvar core = 0; core < CORES; core++) begin : gen_w_check
    `HII_ASSERT(SplitTakesTwoCycles_A,
                w_split_hold[core] && !w_store_lost[core] |=> !w_split_hold[core], clk_i, rst_ni)
    `HII_ASSERT(WritesStableWhileHeld_A,
                w_hold_o[core] |=> $stable(wr_e_i[core]) && $stable(wr_f_i[core]), clk_i, rst_ni)
`ifndef SYNTHESIS
    `HII_ASSERT(WritesDoneOnLeave_A,
                !w_hold_o[core] |-> (wr_pending[2*core+:2] & ~wr_taken[2*core+:2]) == '0, clk_i,
                rst_ni)
    `HII_ASSERT(NoStoreWhileForced_A,
                w_force_hold[core] |-> wr_taken[2*core+:2] == wr_drop[2*core+:2], clk_i, rst_ni)
`endif
  end

`ifndef SYNTHESIS
  // write checks by requester agree with the banks
  logic [BANKS-1:0] write_en;
  logic [Reads-1:0][2:0][1:0] rd_hit;  // [port][stage][half], stages AC1, AC2 and R
  logic [Reads-1:0][2:0][1:0] rd_bank_hit;
  logic [Reads-1:0][2:0] rd_known;
  logic [1:0][1:0] ext_bank_hit;  // [stage][half], stages read and check
  logic [1:0] ext_known;
  logic [WbDepth-1:0] wb_bank_hit;
  logic scrub_bank_hit;

  function automatic logic bank_written(
      input logic [BANKS-1:0] enable, input logic [BANKS-1:0][RowWidth-1:0] bank_row,
      input logic [BankWidth-1:0] word_bank, input logic [RowWidth-1:0] word_row);
    return enable[word_bank] && bank_row[word_bank] == word_row;
  endfunction

  assign write_en = sram_req & sram_we;

  for (genvar port = 0; port < Reads; port++) begin : gen_rd_hit_check
    assign rd_hit[port] = {rd_write_hit[port], rd_ac2_hit[port], rd_ac1_hit[port]};
    assign rd_known[port][0] = !$isunknown({req_bank[ReqRead+port], req_row[ReqRead+port]});
    assign rd_known[port][1] = !$isunknown({rd_ac2_bank[port], rd_ac2_row[port]});
    assign rd_known[port][2] = !$isunknown({rd_err_bank[port], rd_err_row[port]});
    for (genvar half = 0; half < 2; half++) begin : gen_half
      assign rd_bank_hit[port][0][half] = bank_written(
          write_en, sram_addr, req_bank[ReqRead+port][half], req_row[ReqRead+port]
      );
      assign rd_bank_hit[port][1][half] = bank_written(
          write_en, sram_addr, rd_ac2_bank[port][half], rd_ac2_row[port]
      );
      assign rd_bank_hit[port][2][half] = bank_written(
          write_en, sram_addr, rd_err_bank[port][half], rd_err_row[port]
      );
    end
    for (genvar stage = 0; stage < 3; stage++) begin : gen_stage
      `HII_ASSERT(ReadHitMatchesBanks_A,
                  rd_known[port][stage] |-> rd_hit[port][stage] == rd_bank_hit[port][stage], clk_i,
                  rst_ni)
    end
  end

  for (genvar half = 0; half < 2; half++) begin : gen_ext_hit_check
    assign ext_bank_hit[0][half] = bank_written(
        write_en, sram_addr, ext_read_bank[half], ext_read_row
    );
    assign ext_bank_hit[1][half] = bank_written(
        write_en, sram_addr, ext_err_bank[half], ext_err_row
    );
  end

  assign ext_known[0] = !$isunknown({ext_read_bank, ext_read_row});
  assign ext_known[1] = !$isunknown({ext_err_bank, ext_err_row});

  `HII_ASSERT(ExtReadHitMatchesBanks_A, ext_known[0] |-> ext_read_hit == ext_bank_hit[0], clk_i,
              rst_ni)
  `HII_ASSERT(ExtCheckHitMatchesBanks_A, ext_known[1] |-> ext_hit == ext_bank_hit[1], clk_i, rst_ni)

  for (genvar entry = 0; entry < WbDepth; entry++) begin : gen_wb_hit_check
    assign wb_bank_hit[entry] = bank_written(write_en, sram_addr, wb_bank[entry], wb_row[entry]);

    `HII_ASSERT(
        WriteBackHitMatchesBanks_A,
        !$isunknown({wb_bank[entry], wb_row[entry]}) |-> wb_hit[entry] == wb_bank_hit[entry], clk_i,
        rst_ni)
  end

  assign scrub_bank_hit = bank_written(write_en, sram_addr, scrub_bank, scrub_row);

  `HII_ASSERT(ScrubHitMatchesBanks_A, scrub_hit == scrub_bank_hit, clk_i, rst_ni)
`endif
  `HII_ASSERT_KNOWN(HoldKnown_A, {ac1_hold_o, w_hold_o, ext_ready_o}, clk_i, rst_ni)
  `HII_COVER(WriteBackDropped_C, wb_drop, clk_i, rst_ni)

endmodule
