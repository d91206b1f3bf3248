// Proof harness of the DTCM: DMA and debug progress and ordering against a free core.
module formal_dmem #(
    parameter int unsigned DTCM_WORDS = 8192,
    parameter int unsigned BANKS = 8,
    parameter bit CORE_STORES = 1'b1,  // the core may store in W
    parameter bit UPSETS = 1'b0,  // words read from the banks may hold flipped bits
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
  logic w_force;
  logic ext_ready;
  tcm_rsp_t ext_rsp;
  dm_rdata_t rdata_b, rdata_c, rdata_d;
  mmr_rsp_t mmr_rsp;
  logic itcm_scrub_en;
  err_event_t err_event;

  hii_pkg::err_event_t unused_scrub_cfg_event;

  hii_dmem #(
      .DTCM_WORDS(DTCM_WORDS),
      .BANKS     (BANKS)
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
      .err_event_o    (err_event),
      .cfg_event_o    (unused_scrub_cfg_event)
  );

  // WORDS OF THE W STORES
  // Bank, row, word and code of each word that E and F write, from the address
  // map of the DTCM. A wide store writes the even and the odd bank of its row.
  localparam int unsigned BankWidth = $clog2(BANKS);
  localparam int unsigned RowWidth = AddrWidth - BankWidth;
  localparam int unsigned CodeWidth = hii_pkg::WordWidth + hii_pkg::DmemCheckWidth;

  logic [1:0][1:0] store_word;  // [port][half]: the half is written
  logic [1:0][1:0][AddrWidth-1:0] store_addr;
  logic [1:0][1:0][BankWidth-1:0] store_bank;
  logic [1:0][RowWidth-1:0] store_row;
  logic [1:0][1:0][CodeWidth-1:0] store_code;
  logic [1:0][1:0] store_landed;  // the bank takes that word this cycle
  logic [1:0][1:0] ext_on_store;  // an accepted DMA write covers that word
  logic [1:0][1:0][CodeWidth-1:0] ext_code_on_store;
  logic [1:0][CodeWidth-1:0] ext_code;
  logic [1:0] ext_half;  // the DMA write changes that half
  logic [BANKS-1:0] ext_banks;
  logic ext_write;
  logic stores_meet;

  assign ext_write = ext_req_i.valid && ext_req_i.write && ext_req_i.addr[23:AddrWidth] == '0 &&
      !(^ext_req_i.strb[1:0]) && !(^ext_req_i.strb[3:2]);

  for (genvar half = 0; half < 2; half++) begin : gen_ext_half
    assign ext_half[half] = ext_write && &ext_req_i.strb[2*half+:2];

    hii_secded_enc #(
        .DATA_WIDTH (hii_pkg::WordWidth),
        .CHECK_WIDTH(hii_pkg::DmemCheckWidth)
    ) u_enc (
        .data_i(ext_req_i.wdata[16*half+:16]),
        .code_o(ext_code[half])
    );
  end

  always_comb begin
    ext_banks = '0;
    for (int unsigned half = 0; half < 2; half++) begin
      if (ext_half[half]) begin
        ext_banks[{ext_req_i.addr[AddrWidth-1:RowWidth+1], 1'(half)}] = 1'b1;
      end
    end
  end

  for (genvar port = 0; port < 2; port++) begin : gen_store
    hii_pkg::dm_write_t store;
    logic [AddrWidth-1:0] addr;

    assign store = port == 0 ? wr_e_i : wr_f_i;
    assign addr = store.addr[AddrWidth-1:0];
    assign store_row[port] = addr[RowWidth:1];
    assign store_word[port][0] = store.valid;
    assign store_word[port][1] = store.valid && store.wide;
    assign store_addr[port][0] = store.wide ? {addr[AddrWidth-1:1], 1'b0} : addr;
    assign store_addr[port][1] = {addr[AddrWidth-1:1], 1'b1};

    for (genvar half = 0; half < 2; half++) begin : gen_half
      assign store_bank[port][half] = {
        store_addr[port][half][AddrWidth-1:RowWidth+1], store_addr[port][half][0]
      };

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

      // A DMA write changes a half only with both of its strobes
      assign ext_on_store[port][half] = store_word[port][half] && ext_ready &&
          ext_half[store_addr[port][half][0]] &&
          ext_req_i.addr[AddrWidth-1:1] == store_addr[port][half][AddrWidth-1:1];
      assign ext_code_on_store[port][half] = ext_code[store_addr[port][half][0]];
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

  // MONITOR STATE
  // waited: cycles the current DMA or debug request has been refused.
  // accepted: requests accepted one and two cycles ago.
  // landed, overwritten: words of the packet in W written by W, or covered by a
  // DMA write accepted while the packet was in W.
  logic [3:0] waited_q;
  logic [3:0] starved_q;  // starvation count, kept while a request waits behind the one taken
  logic [1:0] accepted_q;
  logic w_held_q;  // W holds the same packet as in the cycle before
  logic split_done_q;  // W has made the first cycle of a split
  logic [1:0][1:0] landed_q;
  logic [1:0][1:0] overwritten_q;
  logic [1:0][1:0][CodeWidth-1:0] overwrite_code_q;
  hii_pkg::dm_write_t wr_e_q, wr_f_q;
  hii_pkg::tcm_req_t ext_req_q;
  logic ext_waiting_q;

  logic w_store;
  logic w_forced;
  logic [1:0][1:0] store_pending;
  logic [1:0][1:0] store_due;  // words W must still write itself
  logic [1:0][1:0] ext_over_store;
  logic [1:0][1:0] w_written;  // written by W, not by the DMA write

  assign w_store = wr_e_i.valid || wr_f_i.valid;
  assign w_forced = w_force && w_store;
  assign store_pending = store_word & ~landed_q & ~overwritten_q;
  assign store_due = store_word & ~overwritten_q;
  assign ext_over_store = ext_on_store & store_pending;
  assign w_written = store_landed & store_word & ~ext_on_store;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q         <= '0;
      starved_q        <= '0;
      accepted_q       <= '0;
      w_held_q         <= 1'b0;
      split_done_q     <= 1'b0;
      landed_q         <= '0;
      overwritten_q    <= '0;
      overwrite_code_q <= '0;
      ext_waiting_q    <= 1'b0;
      ext_req_q        <= '0;
      wr_e_q           <= '0;
      wr_f_q           <= '0;
    end else begin
      if (ext_req_i.valid && !ext_ready) begin
        waited_q <= waited_q + 4'd1;
      end else begin
        waited_q <= '0;
      end
      if (ext_req_i.valid && !ext_ready) begin
        starved_q <= starved_q < 4'(StarveLimit) ? starved_q + 4'd1 : starved_q;
      end else if (!ext_keep_i) begin
        starved_q <= '0;
      end
      accepted_q <= {accepted_q[0], ext_req_i.valid && ext_ready};
      w_held_q   <= w_hold;
      if (w_hold) begin
        split_done_q  <= split_done_q || !w_forced;
        landed_q      <= landed_q | (store_landed & store_word);
        overwritten_q <= overwritten_q | ext_on_store;
        for (int unsigned port = 0; port < 2; port++) begin
          for (int unsigned half = 0; half < 2; half++) begin
            if (ext_on_store[port][half]) begin
              overwrite_code_q[port][half] <= ext_code_on_store[port][half];
            end
          end
        end
      end else begin
        split_done_q  <= 1'b0;
        landed_q      <= '0;
        overwritten_q <= '0;
      end
      ext_waiting_q <= ext_req_i.valid && !ext_ready;
      ext_req_q     <= ext_req_i;
      wr_e_q        <= wr_e_i;
      wr_f_q        <= wr_f_i;
    end
  end

  // STORE ORDER
  // A store of the packet in W lands over a DMA value accepted after it, or a
  // DMA write that is not forced is taken on a bank of a store not yet written.
  logic store_after_dma;
  logic ext_in_w;

  always_comb begin
    store_after_dma = 1'b0;
    for (int unsigned port = 0; port < 2; port++) begin
      for (int unsigned half = 0; half < 2; half++) begin
        if (overwritten_q[port][half] && w_written[port][half] &&
            store_code[port][half] != overwrite_code_q[port][half]) begin
          store_after_dma = 1'b1;
        end
      end
    end
  end

  always_comb begin
    ext_in_w = 1'b0;
    for (int unsigned port = 0; port < 2; port++) begin
      for (int unsigned half = 0; half < 2; half++) begin
        if (store_pending[port][half] && ext_banks[store_bank[port][half]]) begin
          ext_in_w = 1'b1;
        end
      end
    end
    ext_in_w = ext_in_w && ext_ready && !w_force;
  end

  // PROPERTIES
`ifdef FORMAL
  // DECODED WORDS
  // Data and syndrome at every SECDED decoder of the DTCM: two words of each read port, two of
  // the DMA and debug port and the scrubber's word
  localparam int unsigned Decoders = 2 * 3 + 2 + 1;

  logic [Decoders-1:0][hii_pkg::WordWidth-1:0] decoded_data;
  logic [Decoders-1:0][hii_pkg::DmemCheckWidth-1:0] decoded_syndrome;

  for (genvar half = 0; half < 2; half++) begin : gen_decoded
    for (genvar port = 0; port < 3; port++) begin : gen_port
      assign decoded_data[2*port+half] =
          u_dmem.gen_rd[port].u_port.gen_dec[half].u_dec.code_i[hii_pkg::WordWidth-1:0];
      assign decoded_syndrome[2*port+half] =
          u_dmem.gen_rd[port].u_port.gen_dec[half].u_dec.syndrome_o;
    end
    assign decoded_data[6+half] =
        u_dmem.u_dma.gen_ext_dec[half].u_dec.code_i[hii_pkg::WordWidth-1:0];
    assign decoded_syndrome[6+half] = u_dmem.u_dma.gen_ext_dec[half].u_dec.syndrome_o;
  end

  assign decoded_data[8] = u_dmem.u_scrub.u_dec.code_i[hii_pkg::WordWidth-1:0];
  assign decoded_syndrome[8] = u_dmem.u_scrub.u_dec.syndrome_o;

  logic started_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always @(posedge clk_i) begin
    // reset in the first cycle only
    assume (rst_ni == started_q);
    // Without upsets no decoder finds an error, as when every word read is a codeword. With
    // them, decoded words hold zero data and free check bits, which reach every syndrome,
    // since only the decoder's verdict matters to these properties.
    if (!UPSETS) begin
      assume (decoded_syndrome == '0);
    end else begin
      assume (decoded_data == '0);
    end
    if (started_q) begin
      // W keeps its stores while held
      if (w_held_q) begin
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
      // the core store is written first and the DMA value is kept, and a DMA
      // write that is not forced waits for the W stores on its banks
      if (CHECK == 1) begin
        assert (!store_after_dma);
        assert (!ext_in_w);
      end
      if (CHECK == 2) begin
        assert (!ext_ready || ext_req_i.valid);
        assert (ext_rsp.valid == accepted_q[1]);
      end
      // a forced cycle holds W and writes no W store; otherwise two stores of
      // one packet on one bank take two W cycles, E first
      if (CHECK == 4) begin
        if (w_force) begin
          assert (starved_q == 4'(StarveLimit));
          assert (w_hold == w_store);
          assert (w_written == '0);
        end else if (!split_done_q) begin
          assert (w_hold == stores_meet);
          assert ((store_landed[0] & store_due[0]) == store_due[0]);
          if (!stores_meet) begin
            assert ((store_landed[1] & store_due[1]) == store_due[1]);
          end
        end else begin
          assert (!w_hold);
          assert ((store_landed[1] & store_due[1]) == store_due[1]);
        end
      end
      if (CHECK == 3) begin
        cover (waited_q == 4'(StarveLimit) && ext_req_i.valid && ext_ready);
        cover (w_force && |ext_over_store);
        cover (split_done_q && stores_meet && |(store_landed[1] & store_word[1]));
      end
    end
  end
`endif

endmodule
