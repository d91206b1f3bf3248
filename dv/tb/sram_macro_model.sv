// Behavioural single-port SRAM macros whose enables arrive later than their address and data.
package sram_macro_pkg;

  // Set by the bench before the first clock edge
  realtime enable_delay = 3.0;  // ns, transport delay of A_MEN, A_WEN and A_REN
  longint unsigned cycle = 0;  // the bench's clk_i cycle, for messages

  // Totals over every macro
  int unsigned writes = 0;
  int unsigned lost_writes = 0;  // presented and not made, at an edge where the pins moved
  int unsigned moved_edges = 0;  // edges where a pin moved within enable_delay before it
  int unsigned failures = 0;

  // Writes presented at the edge of cycle watch_cycle (the reset edge), by kind of memory
  longint unsigned watch_cycle = 0;
  int unsigned cut_writes[string];
  int unsigned moved_writes[string];  // of those, the ones whose pins moved before the edge

  // Every macro takes part in a whole-memory compare when the bench triggers it
  event compare;
  int unsigned macros = 0;
  int unsigned compared = 0;  // macros that have answered the last compare

  function automatic bit contains(string text, string part);
    for (int index = 0; index + part.len() <= text.len(); index++) begin
      if (text.substr(index, index + part.len() - 1) == part) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The memory a macro belongs to, from its instance path
  function automatic string kind_of(string path);
    if (contains(path, "u_itcm")) return "ITCM";
    if (contains(path, "u_icache")) return "cache";
    if (contains(path, "u_dmem")) return "DTCM";
    return "other";
  endfunction

endpackage

// One array of 2^ADDR_BITS rows of DATA_BITS. The address, data and mask pins are sampled at the
// rising edge of A_CLK. The enables are taken as they stood enable_delay before that edge, which
// models an enable path slower than the address and data path. Beside the array the model keeps
// a shadow that takes every write as presented, that is with the pins as they stood
// enable_delay before the edge. The two differ only where a pin moved in that window.
module sram_macro_model #(
    parameter int unsigned ADDR_BITS = 10,
    parameter int unsigned DATA_BITS = 64,
    parameter string       CELL      = ""
) (
    input  logic                 A_CLK,
    input  logic                 A_MEN,
    input  logic                 A_WEN,
    input  logic                 A_REN,
    input  logic [ADDR_BITS-1:0] A_ADDR,
    input  logic [DATA_BITS-1:0] A_DIN,
    input  logic [DATA_BITS-1:0] A_BM,
    output logic [DATA_BITS-1:0] A_DOUT
);

  timeunit 1ns; timeprecision 10ps;

  import sram_macro_pkg::*;

  localparam int unsigned Rows = 2 ** ADDR_BITS;

  typedef logic [ADDR_BITS-1:0] addr_t;
  typedef logic [DATA_BITS-1:0] data_t;

  typedef struct packed {
    logic  men;
    logic  wen;
    logic  ren;
    addr_t addr;
    data_t din;
    data_t bm;
  } pins_t;

  data_t           memory[Rows];
  data_t           shadow[Rows];
  longint unsigned written_at[Rows];  // cycle of the last write made to the row
  data_t           read_q;
  string           kind;
  string           path;
  pins_t           pins;
  pins_t           late;  // the pins as they stood enable_delay ago

  assign pins   = '{A_MEN, A_WEN, A_REN, A_ADDR, A_DIN, A_BM};
  assign A_DOUT = read_q;

  // The path of this instance, without the function's own name
  function automatic string instance_path();
    string name;
    name = $sformatf("%m");
    for (int index = name.len() - 1; index > 0; index--) begin
      if (name[index] == ".") return name.substr(0, index - 1);
    end
    return name;
  endfunction

  function automatic data_t merge(data_t old, data_t din, data_t bm);
    return (old & ~bm) | (din & bm);
  endfunction

  // ---------------------------------------------------------------------------
  // CONTENTS
  // ---------------------------------------------------------------------------
  // Random contents, so that a word cleared to zero differs from what it held
  initial begin
    path = instance_path();
    kind = kind_of(path);
    macros++;
    for (int unsigned row = 0; row < Rows; row++) begin
      data_t value;
      for (int unsigned bit_index = 0; bit_index < DATA_BITS; bit_index += 32) begin
        value = data_t'({value, $urandom()});
      end
      memory[row] = value;
      shadow[row] = value;
      written_at[row] = 0;
    end
    read_q = '0;
  end

  // ---------------------------------------------------------------------------
  // TRANSPORT DELAY
  // ---------------------------------------------------------------------------
  // Every change is carried on its own, so that a short pulse is kept
  initial begin
    late = '0;
    forever begin
      @(pins);
      fork
        automatic pins_t value = pins;
        /* verilator lint_off ZERODLY */
        #(enable_delay) late = value;
        /* verilator lint_on ZERODLY */
      join_none
    end
  end

  // ---------------------------------------------------------------------------
  // ACCESS
  // ---------------------------------------------------------------------------
  always @(posedge A_CLK) begin
    pins_t presented;
    data_t old;
    presented = late;
    old = shadow[presented.addr];
    if (presented != pins) moved_edges++;

    // the array: late enables, present address and data
    if (late.men && late.wen) begin
      memory[A_ADDR] = merge(memory[A_ADDR], A_DIN, A_BM);
      written_at[A_ADDR] = cycle;
      writes++;
      if (late.ren) read_q <= memory[A_ADDR];
    end else if (late.men && late.ren) begin
      read_q <= memory[A_ADDR];
    end

    // the shadow: the write as presented, made or lost as a whole
    if (presented.men && presented.wen) begin
      if (cycle == watch_cycle) begin
        cut_writes[kind]++;
        if (presented != pins) moved_writes[kind]++;
      end
      shadow[presented.addr] = merge(old, presented.din, presented.bm);
      if (memory[presented.addr] == old && shadow[presented.addr] != old) begin
        shadow[presented.addr] = old;
        lost_writes++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COMPARE
  // ---------------------------------------------------------------------------
  // Every row against the shadow. A row that differs is reported and given back its expected
  // value, so that the same fault at a later reset changes it again and is seen again.
  initial begin
    forever begin
      @(compare);
      for (int unsigned row = 0; row < Rows; row++) begin
        if (memory[row] != shadow[row]) begin
          failures++;
          if (failures <= 40) begin
            $display("FAIL cycle %0d: %s %s %s row 0x%0h: expected 0x%0h, seen 0x%0h",
                     written_at[row], kind, CELL, path, row, shadow[row], memory[row]);
          end
          memory[row] = shadow[row];
        end
      end
      compared++;
    end
  end

  // Backdoor for the bench
  function automatic data_t peek(int unsigned row);
    return memory[row];
  endfunction

