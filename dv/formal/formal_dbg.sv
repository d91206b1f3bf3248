// Proof harness of debug and DMA on the DTCM: debug goes first, the DMA request is taken after,
// and every response reaches its owner.
module formal_dbg #(
    parameter int unsigned DTCM_WORDS  = 8192,
    parameter int unsigned BANKS       = 8,
    parameter bit          CORE_STORES = 1'b1,  // the core may store in W
    parameter bit          UPSETS      = 1'b0,  // words read from the banks may hold flipped bits
    parameter int unsigned CHECK       = 0      // 0 order and responses, 1 bounds, 2 covers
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
    input hii_pkg::tcm_req_t  dbg_req_i,
    input hii_pkg::tcm_req_t  dma_req_i,
    input hii_pkg::mmr_req_t  mmr_req_i
);

  import hii_pkg::*;

  localparam int unsigned StarveLimit = 8;  // Requests that meet: DMA or debug against the core
  localparam int unsigned DebugGap = 16;  // core cycles from a debug access to the next request

  logic dbg_ready, dma_ready;
  tcm_rsp_t dbg_rsp, dma_rsp;
  tcm_req_t mem_req;
  logic mem_ready;
  tcm_rsp_t mem_rsp;
  logic mem_keep;
  logic ac1_hold;
  logic w_hold;
  dm_rdata_t rdata_b, rdata_c, rdata_d;
  mmr_rsp_t mmr_rsp;
  logic itcm_scrub_en;
  err_event_t err_event;

  hii_dbg_arb u_dbg_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .dbg_req_i  (dbg_req_i),
      .dbg_ready_o(dbg_ready),
      .dbg_rsp_o  (dbg_rsp),
      .dma_req_i  (dma_req_i),
      .dma_ready_o(dma_ready),
      .dma_rsp_o  (dma_rsp),
      .mem_req_o  (mem_req),
      .mem_ready_i(mem_ready),
      .mem_rsp_i  (mem_rsp),
      .mem_keep_o (mem_keep)
  );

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
      .w_force_o      (),
      .ext_req_i      (mem_req),
      .ext_ready_o    (mem_ready),
      .ext_rsp_o      (mem_rsp),
      .ext_keep_i     (mem_keep),
      .mmr_req_i      (mmr_req_i),
      .mmr_rsp_o      (mmr_rsp),
      .itcm_scrub_en_o(itcm_scrub_en),
      .err_event_o    (err_event),
      .cfg_event_o    (unused_scrub_cfg_event)
  );

  // MONITOR STATE
  // Refused cycles of each waiting request, debug accesses taken while DMA
  // waits, cycles since the last debug access, and who was taken one and two
  // cycles ago.
  logic dbg_take, dma_take;
  logic [4:0] dbg_waited_q, dma_waited_q;
  logic [1:0] dbg_during_q;
  logic [4:0] since_dbg_q;
  logic [1:0] dbg_taken_q, dma_taken_q;

  assign dbg_take = dbg_req_i.valid && dbg_ready;
  assign dma_take = dma_req_i.valid && dma_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_waited_q <= '0;
      dma_waited_q <= '0;
      dbg_during_q <= '0;
      since_dbg_q  <= 5'(DebugGap);
      dbg_taken_q  <= '0;
      dma_taken_q  <= '0;
    end else begin
      dbg_waited_q <= dbg_req_i.valid && !dbg_ready ? dbg_waited_q + 5'd1 : '0;
      dma_waited_q <= dma_req_i.valid && !dma_ready ? dma_waited_q + 5'd1 : '0;
      if (!dma_req_i.valid || dma_ready) begin
        dbg_during_q <= '0;
      end else if (dbg_take && dbg_during_q != '1) begin
        dbg_during_q <= dbg_during_q + 2'd1;
      end
      if (dbg_take) begin
        since_dbg_q <= '0;
      end else if (since_dbg_q != 5'(DebugGap)) begin
        since_dbg_q <= since_dbg_q + 5'd1;
      end
      dbg_taken_q <= {dbg_taken_q[0], dbg_take};
      dma_taken_q <= {dma_taken_q[0], dma_take};
    end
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
  logic w_second_q;
  hii_pkg::dm_write_t wr_e_q, wr_f_q;
  hii_pkg::tcm_req_t dbg_req_q, dma_req_q;
  logic dbg_waiting_q, dma_waiting_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q     <= 1'b1;
    w_second_q    <= w_hold && rst_ni;
    wr_e_q        <= wr_e_i;
    wr_f_q        <= wr_f_i;
    dbg_req_q     <= dbg_req_i;
    dma_req_q     <= dma_req_i;
    dbg_waiting_q <= dbg_req_i.valid && !dbg_ready && rst_ni;
    dma_waiting_q <= dma_req_i.valid && !dma_ready && rst_ni;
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
      // W keeps its stores while held, and a refused request keeps asking,
      // unchanged
      if (w_second_q) begin
        assume (wr_e_i == wr_e_q && wr_f_i == wr_f_q);
      end
      if (!CORE_STORES) begin
        assume (!wr_e_i.valid && !wr_f_i.valid);
      end
      if (dbg_waiting_q) begin
        assume (dbg_req_i == dbg_req_q);
      end
      if (dma_waiting_q) begin
        assume (dma_req_i == dma_req_q);
      end
      // one debug access per command, and a command takes many cycles
      if (since_dbg_q != 5'(DebugGap)) begin
        assume (!dbg_req_i.valid);
      end
    end

    if (started_q && rst_ni) begin
      if (CHECK == 0) begin
        // debug first
        assert (!(dbg_req_i.valid && dma_ready));
        assert (!dbg_ready || dbg_req_i.valid);
        // each response reaches the owner of its request, exactly once
        assert (dbg_rsp.valid == dbg_taken_q[1]);
        assert (dma_rsp.valid == dma_taken_q[1]);
      end
      if (CHECK == 1) begin
        // the starvation bound, for DMA after the debug accesses that went ahead
        assert (!dbg_req_i.valid || dbg_ready || 32'(dbg_waited_q) < StarveLimit);
        assert (!dma_req_i.valid || dma_ready ||
                32'(dma_waited_q) < StarveLimit + 32'(dbg_during_q) + 32'(dbg_take));
      end
      if (CHECK == 2) begin
        cover (dma_take && dbg_during_q != '0 && 32'(dma_waited_q) >= StarveLimit);
        cover (dbg_take && dma_req_i.valid && 32'(dma_waited_q) >= StarveLimit);
      end
    end
  end
`endif

endmodule
