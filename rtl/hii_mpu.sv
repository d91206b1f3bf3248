// Memory protection unit registers: eight regions on the unit register bus.
`include "hii_assert.svh"

module hii_mpu
  import hii_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // register block 0x8180..0x81FF, read data in the request's cycle
    input  mmr_req_t                    mmr_req_i,
    output mmr_rsp_t                    mmr_rsp_o,
    output mpu_cfg_t                    cfg_o,
    output logic       [MpuRegions-1:0] region_bad_o,  // a register of the region has bad parity
    output err_event_t                  event_o
);

  localparam int unsigned OffsetWidth = 7;
  localparam int unsigned RegionWidth = $clog2(MpuRegions);
  localparam int unsigned FieldWidth = 2;
  localparam int unsigned UsedWidth = RegionWidth + FieldWidth;
  localparam int unsigned Fields = 4;
  localparam int unsigned Entries = MpuRegions * Fields;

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

  // Register as software sees it
  function automatic word_t field_word(input mpu_region_t region_cfg, input field_e which);
    word_t value;
    value = '0;
    unique case (which)
      FieldLo:  value = region_cfg.start[15:0];
      FieldHi:  value = region_cfg.last[15:0];
      FieldExt: value = {region_cfg.last[23:16], region_cfg.start[23:16]};
      default: begin
        value[AttrEnable] = region_cfg.enable;
        value[AttrData]   = region_cfg.data;
        value[AttrSr]     = region_cfg.sr;
        value[AttrSw]     = region_cfg.sw;
        value[AttrSx]     = region_cfg.sx;
        value[AttrUr]     = region_cfg.ur;
        value[AttrUw]     = region_cfg.uw;
        value[AttrUx]     = region_cfg.ux;
      end
    endcase
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------
  // A pair access reaches two fields of one region, the even one from wdata
  // and the odd one from wdata_hi.
  logic   [OffsetWidth-1:0] offset;
  logic                     mapped;
  logic   [RegionWidth-1:0] region;
  field_e [            1:0] field;  // even and odd register of the access
  word_t  [            1:0] half_wdata;
  logic   [            1:0] half_used;
  logic                     reg_write;
  logic                     unused_req;

  assign offset = mmr_req_i.addr[OffsetWidth-1:0];
  assign mapped = offset[OffsetWidth-1:UsedWidth] == '0;
  assign region = offset[UsedWidth-1:FieldWidth];
  assign field[0] = field_e'(offset[FieldWidth-1:0]);
  assign field[1] = field_e'(offset[FieldWidth-1:0] | FieldWidth'(1));
  assign half_wdata[0] = mmr_req_i.wdata;
  assign half_wdata[1] = mmr_req_i.wdata_hi;
  assign half_used = {mmr_req_i.pair, 1'b1};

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
    for (int unsigned half = 0; half < 2; half++) begin
      if (reg_write && half_used[half]) begin
        unique case (field[half])
          FieldLo: cfg_d[region].start[15:0] = half_wdata[half];
          FieldHi: cfg_d[region].last[15:0] = half_wdata[half];
          FieldExt: begin
            cfg_d[region].start[23:16] = half_wdata[half][7:0];
            cfg_d[region].last[23:16]  = half_wdata[half][15:8];
          end
          default: begin
            cfg_d[region].enable = half_wdata[half][AttrEnable];
            cfg_d[region].data   = half_wdata[half][AttrData];
            cfg_d[region].sr     = half_wdata[half][AttrSr];
            cfg_d[region].sw     = half_wdata[half][AttrSw];
            cfg_d[region].sx     = half_wdata[half][AttrSx];
            cfg_d[region].ur     = half_wdata[half][AttrUr];
            cfg_d[region].uw     = half_wdata[half][AttrUw];
            cfg_d[region].ux     = half_wdata[half][AttrUx];
          end
        endcase
      end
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
  // PARITY
  // ---------------------------------------------------------------------------
  // One bit per register, entry 4r + field at 0x8180 + 4r + field
  logic [MpuRegions-1:0][Fields-1:0] par_q;
  logic [Entries-1:0] entry_write;
  logic [Entries-1:0] entry_error;
  logic [Entries-1:0] entry_bad;

  always_comb begin
    entry_write = '0;
    for (int unsigned half = 0; half < 2; half++) begin
      if (reg_write && half_used[half]) begin
        entry_write[{region, field[half]}] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      par_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (entry_write[entry]) begin
          par_q[entry/Fields][entry%Fields] <=
              ^field_word(cfg_d[entry/Fields], field_e'(entry % Fields));
        end
      end
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry_error
    assign entry_error[entry] = config_parity_error(
        field_word(cfg_q[entry/Fields], field_e'(entry % Fields)), par_q[entry/Fields][entry%Fields]
    );
  end

  hii_cfg_check #(
      .ENTRIES(Entries),
      .ARRAY  (ArrMpu),
      .BASE   (MmrMpuBase)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .parity_error_i(entry_error),
      .write_i       (entry_write),
      .bad_o         (entry_bad),
      .event_o       (event_o)
  );

  for (genvar r = 0; r < MpuRegions; r++) begin : gen_region_bad
    assign region_bad_o[r] = |entry_bad[r*Fields+:Fields];
  end

  // ---------------------------------------------------------------------------
  // READ
  // ---------------------------------------------------------------------------
  mpu_region_t read_region;
  word_t [1:0] rdata;

  assign read_region = cfg_q[region];

  always_comb begin
    rdata = '0;
    if (mmr_req_i.valid && !mmr_req_i.write && !mmr_req_i.user && mapped) begin
      for (int unsigned half = 0; half < 2; half++) begin
        rdata[half] = field_word(read_region, field[half]);
      end
    end
  end

  always_comb begin
    mmr_rsp_o = '0;
    mmr_rsp_o.rdata = rdata[0];
    if (mmr_req_i.pair) begin
      mmr_rsp_o.rdata_hi = rdata[1];
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic supervisor_write;

  assign supervisor_write = mmr_req_i.valid && mmr_req_i.write && !mmr_req_i.user;

  // A stored region changes only by a supervisor write, or by an upset that its parity shows
  `HII_ASSERT(ChangeOnSupervisorWrite_A, $changed(cfg_q) |-> $past(supervisor_write)
                                         || |entry_error, clk_i, rst_ni)
  `HII_ASSERT(ErrorNeverSet_A, !mmr_rsp_o.error, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(ReqValidKnown_A, mmr_req_i.valid, clk_i, rst_ni)
  `HII_COVER(SupervisorWrite_C, reg_write, clk_i, rst_ni)
  `HII_COVER(UserWriteDropped_C, mmr_req_i.valid && mmr_req_i.write && mmr_req_i.user, clk_i,
             rst_ni)

endmodule
