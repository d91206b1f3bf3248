// Proof harness of the DTCM: DMA and debug progress and ordering against a free core.
module formal_dmem #(
    parameter int unsigned DTCM_WORDS = 8192,
    parameter int unsigned BANKS = 8,
    parameter bit CORE_STORES = 1'b1,  // the core may store in W
    parameter int unsigned CHECK = 0  // 0 progress, 1 store order, 2 responses, 3 covers, 4 split
) (
    input logic               clk_i,
    input logic               rst_ni,
    input hii_pkg::dm_read_t  rd_b_i,
    input hii_pkg::dm_read_t  rd_c_i,
    input hii_pkg::dm_read_t  rd_d_i,
    input logic               ac1_valid_i,
    input logic               ac1_advance_i,
    input logic               ac2_advance_i,
    input logic               r_advance_i,
    input logic               flush_i,
    input hii_pkg::dm_write_t wr_e_i,
    input hii_pkg::dm_write_t wr_f_i,
    input hii_pkg::tcm_req_t  ext_req_i,
    input logic               ext_keep_i,
    input hii_pkg::mmr_req_t  mmr_req_i
);

  import hii_pkg::*;

  localparam int unsigned AddrWidth = $clog2(DTCM_WORDS);
  localparam int unsigned StarveLimit = 8;  // Requests that meet: DMA or debug against the core

  logic ac1_hold;
  logic w_hold;
  logic w_force;  // not yet in the properties, which predate the forced W hold
  logic ext_ready;
  tcm_rsp_t ext_rsp;
  dm_rdata_t rdata_b, rdata_c, rdata_d;
  mmr_rsp_t mmr_rsp;
  logic itcm_scrub_en;
  err_event_t err_event;

  hii_dmem #(
      .DTCM_WORDS(DTCM_WORDS),
      .BANKS     (BANKS)
  ) u_dmem (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_b_i         (rd_b_i),
      .rd_c_i         (rd_c_i),
      .rd_d_i         (rd_d_i),
      .ac1_valid_i    (ac1_valid_i),
      .ac1_advance_i  (ac1_advance_i),
      .ac1_hold_o     (ac1_hold),
      .ac2_advance_i  (ac2_advance_i),
      .r_advance_i    (r_advance_i),
      .flush_i        (flush_i),
      .rdata_b_o      (rdata_b),
      .rdata_c_o      (rdata_c),
      .rdata_d_o      (rdata_d),
      .wr_e_i         (wr_e_i),
      .wr_f_i         (wr_f_i),
      .w_hold_o       (w_hold),
      .w_force_o      (w_force),
      .ext_req_i      (ext_req_i),
      .ext_ready_o    (ext_ready),
      .ext_rsp_o      (ext_rsp),
      .ext_keep_i     (ext_keep_i),
      .mmr_req_i      (mmr_req_i),
      .mmr_rsp_o      (mmr_rsp),
      .itcm_scrub_en_o(itcm_scrub_en),
      .err_event_o    (err_event)
  );

  // MONITOR STATE
  // waited: cycles the current DMA or debug request has been refused.
  // accepted: requests accepted one and two cycles ago.
  logic [3:0] waited_q;
  logic [1:0] accepted_q;
  logic w_second_q;  // W holds the same packet as in the cycle before
  hii_pkg::dm_write_t wr_e_q, wr_f_q;
  hii_pkg::tcm_req_t ext_req_q;
  logic ext_waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q      <= '0;
      accepted_q    <= '0;
      w_second_q    <= 1'b0;
      ext_waiting_q <= 1'b0;
      ext_req_q     <= '0;
      wr_e_q        <= '0;
      wr_f_q        <= '0;
    end else begin
      if (ext_req_i.valid && !ext_ready) begin
        waited_q <= waited_q + 4'd1;
      end else begin
        waited_q <= '0;
      end
      accepted_q    <= {accepted_q[0], ext_req_i.valid && ext_ready};
      w_second_q    <= w_hold;
      ext_waiting_q <= ext_req_i.valid && !ext_ready;
      ext_req_q     <= ext_req_i;
      wr_e_q        <= wr_e_i;
      wr_f_q        <= wr_f_i;
    end
  end

  // WORDS OF ONE ACCESS
  // A DMA write changes a half only with both of its strobes, and nothing when
  // a half has one strobe or the address is past the DTCM.
  function automatic logic [1:0] store_hits(input hii_pkg::dm_write_t store,
                                            input hii_pkg::tcm_req_t ext);
    logic [AddrWidth-1:0] word;
    logic [1:0] hits;
    word = store.addr[AddrWidth-1:0];
    hits = '0;
    for (int unsigned half = 0; half < 2; half++) begin
      logic [AddrWidth-1:0] ext_word;
      ext_word = {ext.addr[AddrWidth-1:1], 1'(half)};
      if (store.valid && ext.valid && ext.write && &ext.strb[2*half+:2] &&
          !(^ext.strb[1:0]) && !(^ext.strb[3:2]) && ext.addr[23:AddrWidth] == '0) begin
        hits[half] = store.wide ? word[AddrWidth-1:1] == ext_word[AddrWidth-1:1] : word == ext_word;
      end
    end
    return hits;
  endfunction

  logic dma_over_store;

  // A DMA write accepted over a core store of the same word that W has not
  // written yet. E is written in the first W cycle of its packet, so only F can
  // still wait in the second.
  assign dma_over_store = ext_req_i.valid && ext_ready && (|store_hits(
      wr_f_i, ext_req_i
  ) || !w_second_q && |store_hits(
      wr_e_i, ext_req_i
  ));

  // SPLIT STORES
  // Bank, row and code of each word that E and F write, from the address map
  // of the DTCM. A wide store writes the even and the odd bank of its row.
  localparam int unsigned BankWidth = $clog2(BANKS);
  localparam int unsigned RowWidth = AddrWidth - BankWidth;
  localparam int unsigned CodeWidth = hii_pkg::WordWidth + hii_pkg::DmemCheckWidth;

  logic [1:0][1:0] store_word;  // [port][half]: the half is written
  logic [1:0][1:0][BankWidth-1:0] store_bank;
  logic [1:0][RowWidth-1:0] store_row;
  logic [1:0][1:0][CodeWidth-1:0] store_code;
  logic [1:0][1:0] store_landed;  // the bank takes that word this cycle
  logic stores_meet;

  for (genvar port = 0; port < 2; port++) begin : gen_store
    hii_pkg::dm_write_t store;
    logic [AddrWidth-1:0] addr;

    assign store = port == 0 ? wr_e_i : wr_f_i;
    assign addr = store.addr[AddrWidth-1:0];
    assign store_row[port] = addr[RowWidth:1];
    assign store_word[port][0] = store.valid;
    assign store_word[port][1] = store.valid && store.wide;
    assign store_bank[port][0] = {addr[AddrWidth-1:RowWidth+1], addr[0] && !store.wide};
    assign store_bank[port][1] = {addr[AddrWidth-1:RowWidth+1], 1'b1};

    for (genvar half = 0; half < 2; half++) begin : gen_half
      hii_secded_enc #(
          .DATA_WIDTH (hii_pkg::WordWidth),
          .CHECK_WIDTH(hii_pkg::DmemCheckWidth)
      ) u_enc (
          .data_i(store.data[16*half+:16]),
          .code_o(store_code[port][half])
      );

      assign store_landed[port][half] = u_dmem.sram_req[store_bank[port][half]] &&
          u_dmem.sram_we[store_bank[port][half]] &&
          u_dmem.sram_addr[store_bank[port][half]] == store_row[port] &&
          u_dmem.sram_wdata[store_bank[port][half]] == store_code[port][half];
    end
  end

  always_comb begin
    stores_meet = 1'b0;
    for (int unsigned first = 0; first < 2; first++) begin
      for (int unsigned second = 0; second < 2; second++) begin
        if (store_word[0][first] && store_word[1][second] &&
            store_bank[0][first] == store_bank[1][second]) begin
          stores_meet = 1'b1;
        end
      end
    end
  end

  // PROPERTIES
`ifdef FORMAL
  logic started_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always @(posedge clk_i) begin
    // reset in the first cycle only
    assume (rst_ni == started_q);
    if (started_q) begin
      // W keeps its stores while held
      if (w_second_q) begin
        assume (wr_e_i == wr_e_q && wr_f_i == wr_f_q);
      end
      if (!CORE_STORES) begin
        assume (!wr_e_i.valid && !wr_f_i.valid);
      end
      // a refused request keeps asking, unchanged
      if (ext_waiting_q) begin
        assume (ext_req_i == ext_req_q);
      end
    end
    if (started_q && rst_ni) begin
      if (CHECK == 0) begin
        assert (waited_q < 4'(StarveLimit) || !ext_req_i.valid || ext_ready);
      end
      if (CHECK == 1) begin
        assert (!dma_over_store);
      end
      if (CHECK == 2) begin
        assert (!ext_ready || ext_req_i.valid);
        assert (ext_rsp.valid == accepted_q[1]);
      end
      // two stores of one packet on one bank take two W cycles, E first
      if (CHECK == 4) begin
        if (!w_second_q) begin
          assert (w_hold == stores_meet);
          assert ((store_landed[0] & store_word[0]) == store_word[0]);
          if (!stores_meet) begin
            assert ((store_landed[1] & store_word[1]) == store_word[1]);
          end
        end else begin
          assert (!w_hold);
          assert ((store_landed[1] & store_word[1]) == store_word[1]);
        end
      end
      if (CHECK == 3) begin
        cover (waited_q == 4'(StarveLimit) && ext_req_i.valid && ext_ready);
        cover (waited_q == 4'd15 && ext_req_i.valid && !ext_ready);
        cover (w_second_q && stores_meet && |(store_landed[1] & store_word[1]));
      end
    end
  end
`endif

endmodule