endmodule

// ---------------------------------------------------------------------------
// CELLS
// ---------------------------------------------------------------------------
// The cells of the PDK that the RAM wrappers use at the default parameters, with the ports of
// the PDK's cells. The BIST port must stay disabled.
`define SRAM_MACRO_BM_BIST(CELL_NAME, ADDR_WIDTH, DATA_WIDTH) \
module CELL_NAME ( \
    input  logic                  A_CLK, \
    input  logic                  A_MEN, \
    input  logic                  A_WEN, \
    input  logic                  A_REN, \
    input  logic [ADDR_WIDTH-1:0] A_ADDR, \
    input  logic [DATA_WIDTH-1:0] A_DIN, \
    input  logic                  A_DLY, \
    output logic [DATA_WIDTH-1:0] A_DOUT, \
    input  logic [DATA_WIDTH-1:0] A_BM, \
    input  logic                  A_BIST_CLK, \
    input  logic                  A_BIST_EN, \
    input  logic                  A_BIST_MEN, \
    input  logic                  A_BIST_WEN, \
    input  logic                  A_BIST_REN, \
    input  logic [ADDR_WIDTH-1:0] A_BIST_ADDR, \
    input  logic [DATA_WIDTH-1:0] A_BIST_DIN, \
    input  logic [DATA_WIDTH-1:0] A_BIST_BM \
); \
  sram_macro_model #( \
      .ADDR_BITS(ADDR_WIDTH), \
      .DATA_BITS(DATA_WIDTH), \
      .CELL(`"CELL_NAME`") \
  ) u_model ( \
      .A_CLK (A_CLK), \
      .A_MEN (A_MEN), \
      .A_WEN (A_WEN), \
      .A_REN (A_REN), \
      .A_ADDR(A_ADDR), \
      .A_DIN (A_DIN), \
      .A_BM  (A_BM), \
      .A_DOUT(A_DOUT) \
  ); \
  BistOff_A : assert property (@(posedge A_CLK) A_BIST_EN === 1'b0); \
  wire unused = ^{A_DLY, A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, \
                  A_BIST_DIN, A_BIST_BM}; \
endmodule

`SRAM_MACRO_BM_BIST(RM_IHPSG13_1P_1024x64_c2_bm_bist, 10, 64)
`SRAM_MACRO_BM_BIST(RM_IHPSG13_1P_256x48_c2_bm_bist, 8, 48)
`SRAM_MACRO_BM_BIST(RM_IHPSG13_1P_4096x8_c3_bm_bist, 12, 8)

// No mask and no BIST port: every write is of the whole word
module RM_IHPSG13_1P_8192x32_c4 (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [12:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT
);
  sram_macro_model #(
      .ADDR_BITS(13),
      .DATA_BITS(32),
      .CELL("RM_IHPSG13_1P_8192x32_c4")
  ) u_model (
      .A_CLK (A_CLK),
      .A_MEN (A_MEN),
      .A_WEN (A_WEN),
      .A_REN (A_REN),
      .A_ADDR(A_ADDR),
      .A_DIN (A_DIN),
      .A_BM  ('1),
      .A_DOUT(A_DOUT)
  );
  wire unused = A_DLY;
endmodule
