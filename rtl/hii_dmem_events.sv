// DTCM error event queues, one per core, and the read gates they give.
`include "hii_assert.svh"

module hii_dmem_events #(
    parameter  int unsigned BANKS         = 16,
    parameter  int unsigned ADDR_WIDTH    = 15,
    parameter  int unsigned CORES         = 1,
    parameter  int unsigned READ_PORTS    = 3,
    parameter  int unsigned EVENT_DEPTH   = 28,
    parameter  int unsigned EVENT_RESERVE = 25,
    localparam int unsigned BankWidth     = $clog2(BANKS),
    localparam int unsigned RowWidth      = ADDR_WIDTH - BankWidth,
    localparam int unsigned CheckWidth    = hii_pkg::DmemCheckWidth,
    localparam int unsigned Reads         = CORES * READ_PORTS,
    localparam int unsigned FreeWidth     = $clog2(EVENT_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    // core reads in R
    input logic [Reads-1:0][1:0] rd_err_valid_i,
    input logic [Reads-1:0][1:0] rd_err_uncorr_i,
    input logic [Reads-1:0][1:0][BankWidth-1:0] rd_err_bank_i,
    input logic [Reads-1:0][RowWidth-1:0] rd_err_row_i,
    input logic [Reads-1:0][1:0][CheckWidth-1:0] rd_err_syndrome_i,
    // DMA and debug reads
    input logic [1:0] ext_err_valid_i,
    input logic [1:0] ext_err_uncorr_i,
    input logic [1:0][BankWidth-1:0] ext_err_bank_i,
    input logic [RowWidth-1:0] ext_err_row_i,
    input logic [1:0][CheckWidth-1:0] ext_err_syndrome_i,
    // scrubber
    input logic scrub_err_valid_i,
    input logic scrub_err_uncorr_i,
    input logic [BankWidth-1:0] scrub_err_bank_i,
    input logic [RowWidth-1:0] scrub_err_row_i,
    input logic [CheckWidth-1:0] scrub_err_syndrome_i,
    // queue state
    output logic [CORES-1:0] read_gate_o,  // room for the reads
    output logic valid_o,  // core 0's queue
    output logic [FreeWidth-1:0] free_o,
    output hii_pkg::err_event_t [CORES-1:0] err_event_o
);

  localparam int unsigned KindWidth = $bits(hii_pkg::err_kind_e);
  localparam int unsigned EventWidth = KindWidth + BankWidth + RowWidth + CheckWidth;
  localparam int unsigned EventSources = 2 * READ_PORTS + 2 + 1;
  localparam int unsigned CoreEventReserve = 3 * 2 * READ_PORTS;
  localparam int unsigned CoreEventDepth = CoreEventReserve + 3;
  localparam int unsigned CoreEventSources = 2 * READ_PORTS;

  // ---------------------------------------------------------------------------
  // CORE 0, DMA, DEBUG AND SCRUBBER
  // ---------------------------------------------------------------------------
  // Events of one cycle enter the queue together in source order (B, C, D, DMA, scrubber)
  // and leave one per cycle, so none is merged or lost. The kind names the reader. Core 0's
  // queue also takes the DMA, debug and scrubber events, and core 1's only its own reads.
  logic [EventSources-1:0] ev_push;
  logic [EventSources-1:0][EventWidth-1:0] ev_data;
  logic [EventWidth-1:0] ev_head;

  always_comb begin
    for (int unsigned port = 0; port < READ_PORTS; port++) begin
      for (int unsigned half = 0; half < 2; half++) begin
        ev_push[2*port+half] = rd_err_valid_i[port][half];
        ev_data[2*port+half] = {
          rd_err_uncorr_i[port][half] ? hii_pkg::ErrUncorrected : hii_pkg::ErrCorrected,
          rd_err_bank_i[port][half],
          rd_err_row_i[port],
          rd_err_syndrome_i[port][half]
        };
      end
    end
    for (int unsigned half = 0; half < 2; half++) begin
      ev_push[2*READ_PORTS+half] = ext_err_valid_i[half];
      ev_data[2*READ_PORTS+half] = {
        ext_err_uncorr_i[half] ? hii_pkg::ErrDma : hii_pkg::ErrCorrected,
        ext_err_bank_i[half],
        ext_err_row_i,
        ext_err_syndrome_i[half]
      };
    end
    ev_push[EventSources-1] = scrub_err_valid_i;
    ev_data[EventSources-1] = {
      scrub_err_uncorr_i ? hii_pkg::ErrScrub : hii_pkg::ErrCorrected,
      scrub_err_bank_i,
      scrub_err_row_i,
      scrub_err_syndrome_i
    };
  end

  hii_ecc_queue #(
      .WIDTH  (EventWidth),
      .DEPTH  (EVENT_DEPTH),
      .SOURCES(EventSources)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ev_push),
      .data_i (ev_data),
      .valid_o(valid_o),
      .data_o (ev_head),
      .free_o (free_o)
  );

  assign read_gate_o[0] = 32'(free_o) >= EVENT_RESERVE;

  logic [CORES-1:0] core_ev_valid;
  logic [CORES-1:0][EventWidth-1:0] core_ev_head;

  assign core_ev_valid[0] = valid_o;
  assign core_ev_head[0]  = ev_head;

  // ---------------------------------------------------------------------------
  // OTHER CORES
  // ---------------------------------------------------------------------------
  for (genvar core = 1; core < CORES; core++) begin : gen_core_events
    localparam int unsigned CoreFreeWidth = $clog2(CoreEventDepth + 1);

    logic [CoreEventSources-1:0] push;
    logic [CoreEventSources-1:0][EventWidth-1:0] data;
    logic [CoreFreeWidth-1:0] free;

    always_comb begin
      for (int unsigned port = 0; port < READ_PORTS; port++) begin
        for (int unsigned half = 0; half < 2; half++) begin
          push[2*port+half] = rd_err_valid_i[READ_PORTS*core+port][half];
          data[2*port+half] = {
            rd_err_uncorr_i[READ_PORTS*core+port][half] ? hii_pkg::ErrUncorrected :
                hii_pkg::ErrCorrected,
            rd_err_bank_i[READ_PORTS*core+port][half],
            rd_err_row_i[READ_PORTS*core+port],
            rd_err_syndrome_i[READ_PORTS*core+port][half]
          };
        end
      end
    end

    hii_ecc_queue #(
        .WIDTH  (EventWidth),
        .DEPTH  (CoreEventDepth),
        .SOURCES(CoreEventSources)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (push),
        .data_i (data),
        .valid_o(core_ev_valid[core]),
        .data_o (core_ev_head[core]),
        .free_o (free)
    );

    assign read_gate_o[core] = 32'(free) >= CoreEventReserve;
  end

  // EVENT PORTS
  for (genvar core = 0; core < CORES; core++) begin : gen_err_event
    always_comb begin
      hii_pkg::err_kind_e kind;
      logic [BankWidth-1:0] bank;
      logic [RowWidth-1:0] row;
      logic [CheckWidth-1:0] syndrome;
      {kind, bank, row, syndrome} = core_ev_head[core];
      err_event_o[core]           = '0;
      err_event_o[core].valid     = core_ev_valid[core];
      err_event_o[core].array     = hii_pkg::ArrDtcm;
      err_event_o[core].kind      = kind;
      err_event_o[core].bank      = 5'(bank);
      err_event_o[core].addr      = 24'({bank[BankWidth-1:1], row, bank[0]});
      err_event_o[core].syndrome  = 7'(syndrome);
    end
  end

  // ---------------------------------------------------------------------------
  // INVARIANTS
  // ---------------------------------------------------------------------------
  `HII_ASSERT_INIT(ReserveFits_A, EVENT_RESERVE < EVENT_DEPTH)
  `HII_ASSERT_KNOWN(GateKnown_A, read_gate_o, clk_i, rst_ni)

endmodule
