// One IHP SG13G2 single-port SRAM macro with a bit-mask write.
`include "hii_assert.svh"

module hii_sram_macro #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddrWidth = unsigned'($clog2(DEPTH))
) (
    input  logic                 clk_i,
    input  logic                 ram_rst_ni,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    input  logic [    WIDTH-1:0] wmask_i,
    output logic [    WIDTH-1:0] rdata_o
);

  logic enable;
  logic write;
  logic read;

  // The early reset closes the enables at the pins. The flops in front of the address and data
  // pins take the reset only at the next clk_i edge, so no pin moves before the gate is closed.
  assign enable = req_i & ram_rst_ni;
  assign write  = enable & we_i;
  assign read   = enable & ~we_i;

  // BIST port tied off, and A_DLY at the setting the datasheet recommends
  `define HII_SRAM_BM_BIST(cell) \
  cell u_macro ( \
      .A_CLK      (clk_i), \
      .A_MEN      (enable), \
      .A_WEN      (write), \
      .A_REN      (read), \
      .A_ADDR     (addr_i), \
      .A_DIN      (wdata_i), \
      .A_DLY      (1'b1), \
      .A_DOUT     (rdata_o), \
      .A_BM       (wmask_i), \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR('0), \
      .A_BIST_DIN ('0), \
      .A_BIST_BM  ('0) \
  );

  if (DEPTH == 64 && WIDTH == 64) begin : gen_64x64
    `HII_SRAM_BM_BIST(RM_IHPSG13_1P_64x64_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 8) begin : gen_256x8
    `HII_SRAM_BM_BIST(RM_IHPSG13_1P_256x8_c3_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 16) begin : gen_256x16
    `HII_SRAM_BM_BIST(RM_IHPSG13_1P_256x16_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 32) begin : gen_256x32
    `HII_SRAM_BM_BIST(RM_IHPSG13_1P_256x32_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 48) begin : gen_256x48
    `HII_SRAM_BM_BIST(RM_IHPSG13_1P_256x48_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 64) begin : gen_256x64
    `HII_SRAM_BM_BIST(RM_IHPSG13_1P_256x64_c2_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 8) begin : gen_512x8
    `HII_SRAM_BM_BIST(RM_IHPSG13_1P_512x8_c3_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 16) begin : gen_512x16
    `HII_SRAM_BM_BIST(RM_IHPSG13_1P_512x16_c2_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 32) begin : gen_512x32
    `HII_SRAM_BM_BIST(RM_IHPSG13_1P_512x32_c2_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 64) begin : gen_512x64
    `HII_SRAM_BM_BIST(RM_IHPSG13_1P_512x64_c2_bm_bist)
  end else if (DEPTH == 1024 && WIDTH == 8) begin : gen_1024x8
    `HII_SRAM_BM_BIST(RM_IHPSG13_1P_1024x8_c2_bm_bist)
  end else if (DEPTH == 1024 && WIDTH == 16) begin : gen_1024x16
    `HII_SRAM_BM_BIST(RM_IHPSG13_1P_1024x16_c2_bm_bist)
  end else if (DEPTH == 1024 && WIDTH == 32) begin : gen_1024x32
    `HII_SRAM_BM_BIST(RM_IHPSG13_1P_1024x32_c2_bm_bist)
  end else if (DEPTH == 1024 && WIDTH == 64) begin : gen_1024x64
    `HII_SRAM_BM_BIST(RM_IHPSG13_1P_1024x64_c2_bm_bist)
  end else if (DEPTH == 2048 && WIDTH == 64) begin : gen_2048x64
    `HII_SRAM_BM_BIST(RM_IHPSG13_1P_2048x64_c2_bm_bist)
  end else if (DEPTH == 4096 && WIDTH == 8) begin : gen_4096x8
    `HII_SRAM_BM_BIST(RM_IHPSG13_1P_4096x8_c3_bm_bist)
  end else if (DEPTH == 4096 && WIDTH == 16) begin : gen_4096x16
    `HII_SRAM_BM_BIST(RM_IHPSG13_1P_4096x16_c3_bm_bist)
  end else if (DEPTH == 8192 && WIDTH == 32) begin : gen_8192x32
    // This macro has no bit mask, so every write must cover the whole word
    RM_IHPSG13_1P_8192x32_c4 u_macro (
        .A_CLK (clk_i),
        .A_MEN (enable),
        .A_WEN (write),
        .A_REN (read),
        .A_ADDR(addr_i),
        .A_DIN (wdata_i),
        .A_DLY (1'b1),
        .A_DOUT(rdata_o)
    );

    `HII_ASSERT(FullWordWrite_A, write |-> &wmask_i, clk_i, 1'b1)
  end else begin : gen_unsupported
    $error("hii_sram_macro: no IHP SG13G2 single-port macro of %0d x %0d bits", DEPTH, WIDTH);
  end

  `undef HII_SRAM_BM_BIST

  `HII_ASSERT(WriteKnown_A, write |-> !$isunknown({addr_i, wmask_i}), clk_i, 1'b1)

endmodule
