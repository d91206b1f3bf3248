// System slave read channel: beat requests, read-data slots and the R register.
`include "hii_assert.svh"

module hii_sys_slave_rd
  import hii_pkg::*;
  import hii_axi_pkg::*;
  import hii_sys_slave_pkg::*;
#(
    parameter int unsigned CORES = 1
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // beats
    input  logic                                   beat_valid_i,
    input  hii_sys_slave_pkg::beat_t               beat_i,
    output logic                                   beat_take_o,
    // downstream
    output hii_sys_slave_pkg::chan_req_t           req_o,
    input  logic                                   req_ready_i,
    input  hii_pkg::word_t                         mmr_rdata_i,
    input  hii_sys_slave_pkg::chan_rsp_t [CORES:0] tcm_rsp_i,
    // AXI read data
    output hii_axi_pkg::axi_id_t                   r_id_o,
    output logic                         [   31:0] r_data_o,
    output logic                         [    1:0] r_resp_o,
    output logic                                   r_last_o,
    output logic                                   r_valid_o,
    input  logic                                   r_ready_i
);

  localparam int unsigned Slots = ReadSlots;

  logic [Slots-1:0] used_q, used_d;
  logic [Slots-1:0] filled_q, filled_d;
  logic      [Slots-1:0][31:0] data_q;
  logic      [Slots-1:0][ 1:0] resp_q;
  logic      [Slots-1:0]       last_q;
  axi_id_t   [Slots-1:0]       id_q;
  tag_t                        alloc_q;
  tag_t                        head_q;
  logic                        r_valid_q;

  // ---------------------------------------------------------------------------
  // BEAT
  // ---------------------------------------------------------------------------
  logic                        beat_access;
  logic                        slot_free;
  logic                        req_free;
  logic                        release_slot;
  logic      [      1:0]       beat_halves;
  port_e                       beat_port;
  axi_resp_e                   beat_resp;

  always_comb begin
    beat_access = 1'b1;
    beat_port   = PortItcm;
    beat_resp   = RespOkay;
    unique case (beat_i.kind)
      BeatItcm: beat_port = PortItcm;
      BeatDtcm: beat_port = PortDtcm;
      BeatMmr:  beat_port = PortMmr;
      BeatSlvErr: begin
        beat_access = 1'b0;
        beat_resp   = RespSlverr;
      end
      default: begin
        beat_access = 1'b0;
        beat_resp   = RespDecerr;
      end
    endcase
  end

  // Register halves that hold a byte lane of the beat, low half first
  always_comb begin
    beat_halves = 2'b01;
    if (beat_i.kind == BeatMmr) begin
      beat_halves = {beat_i.size == 3'd2 || beat_i.addr[1], !beat_i.addr[1]};
    end
  end

  assign beat_take_o = beat_valid_i && slot_free && req_free;

  logic unused_beat;

  assign unused_beat = beat_i.first;

  // ---------------------------------------------------------------------------
  // REQUEST
  // ---------------------------------------------------------------------------
  // A register beat makes one access per half, so it leaves after its last grant
  logic         req_valid_q;
  port_e        req_port_q;
  logic         req_core_q;
  logic  [23:0] req_word_q;
  logic  [ 1:0] req_halves_q;  // halves still to read
  tag_t         req_slot_q;
  logic         req_half;
  logic         req_mmr_take;
  logic         req_done;

  assign req_half = !req_halves_q[0];
  assign req_mmr_take = req_valid_q && req_port_q == PortMmr && req_ready_i;
  assign req_done = req_valid_q && req_ready_i && (req_port_q != PortMmr || req_halves_q != 2'b11);
  assign req_free = !req_valid_q || req_done;

  always_comb begin
    req_o       = '0;
    req_o.valid = req_valid_q;
    req_o.port  = req_port_q;
    req_o.core  = req_core_q;
    req_o.addr  = req_word_q;
    req_o.tag   = req_slot_q;
    if (req_port_q == PortMmr) begin
      req_o.addr[0] = req_half;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (req_free) begin
      req_valid_q <= beat_take_o && beat_access;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take_o) begin
      req_port_q   <= beat_port;
      req_core_q   <= beat_i.core;
      req_word_q   <= beat_i.word;
      req_halves_q <= beat_halves;
      req_slot_q   <= alloc_q;
    end else if (req_mmr_take) begin
      req_halves_q <= 2'b10;
    end
  end

  // ---------------------------------------------------------------------------
  // SLOTS
  // ---------------------------------------------------------------------------
  // A slot is taken with its beat, in AXI order, and filled by the response in any order
  assign release_slot = filled_q[head_q] && (!r_valid_q || r_ready_i);
  assign slot_free = !used_q[alloc_q] || (release_slot && head_q == alloc_q);

  always_comb begin
    used_d   = used_q;
    filled_d = filled_q;
    if (release_slot) begin
      used_d[head_q]   = 1'b0;
      filled_d[head_q] = 1'b0;
    end
    for (int unsigned port = 0; port <= CORES; port++) begin
      if (tcm_rsp_i[port].valid) begin
        filled_d[tcm_rsp_i[port].tag] = 1'b1;
      end
    end
    if (req_mmr_take && req_done) begin
      filled_d[req_slot_q] = 1'b1;
    end
    if (beat_take_o) begin
      used_d[alloc_q]   = 1'b1;
      filled_d[alloc_q] = !beat_access;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q   <= '0;
      filled_q <= '0;
      alloc_q  <= '0;
      head_q   <= '0;
    end else begin
      used_q   <= used_d;
      filled_q <= filled_d;
      if (beat_take_o) begin
        alloc_q <= alloc_q + 1'b1;
      end
      if (release_slot) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port <= CORES; port++) begin
      if (tcm_rsp_i[port].valid) begin
        data_q[tcm_rsp_i[port].tag] <= tcm_rsp_i[port].rdata;
        resp_q[tcm_rsp_i[port].tag] <= tcm_rsp_i[port].error ? RespSlverr : RespOkay;
      end
    end
    if (req_mmr_take) begin
      data_q[req_slot_q][16*req_half+:16] <= mmr_rdata_i;
    end
    if (beat_take_o) begin
      data_q[alloc_q] <= '0;
      resp_q[alloc_q] <= beat_resp;
      last_q[alloc_q] <= beat_i.last;
      id_q[alloc_q]   <= beat_i.id;
    end
  end

  // ---------------------------------------------------------------------------
  // R REGISTER
  // ---------------------------------------------------------------------------
  axi_id_t        r_id_q;
  logic    [31:0] r_data_q;
  logic    [ 1:0] r_resp_q;
  logic           r_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else if (release_slot) begin
      r_valid_q <= 1'b1;
    end else if (r_ready_i) begin
      r_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_slot) begin
      r_id_q   <= id_q[head_q];
      r_data_q <= data_q[head_q];
      r_resp_q <= resp_q[head_q];
      r_last_q <= last_q[head_q];
    end
  end

  assign r_valid_o = r_valid_q;
  assign r_id_o    = r_id_q;
  assign r_data_o  = r_data_q;
  assign r_resp_o  = r_resp_q;
  assign r_last_o  = r_last_q;

  // ---------------------------------------------------------------------------
  // INVARIANTS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [Slots-1:0] fill_hits;  // slots filled by a response in this cycle
  logic [CORES:0] fills;
  logic [AxiIdWidth+34:0] r_payload;  // id, data, response and last

  assign r_payload = {r_id_o, r_data_o, r_resp_o, r_last_o};

  always_comb begin
    fill_hits = '0;
    for (int unsigned port = 0; port <= CORES; port++) begin
      fills[port] = tcm_rsp_i[port].valid;
      if (tcm_rsp_i[port].valid) begin
        fill_hits[tcm_rsp_i[port].tag] = 1'b1;
      end
    end
  end

  for (genvar port = 0; port <= CORES; port++) begin : gen_fill_check
    `HII_ASSERT(
        FillsWaitingSlot_A,
        tcm_rsp_i[port].valid |-> used_q[tcm_rsp_i[port].tag] && !filled_q[tcm_rsp_i[port].tag],
        clk_i, rst_ni)
  end

  `HII_ASSERT(OneFillPerSlot_A, $countones(fill_hits) == $countones(fills), clk_i, rst_ni)
  `HII_ASSERT(MmrFillsWaitingSlot_A, req_mmr_take |-> used_q[req_slot_q] && !filled_q[req_slot_q],
              clk_i, rst_ni)
  `HII_ASSERT(TakeIntoFreeSlot_A, beat_take_o |-> !used_q[alloc_q] || release_slot, clk_i, rst_ni)
  `HII_ASSERT(FilledIsUsed_A, (filled_q & ~used_q) == '0, clk_i, rst_ni)
  `HII_ASSERT(RequestHeld_A, req_o.valid && !req_ready_i |=> $stable(req_o), clk_i, rst_ni)
  `HII_ASSERT(RHeld_A, r_valid_o && !r_ready_i |=> r_valid_o && $stable(r_payload), clk_i, rst_ni)
`endif
  `HII_ASSERT_KNOWN(RValidKnown_A, r_valid_o, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(RPayloadKnown_A, r_valid_o ? {r_id_o, r_resp_o, r_last_o} : '0, clk_i, rst_ni)
  `HII_COVER(RBackpressure_C, r_valid_o && !r_ready_i && filled_q[head_q], clk_i, rst_ni)
  `HII_COVER(SlotsFull_C, &used_q, clk_i, rst_ni)
  `HII_COVER(RegisterWait_C, req_o.valid && req_o.port == PortMmr && !req_ready_i, clk_i, rst_ni)
  `HII_COVER(ReadSlvErr_C, r_valid_o && r_ready_i && r_resp_o == RespSlverr, clk_i, rst_ni)
  `HII_COVER(ReadDecErr_C, r_valid_o && r_ready_i && r_resp_o == RespDecerr, clk_i, rst_ni)

endmodule
