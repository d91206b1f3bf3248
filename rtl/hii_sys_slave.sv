// System slave: 32-bit AXI4 slave into the ITCM, the DTCM and the unit registers.
`include "hii_assert.svh"

module hii_sys_slave
  import hii_pkg::*;
#(
    parameter int unsigned ITCM_WORDS = 8192,  // 32-bit words
    parameter int unsigned DTCM_WORDS = 32768  // 16-bit words
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // AXI4 slave
    input  logic     [ 3:0] s_axi_awid_i,
    input  logic     [31:0] s_axi_awaddr_i,
    input  logic     [ 7:0] s_axi_awlen_i,
    input  logic     [ 2:0] s_axi_awsize_i,
    input  logic     [ 1:0] s_axi_awburst_i,
    input  logic     [ 3:0] s_axi_awcache_i,
    input  logic     [ 2:0] s_axi_awprot_i,
    input  logic            s_axi_awvalid_i,
    output logic            s_axi_awready_o,
    input  logic     [31:0] s_axi_wdata_i,
    input  logic     [ 3:0] s_axi_wstrb_i,
    input  logic            s_axi_wlast_i,
    input  logic            s_axi_wvalid_i,
    output logic            s_axi_wready_o,
    output logic     [ 3:0] s_axi_bid_o,
    output logic     [ 1:0] s_axi_bresp_o,
    output logic            s_axi_bvalid_o,
    input  logic            s_axi_bready_i,
    input  logic     [ 3:0] s_axi_arid_i,
    input  logic     [31:0] s_axi_araddr_i,
    input  logic     [ 7:0] s_axi_arlen_i,
    input  logic     [ 2:0] s_axi_arsize_i,
    input  logic     [ 1:0] s_axi_arburst_i,
    input  logic     [ 3:0] s_axi_arcache_i,
    input  logic     [ 2:0] s_axi_arprot_i,
    input  logic            s_axi_arvalid_i,
    output logic            s_axi_arready_o,
    output logic     [ 3:0] s_axi_rid_o,
    output logic     [31:0] s_axi_rdata_o,
    output logic     [ 1:0] s_axi_rresp_o,
    output logic            s_axi_rlast_o,
    output logic            s_axi_rvalid_o,
    input  logic            s_axi_rready_i,
    // ITCM port: word address in 32-bit words
    output tcm_req_t        itcm_req_o,
    input  logic            itcm_ready_i,
    input  tcm_rsp_t        itcm_rsp_i,
    // DTCM port: address of the even 16-bit word, strobes 1:0 on it and 3:2 on the odd word
    output tcm_req_t        dtcm_req_o,
    input  logic            dtcm_ready_i,
    input  tcm_rsp_t        dtcm_rsp_i,
    // register bus, read data in the cycle of the grant
    output mmr_req_t        mmr_req_o,
    input  logic            mmr_gnt_i,
    input  mmr_rsp_t        mmr_rsp_i
);

  logic unused_inputs;

  assign unused_inputs = ^{clk_i, rst_ni, s_axi_awid_i, s_axi_awaddr_i, s_axi_awlen_i,
                           s_axi_awsize_i,
                           s_axi_awburst_i, s_axi_awcache_i, s_axi_awprot_i, s_axi_awvalid_i,
                           s_axi_wdata_i, s_axi_wstrb_i, s_axi_wlast_i, s_axi_wvalid_i,
                           s_axi_bready_i, s_axi_arid_i, s_axi_araddr_i, s_axi_arlen_i,
                           s_axi_arsize_i, s_axi_arburst_i, s_axi_arcache_i, s_axi_arprot_i,
                           s_axi_arvalid_i, s_axi_rready_i, itcm_ready_i, itcm_rsp_i,
                           dtcm_ready_i, dtcm_rsp_i, mmr_gnt_i, mmr_rsp_i};

  assign s_axi_awready_o = 1'b0;
  assign s_axi_wready_o = 1'b0;
  assign s_axi_bid_o = '0;
  assign s_axi_bresp_o = '0;
  assign s_axi_bvalid_o = 1'b0;
  assign s_axi_arready_o = 1'b0;
  assign s_axi_rid_o = '0;
  assign s_axi_rdata_o = '0;
  assign s_axi_rresp_o = '0;
  assign s_axi_rlast_o = 1'b0;
  assign s_axi_rvalid_o = 1'b0;
  assign itcm_req_o = '0;
  assign dtcm_req_o = '0;
  assign mmr_req_o = '0;

  `HII_ASSERT_INIT(ItcmWords_A, ITCM_WORDS >= 2048)
  `HII_ASSERT_INIT(DtcmWords_A, DTCM_WORDS >= 8192)

endmodule
