// Single-port RAM, a behavioural model or a tiling of IHP SG13G2 macros.
`include "hii_assert.svh"

module hii_sram_sp #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = unsigned'($clog2(DEPTH))
) (
    input  logic                 clk_i,
    input  logic                 ram_rst_ni,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    output logic [    WIDTH-1:0] rdata_o
);

  logic req;
  logic read;

  // Closed at once by the early reset, as at the macro pins
  assign req  = req_i & ram_rst_ni;
  assign read = req & ~we_i;

`ifndef HII_SRAM_MACRO

  // BEHAVIOURAL MODEL
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS

  // BACKDOOR
  function automatic logic [WIDTH-1:0] peek(logic [AddrWidth-1:0] addr);
    return mem_q[addr];
  endfunction

  task automatic poke(logic [AddrWidth-1:0] addr, logic [WIDTH-1:0] value);
    mem_q[addr] = value;
  endtask

  task automatic flip_bit(logic [AddrWidth-1:0] addr, int unsigned bit_index);
    mem_q[addr] = mem_q[addr] ^ (WIDTH'(1'b1) << bit_index);
  endtask

  task automatic fill(logic [WIDTH-1:0] value);
    for (int unsigned addr = 0; addr < DEPTH; addr++) begin
      mem_q[addr] = value;
    end
  endtask

  task automatic fill_random();
    logic [WIDTH-1:0] value;
    for (int unsigned addr = 0; addr < DEPTH; addr++) begin
      for (int unsigned base = 0; base < WIDTH; base += 32) begin
        value = WIDTH'({value, $urandom()});
      end
      mem_q[addr] = value;
    end
  endtask

  // Contents start random unless +hii_sram_init=zero is given
  initial begin
    string init_mode;
    if ($value$plusargs("hii_sram_init=%s", init_mode) && init_mode == "zero") begin
      fill('0);
    end else begin
      fill_random();
    end
  end

`endif

`else

  // MACRO MAPPING
  // Arrays of up to FlopBits stay as flops. A word of up to 32 bits is packed
  // two to a 64-bit macro row with a bit-mask write (DTCM bank 2048 x 22 on
  // one 1024x64). Words of 33 to 48 bits in multiples of 8192 go on an 8192x32
  // macro with the upper bits on two 4096x8 or 4096x16 macros (ITCM 8192 x 39
  // on 1.23 mm2 against 1.97 mm2 for four 2048x64). Other shapes are tiled on
  // the smallest macro that holds the depth, in rows and columns.
  localparam int unsigned FlopBits = 4096;
  localparam int unsigned PairDepth = DEPTH / 2;
  localparam int unsigned SplitDepth = 8192;
  localparam int unsigned SplitLowWidth = 32;
  localparam int unsigned SplitHighWidth = (WIDTH - SplitLowWidth) <= 8 ? 8 : 16;

  localparam bit UseFlops = DEPTH * WIDTH <= FlopBits;
  localparam bit UsePair = !UseFlops && WIDTH <= 32 && DEPTH % 2 == 0 &&
      (PairDepth == 256 || PairDepth == 512 || PairDepth == 1024 || PairDepth == 2048);
  localparam bit UseSplit = !UseFlops && !UsePair && DEPTH % SplitDepth == 0 &&
      WIDTH > SplitLowWidth && WIDTH <= SplitLowWidth + 16;

  localparam int unsigned TileDepth = DEPTH <= 64 ? 64 : DEPTH <= 256 ? 256 :
      DEPTH <= 512 ? 512 : DEPTH <= 1024 ? 1024 : 2048;
  localparam int unsigned TileWidth =
      TileDepth == 256 ? (WIDTH <= 16 ? 16 : WIDTH <= 32 ? 32 : WIDTH <= 48 ? 48 : 64) :
      TileDepth == 512 ? (WIDTH <= 16 ? 16 : WIDTH <= 32 ? 32 : 64) :
      TileDepth == 1024 ? (WIDTH <= 8 ? 8 : WIDTH <= 16 ? 16 : WIDTH <= 32 ? 32 : 64) : 64;
  localparam int unsigned TileRows = (DEPTH + TileDepth - 1) / TileDepth;
  localparam int unsigned TileColumns = (WIDTH + TileWidth - 1) / TileWidth;

  if (UseFlops) begin : gen_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else if (UsePair) begin : gen_pair
    localparam int unsigned RowWidth = $clog2(PairDepth);

    logic [63:0] wdata_row;
    logic [63:0] wmask_row;
    // Bits above WIDTH in each half are masked on every write and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [63:0] rdata_row;
    /* verilator lint_on UNUSEDSIGNAL */
    logic        half_q;  // word of the last read

    assign wdata_row = {32'(wdata_i), 32'(wdata_i)};
    assign wmask_row = addr_i[0] ? {32'({WIDTH{1'b1}}), 32'd0} : {32'd0, 32'({WIDTH{1'b1}})};

    hii_sram_macro #(
        .DEPTH(PairDepth),
        .WIDTH(64)
    ) u_macro (
        .clk_i  (clk_i),
        .ram_rst_ni(ram_rst_ni),
        .req_i  (req),
        .we_i   (we_i),
        .addr_i (addr_i[AddrWidth-1:1]),
        .wdata_i(wdata_row),
        .wmask_i(wmask_row),
        .rdata_o(rdata_row)
    );

    always_ff @(posedge clk_i) begin
      if (read) begin
        half_q <= addr_i[0];
      end
    end

    assign rdata_o = half_q ? rdata_row[32+:WIDTH] : rdata_row[0+:WIDTH];

    `HII_ASSERT_INIT(PairRowWidth_A, RowWidth == AddrWidth - 1)

  end else if (UseSplit) begin : gen_split
    localparam int unsigned Banks = DEPTH / SplitDepth;
    localparam int unsigned BankWidth = Banks > 1 ? $clog2(Banks) : 1;
    localparam int unsigned BankSlots = 1 << BankWidth;
    localparam int unsigned HighWidth = WIDTH - SplitLowWidth;

    // Slots past the last bank read zero, so the select never leaves the array
    logic [BankSlots-1:0][SplitLowWidth-1:0] rdata_low;
    logic [BankSlots-1:0][1:0][SplitHighWidth-1:0] rdata_high;
    logic [BankWidth-1:0] bank;
    logic [BankWidth-1:0] bank_q;  // bank of the last read
    logic side_q;  // upper-bit macro of the last read

    if (Banks > 1) begin : gen_bank
      assign bank = addr_i[AddrWidth-1:13];
    end else begin : gen_one_bank
      assign bank = '0;
    end

    for (genvar index = 0; index < Banks; index++) begin : gen_banks
      logic bank_req;

      assign bank_req = req && bank == BankWidth'(index);

      hii_sram_macro #(
          .DEPTH(SplitDepth),
          .WIDTH(SplitLowWidth)
      ) u_low (
          .clk_i  (clk_i),
          .ram_rst_ni(ram_rst_ni),
          .req_i  (bank_req),
          .we_i   (we_i),
          .addr_i (addr_i[12:0]),
          .wdata_i(wdata_i[SplitLowWidth-1:0]),
          .wmask_i('1),
          .rdata_o(rdata_low[index])
      );

      for (genvar side = 0; side < 2; side++) begin : gen_high
        hii_sram_macro #(
            .DEPTH(SplitDepth / 2),
            .WIDTH(SplitHighWidth)
        ) u_high (
            .clk_i  (clk_i),
            .ram_rst_ni(ram_rst_ni),
            .req_i  (bank_req && addr_i[12] == 1'(side)),
            .we_i   (we_i),
            .addr_i (addr_i[11:0]),
            .wdata_i(SplitHighWidth'(wdata_i[WIDTH-1:SplitLowWidth])),
            .wmask_i(SplitHighWidth'({HighWidth{1'b1}})),
            .rdata_o(rdata_high[index][side])
        );
      end
    end

    for (genvar index = Banks; index < BankSlots; index++) begin : gen_empty_banks
      assign rdata_low[index]  = '0;
      assign rdata_high[index] = '0;
    end

    always_ff @(posedge clk_i) begin
      if (read) begin
        bank_q <= bank;
        side_q <= addr_i[12];
      end
    end

    assign rdata_o = {rdata_high[bank_q][side_q][HighWidth-1:0], rdata_low[bank_q]};

  end else begin : gen_tiles
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned RowSelectWidth = TileRows > 1 ? $clog2(TileRows) : 1;
    localparam int unsigned RowSlots = 1 << RowSelectWidth;
    localparam int unsigned PaddedWidth = TileColumns * TileWidth;

    logic [PaddedWidth-1:0] wdata_padded;
    logic [PaddedWidth-1:0] wmask_padded;
    logic [RowSlots-1:0][PaddedWidth-1:0] rdata_rows;
    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowSelectWidth-1:0] row;
    logic [RowSelectWidth-1:0] row_q;  // tile row of the last read

    assign wdata_padded = PaddedWidth'(wdata_i);
    assign wmask_padded = PaddedWidth'({WIDTH{1'b1}});

    if (TileRows > 1) begin : gen_row
      assign row = addr_i[AddrWidth-1:TileAddrWidth];
      assign tile_addr = addr_i[TileAddrWidth-1:0];
    end else begin : gen_one_row
      assign row = '0;
      assign tile_addr = TileAddrWidth'(addr_i);
    end

    for (genvar tile_row = 0; tile_row < TileRows; tile_row++) begin : gen_rows
      for (genvar column = 0; column < TileColumns; column++) begin : gen_columns
        hii_sram_macro #(
            .DEPTH(TileDepth),
            .WIDTH(TileWidth)
        ) u_tile (
            .clk_i  (clk_i),
            .ram_rst_ni(ram_rst_ni),
            .req_i  (req && row == RowSelectWidth'(tile_row)),
            .we_i   (we_i),
            .addr_i (tile_addr),
            .wdata_i(wdata_padded[column*TileWidth+:TileWidth]),
            .wmask_i(wmask_padded[column*TileWidth+:TileWidth]),
            .rdata_o(rdata_rows[tile_row][column*TileWidth+:TileWidth])
        );
      end
    end

    for (genvar tile_row = TileRows; tile_row < RowSlots; tile_row++) begin : gen_empty_rows
      assign rdata_rows[tile_row] = '0;
    end

    always_ff @(posedge clk_i) begin
      if (read) begin
        row_q <= row;
      end
    end

    assign rdata_o = rdata_rows[row_q][WIDTH-1:0];
  end

`endif

  `HII_ASSERT_INIT(DepthAtLeastTwo_A, DEPTH >= 2)
  `HII_ASSERT(AddressInRange_A, req |-> 32'(addr_i) < DEPTH, clk_i, 1'b1)

endmodule
