// Memory protection unit registers: eight regions on the unit register bus.
`include "hii_assert.svh"

module hii_mpu
  import hii_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    // register block 0x8180..0x81FF, read data in the request's cycle
    input  mmr_req_t mmr_req_i,
    output mmr_rsp_t mmr_rsp_o,
    output mpu_cfg_t cfg_o
);

  localparam int unsigned OffsetWidth = 7;
  localparam int unsigned RegionWidth = $clog2(MpuRegions);
  localparam int unsigned FieldWidth = 2;
  localparam int unsigned UsedWidth = RegionWidth + FieldWidth;

  typedef enum logic [FieldWidth-1:0] {
    FieldLo   = 2'd0,
    FieldHi   = 2'd1,
    FieldExt  = 2'd2,
    FieldAttr = 2'd3
  } field_e;

  // MPU_ATTR bits
  localparam int unsigned AttrEnable = 15;
  localparam int unsigned AttrData = 14;
  localparam int unsigned AttrSr = 5;
  localparam int unsigned AttrSw = 4;
  localparam int unsigned AttrSx = 3;
  localparam int unsigned AttrUr = 2;
  localparam int unsigned AttrUw = 1;
  localparam int unsigned AttrUx = 0;

  // ---------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------
  logic   [OffsetWidth-1:0] offset;
  logic                     mapped;
  logic   [RegionWidth-1:0] region;
  field_e                   field;
  logic                     reg_write;
  logic                     unused_req;

  assign offset = mmr_req_i.addr[OffsetWidth-1:0];
  assign mapped = offset[OffsetWidth-1:UsedWidth] == '0;
  assign region = offset[UsedWidth-1:FieldWidth];
  assign field = field_e'(offset[FieldWidth-1:0]);

  // User-mode writes never reach here from the core, and are dropped if they do
  assign reg_write = mmr_req_i.valid && mmr_req_i.write && !mmr_req_i.user && mapped;

  // The top selects the block
  assign unused_req = ^mmr_req_i.addr[DataAddrWidth-1:OffsetWidth];

  // ---------------------------------------------------------------------------
  // REGIONS
  // ---------------------------------------------------------------------------
  mpu_cfg_t cfg_q;
  mpu_cfg_t cfg_d;

  always_comb begin
    cfg_d = cfg_q;
    if (reg_write) begin
      unique case (field)
        FieldLo: cfg_d[region].start[15:0] = mmr_req_i.wdata;
        FieldHi: cfg_d[region].last[15:0] = mmr_req_i.wdata;
        FieldExt: begin
          cfg_d[region].start[23:16] = mmr_req_i.wdata[7:0];
          cfg_d[region].last[23:16]  = mmr_req_i.wdata[15:8];
        end
        default: begin
          cfg_d[region].enable = mmr_req_i.wdata[AttrEnable];
          cfg_d[region].data   = mmr_req_i.wdata[AttrData];
          cfg_d[region].sr     = mmr_req_i.wdata[AttrSr];
          cfg_d[region].sw     = mmr_req_i.wdata[AttrSw];
          cfg_d[region].sx     = mmr_req_i.wdata[AttrSx];
          cfg_d[region].ur     = mmr_req_i.wdata[AttrUr];
          cfg_d[region].uw     = mmr_req_i.wdata[AttrUw];
          cfg_d[region].ux     = mmr_req_i.wdata[AttrUx];
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= cfg_d;
    end
  end

  assign cfg_o = cfg_q;

  // ---------------------------------------------------------------------------
  // READ
  // ---------------------------------------------------------------------------
  mpu_region_t read_region;

  assign read_region = cfg_q[region];

  always_comb begin
    mmr_rsp_o = '0;
    if (mmr_req_i.valid && !mmr_req_i.write && !mmr_req_i.user && mapped) begin
      unique case (field)
        FieldLo:  mmr_rsp_o.rdata = read_region.start[15:0];
        FieldHi:  mmr_rsp_o.rdata = read_region.last[15:0];
        FieldExt: mmr_rsp_o.rdata = {read_region.last[23:16], read_region.start[23:16]};
        default: begin
          mmr_rsp_o.rdata[AttrEnable] = read_region.enable;
          mmr_rsp_o.rdata[AttrData]   = read_region.data;
          mmr_rsp_o.rdata[AttrSr]     = read_region.sr;
          mmr_rsp_o.rdata[AttrSw]     = read_region.sw;
          mmr_rsp_o.rdata[AttrSx]     = read_region.sx;
          mmr_rsp_o.rdata[AttrUr]     = read_region.ur;
          mmr_rsp_o.rdata[AttrUw]     = read_region.uw;
          mmr_rsp_o.rdata[AttrUx]     = read_region.ux;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic supervisor_write;

  assign supervisor_write = mmr_req_i.valid && mmr_req_i.write && !mmr_req_i.user;

  `HII_ASSERT(ChangeOnSupervisorWrite_A, $changed(cfg_q) |-> $past(supervisor_write), clk_i, rst_ni)
  `HII_ASSERT(ErrorNeverSet_A, !mmr_rsp_o.error, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(ReqValidKnown_A, mmr_req_i.valid, clk_i, rst_ni)
  `HII_COVER(SupervisorWrite_C, reg_write, clk_i, rst_ni)
  `HII_COVER(UserWriteDropped_C, mmr_req_i.valid && mmr_req_i.write && mmr_req_i.user, clk_i,
             rst_ni)

endmodule
