// Encodings and structures of the JTAG debug port.
package hii_dbg_pkg;

  // ---------------------------------------------------------------------------
  // TAP
  // ---------------------------------------------------------------------------
  localparam int unsigned IrWidth = 5;
  localparam int unsigned IdcodeWidth = 32;

  // IrDebug selects core 0, and IrDebug1 core 1 in the cluster build only
  typedef enum logic [IrWidth-1:0] {
    IrIdcode = 5'h01,
    IrDebug  = 5'h08,
    IrDebug1 = 5'h09,
    IrBypass = 5'h1F
  } ir_e;

  // Version 1, part 0x0D5F, JEDEC bank 0 ID 0 (no manufacturer)
  localparam logic [IdcodeWidth-1:0] Idcode = 32'h10D5_F001;

  // The two least significant bits are fixed by IEEE 1149.1
  localparam logic [IrWidth-1:0] IrCapture = 5'b00001;

  // ---------------------------------------------------------------------------
  // DEBUG COMMAND REGISTER
  // ---------------------------------------------------------------------------
  localparam int unsigned CmdAddrWidth = 22;
  localparam int unsigned CmdDataWidth = 16;

  typedef enum logic [2:0] {
    OpNop      = 3'd0,
    OpHalt     = 3'd1,
    OpResume   = 3'd2,
    OpStep     = 3'd3,
    OpRegRead  = 3'd4,
    OpRegWrite = 3'd5,
    OpMemRead  = 3'd6,
    OpMemWrite = 3'd7
  } dbg_op_e;

  typedef struct packed {
    dbg_op_e                 op;
    logic [CmdAddrWidth-1:0] addr;
    logic [CmdDataWidth-1:0] data;
  } dbg_cmd_t;

  localparam int unsigned CmdWidth = $bits(dbg_cmd_t);

  typedef enum logic [2:0] {
    StatusDone      = 3'd0,
    StatusBusy      = 3'd1,
    StatusError     = 3'd2,
    StatusReset     = 3'd3,
    StatusNotHalted = 3'd4
  } dbg_status_e;

  typedef struct packed {
    dbg_status_e             status;
    logic [CmdDataWidth-1:0] data;
  } dbg_rsp_t;

  // Fields of the command address
  localparam int unsigned AddrProgBit = 21;  // program space over data space
  localparam int unsigned ProgAddrWidth = 21;  // byte address of the program space
  localparam int unsigned RegPartLsb = 6;  // bits 7:6 pick the 16-bit part of a register

  typedef enum logic [1:0] {
    PartLow  = 2'd0,  // bits 15:0
    PartHigh = 2'd1,  // bits 31:16
    PartExt  = 2'd2   // bits 39:32
  } reg_part_e;

  // ---------------------------------------------------------------------------
  // DEBUG REGISTERS
  // ---------------------------------------------------------------------------
  localparam int unsigned Breakpoints = 4;
  localparam int unsigned Watchpoints = 2;

  localparam logic [hii_pkg::RegIdxWidth-1:0] RegDbgCtrl = 6'h39;
  localparam logic [hii_pkg::RegIdxWidth-1:0] RegBp0 = 6'h3A;
  localparam logic [hii_pkg::RegIdxWidth-1:0] RegWp0 = 6'h3E;

  // DBG_CTRL bits
  localparam int unsigned CtrlHaltOnReset = 0;
  localparam int unsigned CtrlBpEnable = 1;  // bits 4:1
  localparam int unsigned CtrlWpEnable = 5;  // bits 6:5
  localparam int unsigned CtrlWidth = 7;
  localparam int unsigned CtrlHaltGroup = 7;  // cluster build only

  typedef struct packed {
    logic        enable;
    logic [23:0] addr;    // program byte address
  } dbg_bp_t;

  typedef struct packed {
    logic        enable;
    logic [15:0] addr;    // data word address
    logic [15:0] mask;    // a set bit leaves that address bit out of the compare
  } dbg_wp_t;

  // ---------------------------------------------------------------------------
  // CORE SIDE
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RunHalt   = 2'd0,
    RunResume = 2'd1,
    RunStep   = 2'd2
  } dbg_run_e;

  // Held until the core answers
  typedef struct packed {
    logic     valid;
    dbg_run_e op;
  } dbg_run_req_t;

  typedef struct packed {
    logic valid;
    logic error;
  } dbg_run_rsp_t;

  // Core register access while halted, held until the core answers
  typedef struct packed {
    logic                            valid;
    logic                            write;
    logic [hii_pkg::RegIdxWidth-1:0] index;
    reg_part_e                       part;
    logic [CmdDataWidth-1:0]         wdata;
  } dbg_reg_req_t;

  typedef struct packed {
    logic                    valid;
    logic [CmdDataWidth-1:0] rdata;
    logic                    error;
  } dbg_reg_rsp_t;

endpackage
