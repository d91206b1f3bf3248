// AXI4 master widths, codes and the request and response structures of its sources.
package hii_axi_pkg;

  // Each user takes the constants of its own source
  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned AxiAddrWidth = 32;
  localparam int unsigned AxiDataWidth = 64;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = 4;

  typedef logic [AxiAddrWidth-1:0] axi_addr_t;
  typedef logic [AxiDataWidth-1:0] axi_data_t;
  typedef logic [AxiStrbWidth-1:0] axi_strb_t;
  typedef logic [AxiIdWidth-1:0] axi_id_t;

  // ---------------------------------------------------------------------------
  // MAP AND CODES
  // ---------------------------------------------------------------------------
  localparam axi_addr_t AxiProgBase = 32'h8000_0000;  // plus the program byte address
  localparam axi_addr_t AxiDataBase = 32'h4000_0000;  // plus twice the external word address

  localparam axi_id_t IdRefill = 4'd0;
  localparam axi_id_t IdLoad = 4'd1;
  localparam axi_id_t IdStore = 4'd2;

  typedef enum logic [1:0] {
    BurstFixed = 2'b00,
    BurstIncr  = 2'b01,
    BurstWrap  = 2'b10
  } axi_burst_e;

  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExokay = 2'b01,
    RespSlverr = 2'b10,
    RespDecerr = 2'b11
  } axi_resp_e;

  // Bytes per beat as AxSIZE
  typedef enum logic [2:0] {
    Size1 = 3'd0,
    Size2 = 3'd1,
    Size4 = 3'd2,
    Size8 = 3'd3
  } axi_size_e;

  localparam logic [3:0] CacheRefill = 4'b0010;  // modifiable
  localparam logic [3:0] CacheData = 4'b0000;  // device, non-bufferable
  localparam int unsigned ProtPrivileged = 0;  // AxPROT bits
  localparam int unsigned ProtInstruction = 2;
  localparam logic [7:0] RefillLen = 8'd1;  // two beats per 16-byte line

  // ---------------------------------------------------------------------------
  // SOURCES
  // ---------------------------------------------------------------------------
  // Cache refill: addr is the 8-byte half of the line holding the missed word
  typedef struct packed {
    logic      valid;
    axi_addr_t addr;
    logic      user;
  } axi_refill_req_t;

  typedef struct packed {
    logic      valid;
    axi_data_t data;
    logic      err;
    logic      last;
  } axi_refill_rsp_t;

  // External load: 32 bits when wide, else 16 bits, right-aligned in the response
  typedef struct packed {
    logic      valid;
    axi_addr_t addr;
    logic      wide;
    logic      user;
  } axi_load_req_t;

  typedef struct packed {
    logic        valid;
    logic [31:0] data;
    logic        err;
  } axi_load_rsp_t;

  // Write-buffer store: 32 bits when wide, else data[15:0]
  typedef struct packed {
    logic        valid;
    axi_addr_t   addr;
    logic        wide;
    logic [31:0] data;
    logic        user;
  } axi_store_req_t;

  typedef struct packed {
    logic valid;
    logic err;
  } axi_store_rsp_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
