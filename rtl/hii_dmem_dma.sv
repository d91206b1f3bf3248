// DTCM DMA and debug port: bank requests, forced cycles, forced-read room and read check.
`include "hii_assert.svh"

module hii_dmem_dma #(
    parameter int unsigned BANKS = 16,
    parameter int unsigned ADDR_WIDTH = 15,
    parameter int unsigned READ_PORTS = 3,
    parameter int unsigned STORES = 2,  // W store ports of every core, E and F of each
    parameter int unsigned EVENT_DEPTH = 28,
    parameter int unsigned EVENT_RESERVE = 25,
    localparam int unsigned BankWidth = $clog2(BANKS),
    localparam int unsigned RowWidth = ADDR_WIDTH - BankWidth,
    localparam int unsigned CodeWidth = hii_pkg::WordWidth + hii_pkg::DmemCheckWidth,
    localparam int unsigned FreeWidth = $clog2(EVENT_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    // DMA and debug
    input hii_pkg::tcm_req_t ext_req_i,
    output logic ext_ready_o,
    output hii_pkg::tcm_rsp_t ext_rsp_o,
    input logic ext_keep_i,  // a request waits behind the one taken
    // forced cycles
    output logic force_o,
    output logic read_hold_o,  // core and scrubber reads wait
    // arbiter, slot 0 forced and slot 1 normal
    input logic read_gate_i,
    output logic [1:0][1:0] req_valid_o,
    output logic [1:0][BankWidth-1:0] req_bank_o,
    output logic [RowWidth-1:0] req_row_o,
    output logic req_write_o,
    output logic [1:0][CodeWidth-1:0] req_code_o,
    output logic [1:0] req_block_o,
    input logic [1:0] grant_i,
    // W stores
    input logic [BANKS-1:0] w_banks_i,
    input logic [STORES-1:0][1:0] w_pending_i,
    input logic [STORES-1:0][1:0][BankWidth-1:0] w_bank_i,
    input logic [STORES-1:0][RowWidth-1:0] w_row_i,
    output logic [STORES-1:0][1:0] w_drop_o,  // overwritten by a forced write in this cycle
    // banks
    input logic [BANKS-1:0][CodeWidth-1:0] sram_rdata_i,
    // granted writes to the words read in the cycle before and to those in the check stage
    output logic [1:0][BankWidth-1:0] read_bank_o,
    output logic [RowWidth-1:0] read_row_o,
    input logic [1:0] read_hit_i,
    input logic [1:0] check_hit_i,
    // check stage
    output logic [1:0] err_valid_o,
    output logic [1:0] err_uncorr_o,
    output logic [1:0][BankWidth-1:0] err_bank_o,
    output logic [RowWidth-1:0] err_row_o,
    output logic [1:0][hii_pkg::DmemCheckWidth-1:0] err_syndrome_o,
    output logic [1:0] wb_valid_o,
    output logic [1:0][hii_pkg::WordWidth-1:0] wb_data_o,
    // event queue
    input logic [READ_PORTS-1:0][1:0] read_checks_i,
    input logic scrub_reading_i,
    input logic [FreeWidth-1:0] event_free_i,
    input logic event_valid_i
);

  localparam int unsigned AddrWidth = ADDR_WIDTH;
  localparam int unsigned DataWidth = hii_pkg::WordWidth;
  localparam int unsigned CheckWidth = hii_pkg::DmemCheckWidth;
  localparam int unsigned AheadWidth = $clog2(EVENT_RESERVE + 1);
  localparam int unsigned StarveLimit = 8;

  // ---------------------------------------------------------------------------
  // REQUEST
  // ---------------------------------------------------------------------------
  // A beat covers the even word (strobes 1:0) and the odd word (strobes 3:2) of one row.
  // A half is written only with both of its strobes; a single byte strobe, or an address
  // past the DTCM, is answered with an error and changes nothing.
  typedef struct packed {
    logic                      read;
    logic                      error;
    logic [1:0][BankWidth-1:0] bank;
    logic [RowWidth-1:0]       row;
  } ext_stage_t;

  logic [AddrWidth-1:1] ext_pair;
  logic [1:0] ext_half;
  logic ext_reject;
  logic ext_no_bank;
  logic ext_accept;
  logic ext_force;
  logic ext_read_room_q;  // the event queue can take a forced read
  logic ext_meets_w;
  logic [BANKS-1:0] ext_banks;
  logic [$clog2(StarveLimit+1)-1:0] starve_q;
  logic [1:0][CodeWidth-1:0] ext_code;
  ext_stage_t ext_new;
  ext_stage_t ext_s1_q;
  ext_stage_t ext_s2_q;
  logic ext_s1_valid_q;
  logic ext_s2_valid_q;
  logic [1:0][CodeWidth-1:0] ext_raw_q;
  logic [1:0] ext_stale_s1_q, ext_stale_s2_q;
  logic [1:0] ext_hit_s1;

  assign ext_pair = ext_req_i.addr[AddrWidth-1:1];
  assign ext_reject = ext_req_i.valid && (
      (|ext_req_i.addr[23:AddrWidth]) ||
      (ext_req_i.write && (^ext_req_i.strb[1:0] || ^ext_req_i.strb[3:2])));
  assign ext_half[0] = !ext_req_i.write || &ext_req_i.strb[1:0];
  assign ext_half[1] = !ext_req_i.write || &ext_req_i.strb[3:2];
  assign ext_no_bank = ext_req_i.valid && (ext_reject || ext_half == 2'b00);
  assign ext_force = 32'(starve_q) >= StarveLimit;
  assign read_hold_o = ext_req_i.valid && 32'(starve_q) + 1 >= StarveLimit;
  assign force_o = ext_force;

  for (genvar half = 0; half < 2; half++) begin : gen_ext_enc
    hii_secded_enc #(
        .DATA_WIDTH (DataWidth),
        .CHECK_WIDTH(CheckWidth)
    ) u_enc (
        .data_i(ext_req_i.wdata[16*half+:16]),
        .code_o(ext_code[half])
    );
  end

  always_comb begin
    ext_banks = '0;
    for (int unsigned half = 0; half < 2; half++) begin
      if (ext_half[half]) begin
        ext_banks[ext_new.bank[half]] = 1'b1;
      end
    end
  end

  // A DMA write stays off every bank of the stores in W until W moves on, so a store that
  // waits behind E is never overtaken on its other bank.
  assign ext_meets_w = ext_req_i.write && |(ext_banks & w_banks_i);

  always_comb begin
    ext_new.read    = !ext_req_i.write;
    ext_new.error   = ext_reject;
    ext_new.bank[0] = {ext_pair[AddrWidth-1:RowWidth+1], 1'b0};
    ext_new.bank[1] = {ext_pair[AddrWidth-1:RowWidth+1], 1'b1};
    ext_new.row     = ext_pair[RowWidth:1];
  end

  // ---------------------------------------------------------------------------
  // ARBITER SLOTS
  // ---------------------------------------------------------------------------
  for (genvar slot = 0; slot < 2; slot++) begin : gen_ext_req
    logic active;

    assign active = ext_req_i.valid && !ext_no_bank && (slot == 0 ? ext_force : !ext_force);
    assign req_valid_o[slot] = {2{active}} & ext_half;
    if (slot == 0) begin : gen_forced
      assign req_block_o[slot] = !ext_req_i.write && !ext_read_room_q;
    end else begin : gen_normal
      assign req_block_o[slot] = !ext_req_i.write && !read_gate_i || ext_meets_w;
    end
  end

  assign req_bank_o  = ext_new.bank;
  assign req_row_o   = ext_new.row;
  assign req_write_o = ext_req_i.write;
  assign req_code_o  = ext_code;

  // A forced write counts as written right after the W stores of its words, which are then
  // not written again, so the DMA value is kept.
  for (genvar port = 0; port < STORES; port++) begin : gen_drop
    for (genvar half = 0; half < 2; half++) begin : gen_half
      assign w_drop_o[port][half] = grant_i[0] && ext_req_i.write &&
          w_pending_i[port][half] && w_row_i[port] == ext_new.row &&
          (ext_half[0] && w_bank_i[port][half] == ext_new.bank[0] ||
           ext_half[1] && w_bank_i[port][half] == ext_new.bank[1]);
    end
  end

  // ---------------------------------------------------------------------------
  // STARVATION COUNT
  // ---------------------------------------------------------------------------
  assign ext_accept  = ext_no_bank || grant_i[0] || grant_i[1];
  assign ext_ready_o = ext_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starve_q <= '0;
    end else if (ext_req_i.valid && !ext_accept) begin
      if (!ext_force) begin
        starve_q <= starve_q + 1'b1;
      end
    end else if (!ext_keep_i) begin
      starve_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // READ CHECK
  // ---------------------------------------------------------------------------
  // Read data one cycle after the grant, decoded in the next one
  assign read_bank_o = ext_s1_q.bank;
  assign read_row_o  = ext_s1_q.row;
  assign ext_hit_s1  = read_hit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_s1_valid_q <= 1'b0;
      ext_s2_valid_q <= 1'b0;
      ext_stale_s1_q <= '0;
      ext_stale_s2_q <= '0;
    end else begin
      ext_s1_valid_q <= ext_accept;
      ext_s2_valid_q <= ext_s1_valid_q;
      ext_stale_s1_q <= '0;
      ext_stale_s2_q <= ext_s1_valid_q ? ext_stale_s1_q | ext_hit_s1 : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    ext_s1_q     <= ext_new;
    ext_s2_q     <= ext_s1_q;
    ext_raw_q[0] <= sram_rdata_i[ext_s1_q.bank[0]];
    ext_raw_q[1] <= sram_rdata_i[ext_s1_q.bank[1]];
  end

  logic [1:0][DataWidth-1:0] ext_data;
  logic [1:0][CheckWidth-1:0] ext_syndrome;
  logic [1:0] ext_single;
  logic [1:0] ext_double;
  logic ext_checked;

  for (genvar half = 0; half < 2; half++) begin : gen_ext_dec
    hii_secded_dec #(
        .DATA_WIDTH (DataWidth),
        .CHECK_WIDTH(CheckWidth)
    ) u_dec (
        .code_i    (ext_raw_q[half]),
        .data_o    (ext_data[half]),
        .syndrome_o(ext_syndrome[half]),
        .single_o  (ext_single[half]),
        .double_o  (ext_double[half])
    );
  end

  assign ext_checked    = ext_s2_valid_q && ext_s2_q.read && !ext_s2_q.error;
  assign err_valid_o    = {2{ext_checked}} & (ext_single | ext_double);
  assign err_uncorr_o   = ext_double;
  assign err_bank_o     = ext_s2_q.bank;
  assign err_row_o      = ext_s2_q.row;
  assign err_syndrome_o = ext_syndrome;
  assign wb_valid_o     = {2{ext_checked}} & ext_single & ~ext_stale_s2_q & ~check_hit_i;
  assign wb_data_o      = ext_data;

  always_comb begin
    ext_rsp_o       = '0;
    ext_rsp_o.valid = ext_s2_valid_q;
    if (ext_checked) begin
      ext_rsp_o.rdata = ext_data;
      ext_rsp_o.error = |ext_double;
    end
    if (ext_s2_valid_q && ext_s2_q.error) begin
      ext_rsp_o.error = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // FORCED READ ROOM
  // ---------------------------------------------------------------------------
  // The room of a forced read is decided a cycle early into a flop, which keeps the read ports'
  // pending checks and the queue count off the bank arbiter. To lose no room in between, core
  // and scrubber reads wait in the cycle after a DMA or debug request has waited 7 cycles and
  // in every forced cycle, also of a write, since a debug read can go ahead of a waiting DMA
  // write or follow a forced access. The room is given only after such a cycle and covers the
  // events of the reads under way (two for every packet or beat, one for the scrubber's word,
  // two for a forced read taken in that cycle) and the forced read's own two.
  logic [AheadWidth-1:0] ev_ahead;

  always_comb begin
    ev_ahead = AheadWidth'(scrub_reading_i);
    for (int unsigned port = 0; port < READ_PORTS; port++) begin
      ev_ahead = ev_ahead + AheadWidth'(2 * read_checks_i[port]);
    end
    if (ext_s1_valid_q && ext_s1_q.read) begin
      ev_ahead = ev_ahead + AheadWidth'(2);
    end
    if (ext_s2_valid_q && ext_s2_q.read) begin
      ev_ahead = ev_ahead + AheadWidth'(2);
    end
    if (ext_force && !ext_req_i.write) begin
      ev_ahead = ev_ahead + AheadWidth'(2);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_read_room_q <= 1'b0;
    end else begin
      ext_read_room_q <= read_hold_o && 32'(event_free_i) + 32'(event_valid_i) >= 32'(ev_ahead) + 2;
    end
  end

  // ---------------------------------------------------------------------------
  // INVARIANTS
  // ---------------------------------------------------------------------------
  `HII_ASSERT_INIT(AheadFits_A, 2 * 3 * READ_PORTS + 3 * 2 + 1 <= EVENT_RESERVE)
`ifndef SYNTHESIS
  logic ext_force_free;  // forced request with room for a read

  assign ext_force_free = ext_force && ext_req_i.valid && !ext_no_bank &&
      (ext_req_i.write || ext_read_room_q);

  `HII_ASSERT(ForcedTaken_A, ext_force_free |-> ext_accept, clk_i, rst_ni)
`endif
  `HII_ASSERT(StarveBounded_A, 32'(starve_q) <= StarveLimit, clk_i, rst_ni)
  `HII_ASSERT(ForcedReadHasRoom_A, grant_i[0] && !ext_req_i.write |-> ext_read_room_q, clk_i,
              rst_ni)
  `HII_ASSERT(OneGrant_A, !(grant_i[0] && grant_i[1]), clk_i, rst_ni)
  `HII_COVER(ExtForced_C, ext_force && ext_accept, clk_i, rst_ni)
  `HII_COVER(ForcedCountKept_C, ext_force && ext_accept && ext_keep_i, clk_i, rst_ni)

endmodule
