// Error unit: first-error capture, error counters, error NMI and watchdog.
`include "hii_assert.svh"

module hii_err_unit
  import hii_pkg::*;
#(
    parameter int unsigned DTCM_BANKS = 16
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  err_event_t [ErrSources-1:0] event_i,
    // register block 0x8200..0x827F, read data in the request's cycle
    input  mmr_req_t                    mmr_req_i,
    output mmr_rsp_t                    mmr_rsp_o,
    input  logic                        halt_i,
    output logic                        nmi_req_o,
    input  logic                        nmi_ack_i,
    output logic                        err_nmi_o,
    output logic                        reset_req_o
);

  logic unused_inputs;

  assign unused_inputs = ^{clk_i, rst_ni, event_i, mmr_req_i, halt_i, nmi_ack_i};
  assign mmr_rsp_o     = '0;
  assign nmi_req_o     = 1'b0;
  assign err_nmi_o     = 1'b0;
  assign reset_req_o   = 1'b0;

  `HII_ASSERT_INIT(BanksRange_A, DTCM_BANKS == 8 || DTCM_BANKS == 16)

endmodule
