// An idle register port of the system slave carries a read, never a write.
module slave_idle_read
  import hii_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [3:0] s_axi_awid_i,
    input logic [31:0] s_axi_awaddr_i,
    input logic [7:0] s_axi_awlen_i,
    input logic [2:0] s_axi_awsize_i,
    input logic [1:0] s_axi_awburst_i,
    input logic [3:0] s_axi_awcache_i,
    input logic [2:0] s_axi_awprot_i,
    input logic s_axi_awvalid_i,
    input logic [31:0] s_axi_wdata_i,
    input logic [3:0] s_axi_wstrb_i,
    input logic s_axi_wlast_i,
    input logic s_axi_wvalid_i,
    input logic s_axi_bready_i,
    input logic [3:0] s_axi_arid_i,
    input logic [31:0] s_axi_araddr_i,
    input logic [7:0] s_axi_arlen_i,
    input logic [2:0] s_axi_arsize_i,
    input logic [1:0] s_axi_arburst_i,
    input logic [3:0] s_axi_arcache_i,
    input logic [2:0] s_axi_arprot_i,
    input logic s_axi_arvalid_i,
    input logic s_axi_rready_i,
    input logic [1:0] itcm_ready_i,
    input tcm_rsp_t [1:0] itcm_rsp_i,
    input logic dtcm_ready_i,
    input tcm_rsp_t dtcm_rsp_i,
    input logic [1:0] mmr_gnt_i,
    input mmr_rsp_t [1:0] mmr_rsp_i
);
  mmr_req_t [1:0] mmr_req;

  hii_sys_slave #(
      .CORES(2)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axi_awid_i   (s_axi_awid_i),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_awlen_i  (s_axi_awlen_i),
      .s_axi_awsize_i (s_axi_awsize_i),
      .s_axi_awburst_i(s_axi_awburst_i),
      .s_axi_awcache_i(s_axi_awcache_i),
      .s_axi_awprot_i (s_axi_awprot_i),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_wlast_i  (s_axi_wlast_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (),
      .s_axi_bid_o    (),
      .s_axi_bresp_o  (),
      .s_axi_bvalid_o (),
      .s_axi_bready_i (s_axi_bready_i),
      .s_axi_arid_i   (s_axi_arid_i),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_arlen_i  (s_axi_arlen_i),
      .s_axi_arsize_i (s_axi_arsize_i),
      .s_axi_arburst_i(s_axi_arburst_i),
      .s_axi_arcache_i(s_axi_arcache_i),
      .s_axi_arprot_i (s_axi_arprot_i),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(),
      .s_axi_rid_o    (),
      .s_axi_rdata_o  (),
      .s_axi_rresp_o  (),
      .s_axi_rlast_o  (),
      .s_axi_rvalid_o (),
      .s_axi_rready_i (s_axi_rready_i),
      .itcm_req_o     (),
      .itcm_ready_i   (itcm_ready_i),
      .itcm_rsp_i     (itcm_rsp_i),
      .dtcm_req_o     (),
      .dtcm_ready_i   (dtcm_ready_i),
      .dtcm_rsp_i     (dtcm_rsp_i),
      .mmr_req_o      (mmr_req),
      .mmr_gnt_i      (mmr_gnt_i),
      .mmr_rsp_i      (mmr_rsp_i)
  );

  // an invalid register request is never a write, from any state
  always_comb begin
    for (int core = 0; core < 2; core++) begin
      if (!mmr_req[core].valid) assert (!mmr_req[core].write);
    end
  end
endmodule
