// Shared widths, encodings and inter-unit structures of the Hiiumaa-DSP complex.
package hii_pkg;

  // Constants of units not built yet are part of the package already
  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned PcWidth = 24;  // program byte address
  localparam int unsigned DataAddrWidth = 16;  // data word address
  localparam int unsigned WordWidth = 16;
  localparam int unsigned AccWidth = 40;
  localparam int unsigned RegIdxWidth = 6;
  localparam int unsigned WindowBytes = 8;  // decode window at the queue head
  localparam int unsigned MaxPacketBytes = 6;
  localparam int unsigned DmemCheckWidth = 6;  // (22,16) SECDED
  localparam int unsigned ImemCheckWidth = 7;  // (39,32) SECDED

  typedef logic [PcWidth-1:0] pc_t;
  typedef logic [DataAddrWidth-1:0] daddr_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [AccWidth-1:0] acc_t;

  // ---------------------------------------------------------------------------
  // ADDRESS MAP
  // ---------------------------------------------------------------------------
  localparam pc_t ExtProgBase = 24'h10_0000;  // program space served by the cache
  localparam daddr_t MmrBase = 16'h8000;
  localparam daddr_t MmrLast = 16'h83FF;
  localparam daddr_t ExtDataBase = 16'hC000;

  // Memory-mapped register blocks inside 0x8000..0x83FF
  localparam daddr_t MmrCoreBase = 16'h8000;  // core registers, index * 2 (+1 for the high half)
  localparam daddr_t MmrPfuBase = 16'h8080;  // vector base, control
  localparam daddr_t MmrIntcBase = 16'h8100;
  localparam daddr_t MmrMpuBase = 16'h8180;
  localparam daddr_t MmrErrBase = 16'h8200;
  localparam daddr_t MmrDbgBase = 16'h8280;
  localparam daddr_t MmrXmemBase = 16'h8300;
  localparam daddr_t MmrCacheBase = 16'h8310;
  localparam daddr_t MmrDmemBase = 16'h8320;
  localparam daddr_t MmrUnitBase = 16'h8100;  // first register the AXI slave reaches
  localparam int unsigned MmrBlockWords = 128;  // error unit block 0x8200..0x827F
  localparam daddr_t MmrClusterBase = 16'h8330;  // cluster build only, shared by the cores

  // AXI slave map (byte addresses)
  localparam logic [31:0] SlvItcmBase = 32'h0000_0000;
  localparam logic [31:0] SlvDtcmBase = 32'h0010_0000;
  localparam logic [31:0] SlvMmrBase = 32'h0020_0000;
  localparam logic [31:0] SlvMmrBytes = 32'h0000_0800;
  localparam logic [31:0] SlvMmr1Base = 32'h0020_0800;  // core 1's register window
  localparam logic [31:0] SlvItcm1Base = 32'h0040_0000;  // core 1's ITCM

  // ---------------------------------------------------------------------------
  // CLUSTER
  // ---------------------------------------------------------------------------
  localparam int unsigned MaxCores = 2;
  localparam int unsigned Semaphores = 8;
  localparam daddr_t MmrCoreId = 16'h8330;  // reading core's number
  localparam daddr_t MmrDoorbell = 16'h8332;  // DBELL[k] at + k, drives core k's doorbell line
  localparam daddr_t MmrSemaphore = 16'h8338;  // SEM[s] at + s
  localparam daddr_t MmrDbCfg = 16'h8146;  // doorbell line configuration in the controller
  localparam daddr_t MmrDbPend = 16'h8147;  // doorbell line pending bit
  localparam int unsigned DoorbellSlot = 80;  // after the slots of 64 lines

  // ---------------------------------------------------------------------------
  // REGISTER INDEX (mov, push, pop, trace)
  // ---------------------------------------------------------------------------
  typedef enum logic [RegIdxWidth-1:0] {
    RegA0   = 6'h00,
    RegA1   = 6'h01,
    RegA2   = 6'h02,
    RegA3   = 6'h03,
    RegT0   = 6'h04,
    RegT1   = 6'h05,
    RegT2   = 6'h06,
    RegT3   = 6'h07,
    RegR0   = 6'h08,
    RegR1   = 6'h09,
    RegR2   = 6'h0A,
    RegR3   = 6'h0B,
    RegR4   = 6'h0C,
    RegR5   = 6'h0D,
    RegR6   = 6'h0E,
    RegR7   = 6'h0F,
    RegC    = 6'h10,
    RegSp   = 6'h11,
    RegSsp  = 6'h12,
    RegTrn0 = 6'h13,
    RegTrn1 = 6'h14,
    RegSt0  = 6'h15,
    RegSt1  = 6'h16,
    RegSt2  = 6'h17,
    RegReta = 6'h18,
    RegCfct = 6'h19,
    RegBrc0 = 6'h1A,
    RegBrc1 = 6'h1B,
    RegRsa0 = 6'h1C,
    RegRea0 = 6'h1D,
    RegRsa1 = 6'h1E,
    RegRea1 = 6'h1F,
    RegBk0  = 6'h20,
    RegBk1  = 6'h21,
    RegBk2  = 6'h22,
    RegBk3  = 6'h23,
    RegBk4  = 6'h24,
    RegBk5  = 6'h25,
    RegBk6  = 6'h26,
    RegBk7  = 6'h27,
    RegBkc  = 6'h28,
    RegVbr  = 6'h29,
    RegRptc = 6'h2A,
    RegBsa0 = 6'h30,
    RegBsa1 = 6'h31,
    RegBsa2 = 6'h32,
    RegBsa3 = 6'h33,
    RegBsa4 = 6'h34,
    RegBsa5 = 6'h35,
    RegBsa6 = 6'h36,
    RegBsa7 = 6'h37,
    RegBsac = 6'h38
  } reg_idx_e;

  localparam int unsigned NumRegIdx = 64;
  typedef logic [NumRegIdx-1:0] reg_mask_t;

  // AU register number (4 bits) used by the 16-bit AU ops
  localparam logic [3:0] AuC = 4'd12;
  localparam logic [3:0] AuSp = 4'd13;

  // ---------------------------------------------------------------------------
  // STATUS BITS
  // ---------------------------------------------------------------------------
  // st0 flags
  localparam int unsigned St0Tc1 = 0;
  localparam int unsigned St0Tc2 = 1;
  localparam int unsigned St0Carry = 2;
  localparam int unsigned St0Ov0 = 4;  // OV0..OV3 in bits 4..7
  // st1 modes
  localparam int unsigned St1Frct = 0;
  localparam int unsigned St1Rdm = 1;
  localparam int unsigned St1Satd = 2;
  localparam int unsigned St1M40 = 3;
  localparam int unsigned St1Sxmd = 4;
  localparam int unsigned St1Sata = 5;
  localparam int unsigned St1Intm = 14;
  localparam int unsigned St1Um = 15;
  localparam word_t St0WriteMask = 16'h00F7;
  localparam word_t St1WriteMask = 16'hC03F;
  localparam word_t St2WriteMask = 16'h01FF;  // r0..r7, c
  localparam word_t St1ResetValue = 16'h4000;  // supervisor, interrupts masked

  // cfct layout
  localparam int unsigned CfctRptcLsb = 0;  // remaining rpt count, 8 bits
  localparam int unsigned CfctNmiEntry = 11;  // written by an error-NMI entry
  localparam int unsigned CfctLineEntry = 12;  // written by an interrupt-line entry
  localparam int unsigned CfctRptAct = 13;
  localparam int unsigned CfctRptb0Act = 14;
  localparam int unsigned CfctRptb1Act = 15;

  // ---------------------------------------------------------------------------
  // OPCODES (first byte bits 6:0; bit 7 is the parallel-enable bit)
  // ---------------------------------------------------------------------------
  typedef enum logic [6:0] {
    OpNop     = 7'h00,
    OpRet     = 7'h01,
    OpReti    = 7'h02,
    OpIdle    = 7'h03,
    OpTrap    = 7'h04,
    OpIsync   = 7'h05,
    OpEi      = 7'h06,
    OpDi      = 7'h07,
    OpAluR    = 7'h08,
    OpAlu2R   = 7'h09,
    OpCmpsel  = 7'h0A,
    OpShiftT  = 7'h0B,
    OpNormExp = 7'h0C,
    OpPush    = 7'h0D,
    OpPop     = 7'h0E,
    OpRpt     = 7'h0F,
    OpLd      = 7'h10,
    OpSt      = 7'h11,
    OpSth     = 7'h12,
    OpLdl     = 7'h13,
    OpStl     = 7'h14,
    OpAluM    = 7'h15,
    OpAlu2M   = 7'h16,
    OpMacM    = 7'h17,
    OpMacR    = 7'h18,
    OpMacC    = 7'h19,
    OpBitM    = 7'h1A,
    OpShiftK  = 7'h1B,
    OpMovR    = 7'h1C,
    OpMovMm   = 7'h1D,
    OpAuR     = 7'h1E,
    OpAdR     = 7'h1F,
    OpB       = 7'h20,
    OpCall    = 7'h21,
    OpRptb    = 7'h22,
    OpBtstR   = 7'h23,
    OpLda0    = 7'h28,  // 0x28..0x2F: lda rN, #k16
    OpLdK     = 7'h30,
    OpAluK    = 7'h31,
    OpAuK     = 7'h32,
    OpAdK     = 7'h33,
    OpBcc     = 7'h34,
    OpCcall   = 7'h35,
    OpMac2    = 7'h36,
    OpMas2    = 7'h37,
    OpMpy2    = 7'h38,
    OpBl      = 7'h3A,
    OpCalll   = 7'h3B,
    OpStK     = 7'h3C,
    OpLdX     = 7'h40,  // 0x40..0x48: long-offset forms of 0x10..0x15, 0x16, 0x17, 0x1A
    OpStX     = 7'h41,
    OpSthX    = 7'h42,
    OpLdlX    = 7'h43,
    OpStlX    = 7'h44,
    OpAluMX   = 7'h45,
    OpAlu2MX  = 7'h46,
    OpMacMX   = 7'h47,
    OpBitMX   = 7'h48,
    OpRptbl   = 7'h49,
    OpLdlK    = 7'h50,
    OpStKX    = 7'h51
  } opcode_e;

  // Instruction length from the first byte
  // The length depends on opcode bits 6:3 only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [2:0] insn_length(logic [7:0] first_byte);
    unique case (first_byte[6:3])
      4'h0: return 3'd1;
      4'h1: return 3'd2;
      4'h2, 4'h3, 4'h4, 4'h5: return 3'd3;
      4'h6, 4'h7: return 3'd4;
      4'h8, 4'h9: return 3'd5;
      4'hA: return 3'd6;
      default: return 3'd1;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // FIELD ENCODINGS
  // ---------------------------------------------------------------------------
  // Smem mode (bits 7:4 of the operand byte)
  typedef enum logic [3:0] {
    SmNone      = 4'd0,   // *rN
    SmPostInc   = 4'd1,   // *rN+
    SmPostDec   = 4'd2,   // *rN-
    SmPostT0    = 4'd3,   // *rN+t0
    SmPostSubT0 = 4'd4,   // *rN-t0
    SmPostT1    = 4'd5,   // *rN+t1
    SmPostSubT1 = 4'd6,   // *rN-t1
    SmBitRev    = 4'd7,   // *rN+t0b
    SmOffset    = 4'd8,   // *rN(#k16)
    SmPreAdd    = 4'd9,   // *+rN(#k16)
    SmPostAdd   = 4'd10,  // *rN+(#k16)
    SmAbs       = 4'd11,  // *(#k16)
    SmSp        = 4'd12   // *sp(#k16)
  } smem_mode_e;

  // 40-bit ALU function
  typedef enum logic [3:0] {
    AluAdd   = 4'd0,
    AluSub   = 4'd1,
    AluAnd   = 4'd2,
    AluOr    = 4'd3,
    AluXor   = 4'd4,
    AluMin   = 4'd5,
    AluMax   = 4'd6,
    AluNeg   = 4'd7,
    AluAbs   = 4'd8,
    AluNot   = 4'd9,
    AluRnd   = 4'd10,
    AluSat   = 4'd11,
    AluMov   = 4'd12,
    AluCmpEq = 4'd13,
    AluCmpLt = 4'd14,
    AluCmpLe = 4'd15
  } alu_fn_e;

  typedef enum logic [1:0] {
    Alu2Add    = 2'd0,
    Alu2Sub    = 2'd1,
    Alu2AddSub = 2'd2,
    Alu2SubAdd = 2'd3
  } alu2_fn_e;

  typedef enum logic [1:0] {
    MacMpy = 2'd0,
    MacMac = 2'd1,
    MacMas = 2'd2
  } mac_kind_e;

  typedef enum logic [1:0] {
    ShiftArith   = 2'd0,
    ShiftLogical = 2'd1,
    ShiftRotate  = 2'd2
  } shift_kind_e;

  typedef enum logic [1:0] {
    BitTest   = 2'd0,
    BitSet    = 2'd1,
    BitClear  = 2'd2,
    BitInvert = 2'd3
  } bit_kind_e;

  typedef enum logic [3:0] {
    AuAdd  = 4'd0,
    AuSub  = 4'd1,
    AuAnd  = 4'd2,
    AuOr   = 4'd3,
    AuXor  = 4'd4,
    AuMov  = 4'd5,
    AuSfta = 4'd6,
    AuSftl = 4'd7,
    AuNeg  = 4'd8
  } au_fn_e;

  // Condition field {operand[4:0], test[2:0]}
  localparam logic [4:0] CondFlags = 5'd16;

  // ---------------------------------------------------------------------------
  // FAULTS AND VECTORS
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    FaultNone        = 4'd0,
    FaultNmi         = 4'd1,
    FaultIllegal     = 4'd2,
    FaultPrivilege   = 4'd3,
    FaultMpuFetch    = 4'd4,
    FaultMpuRead     = 4'd5,
    FaultMpuWrite    = 4'd6,
    FaultFetchBus    = 4'd7,
    FaultLoadBus     = 4'd8,
    FaultEcc         = 4'd9,
    FaultParity      = 4'd10,
    FaultTrap        = 4'd11,
    FaultDataAccess  = 4'd12,
    FaultFetchAccess = 4'd13,
    FaultEntry       = 4'd14
  } fault_e;

  localparam int unsigned VectorSlotBytes = 8;
  localparam int unsigned FirstIrqSlot = 16;

  // ---------------------------------------------------------------------------
  // FETCH AND QUEUE
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    FetchOk     = 3'd0,
    FetchEcc    = 3'd1,  // uncorrectable code error in the fetched word
    FetchBus    = 3'd2,  // AXI error response on the refill
    FetchMpu    = 3'd3,
    FetchAccess = 3'd4,  // address outside every program region
    FetchParity = 3'd5   // the MPU check read a region with bad parity
  } fetch_err_e;

  // One byte at the queue head
  typedef struct packed {
    logic       valid;
    logic [7:0] data;
    fetch_err_e err;
    logic       user;       // mode the byte was fetched under
    logic       btb_taken;  // fetch left the sequential path after this byte
  } iq_byte_t;

  // Decode window: bytes 0..7 from the head, byte i at address pc + i. Valid bytes are
  // contiguous from byte 0 and stop after a byte marked btb_taken.
  typedef struct packed {
    pc_t                        pc;
    iq_byte_t [WindowBytes-1:0] bytes;
  } iq_window_t;

  typedef enum logic [2:0] {
    RedirNone    = 3'd0,
    RedirDecode  = 3'd1,  // ret predicted in D, or a correction of the BTB or queue in D
    RedirLoop    = 3'd2,  // block-repeat loop-back whose start bytes are not queued
    RedirMispred = 3'd3,  // branch resolved in R
    RedirFlush   = 3'd4,  // exception or interrupt entry at W, reti, serialization refetch
    RedirSync    = 3'd5,  // isync: discard queued and cached code
    RedirPredict = 3'd6   // taken b, bcc or call predicted in D without a BTB mark
  } redir_kind_e;

  typedef struct packed {
    logic        valid;
    redir_kind_e kind;
    pc_t         target;
    logic        user;
    logic        use_alt;  // mispredict served from an alternate-path buffer
    logic        alt_tag;
  } redirect_t;

  // Alternate-path fill requested by D for a dispatched conditional branch
  typedef struct packed {
    logic valid;
    logic tag;     // buffer 0 or 1
    pc_t  target;  // first byte of the path not predicted
    logic user;
    logic spare;   // the head's fill can give this cycle's request to the predicted path
  } alt_fill_t;

  // BTB update from R (resolved branches)
  typedef struct packed {
    logic       valid;
    pc_t        pc;      // address of the branch's first byte
    pc_t        target;
    logic       taken;
    logic [2:0] len;
  } btb_update_t;

  // Block-repeat state that fetch follows as a prediction
  typedef struct packed {
    logic  active;
    pc_t   start;
    pc_t   last;    // address of the first byte of the last packet of the body
    word_t count;   // passes still to run after the current one
  } loop_level_t;

  // ---------------------------------------------------------------------------
  // DECODED PACKET
  // ---------------------------------------------------------------------------
  // Pointer used by a memory operand
  typedef enum logic [3:0] {
    PtrR0  = 4'd0,
    PtrR7  = 4'd7,
    PtrC   = 4'd8,
    PtrSp  = 4'd9,
    PtrSsp = 4'd10,
    PtrAbs = 4'd11   // address is the constant alone
  } ptr_sel_e;

  // Address-stage operation of a memory operand
  typedef enum logic [3:0] {
    AmNone      = 4'd0,   // address = ptr
    AmPostInc   = 4'd1,   // address = ptr, ptr += 1
    AmPostDec   = 4'd2,
    AmPostT0    = 4'd3,
    AmPostSubT0 = 4'd4,
    AmPostT1    = 4'd5,
    AmPostSubT1 = 4'd6,
    AmBitRev    = 4'd7,   // address = ptr, ptr = bitrev add of t0
    AmOffset    = 4'd8,   // address = ptr + k
    AmPreAdd    = 4'd9,   // ptr += k, address = ptr
    AmPostAdd   = 4'd10,  // address = ptr, ptr += k
    AmAbs       = 4'd11,  // address = k
    AmPush      = 4'd12,  // ptr = (ptr & ~1 if wide) - size, address = new ptr
    AmPop       = 4'd13,  // address = ptr (& ~1 if wide), ptr = address + size
    AmFrame     = 4'd14   // address = (ptr & ~1) + k, ptr = that address when step is set
  } addr_mode_e;

  typedef struct packed {
    logic       valid;
    logic       wide;   // 32-bit pair, address bit 0 ignored
    ptr_sel_e   ptr;
    addr_mode_e mode;
    logic       circ;   // '%' on the operand
    logic       step;   // this operand writes the pointer
    word_t      k;      // constant offset or absolute address
    daddr_t     addr;   // effective address, filled in AD
  } memop_t;

  // Pointer file: r0..r7, c, sp, ssp
  localparam int unsigned NumPtr = 11;
  localparam logic [3:0] PtrIdxC = 4'd8;
  localparam logic [3:0] PtrIdxSp = 4'd9;
  localparam logic [3:0] PtrIdxSsp = 4'd10;

  // Pointer value written in AD and carried to W
  typedef struct packed {
    logic       valid;
    logic [3:0] ptr;
    word_t      value;
  } ad_write_t;

  localparam int unsigned AdWrites = 4;

  // Pointer read captured in AD for a consumer in R or X
  typedef struct packed {
    logic       valid;
    logic [3:0] ptr;
    word_t      value;  // filled in AD
  } ptr_read_t;

  localparam int unsigned PtrReads = 3;

  // Address-stage AU op (lda, AD.R, AD.K)
  typedef struct packed {
    logic       valid;
    au_fn_e     fn;
    logic [3:0] dst;      // AU register number, r0..r7, c or sp
    logic       src_imm;
    logic [3:0] src;
    word_t      k;
  } adop_t;

  // Operand source of an X-stage unit
  typedef enum logic [2:0] {
    SrcNone = 3'd0,
    SrcReg  = 3'd1,  // register index
    SrcMemC = 3'd2,  // data read port C
    SrcMemD = 3'd3,  // data read port D
    SrcMemB = 3'd4,  // coefficient port B
    SrcImm  = 3'd5   // constant of the instruction
  } src_sel_e;

  typedef struct packed {
    logic       valid;
    mac_kind_e  kind;
    logic       rnd;
    logic [1:0] dst;    // accumulator
    src_sel_e   x_sel;  // SrcMemC, SrcMemD or SrcReg
    logic [1:0] x_t;    // t register when x_sel is SrcReg
    src_sel_e   y_sel;  // SrcMemB or SrcReg
    logic [1:0] y_t;
  } mac_op_t;

  typedef enum logic [1:0] {
    AluModeFull   = 2'd0,  // 40-bit function
    AluModeDual   = 2'd1,  // dual 16-bit add and subtract
    AluModeCmpsel = 2'd2,
    AluModeBtst   = 2'd3   // test bit k of an accumulator
  } alu_mode_e;

  typedef struct packed {
    logic       valid;
    alu_mode_e  mode;
    alu_fn_e    fn;       // alu2_fn_e in bits 1:0 for dual mode
    logic [1:0] dst;      // accumulator written
    src_sel_e   src_sel;  // SrcReg (accumulator src), SrcMemC/D, SrcImm
    logic [1:0] src;      // source accumulator
    logic       hi;       // memory or constant source shifted left 16
    logic       wide;     // memory source is a 32-bit pair
    logic [1:0] t;        // cmpsel branch metric
    logic       trn;      // cmpsel transition register
    logic       tc;       // TC1 (0) or TC2 (1) for compares and bit tests
    logic [5:0] bit_k;
  } alu_op_t;

  typedef enum logic [1:0] {
    ShOpShift = 2'd0,
    ShOpExp   = 2'd1,
    ShOpNorm  = 2'd2,
    ShOpStore = 2'd3   // sth: shift, round and saturate an accumulator for a high-half store
  } shift_op_e;

  typedef struct packed {
    logic        valid;
    shift_op_e   op;
    shift_kind_e kind;
    logic [1:0]  src;      // accumulator
    logic [1:0]  dst;      // accumulator
    logic        cnt_imm;
    logic [5:0]  cnt;      // signed constant count
    logic [1:0]  t;        // count register or exp/norm destination
    logic        rnd;      // sth rounding
  } shift_op_t;

  typedef struct packed {
    logic       valid;
    au_fn_e     fn;
    logic [3:0] dst;      // AU register number
    logic       src_imm;
    logic [3:0] src;
    word_t      k;
  } au_op_t;

  // Register moves, loads and immediates
  typedef struct packed {
    logic        valid;
    reg_idx_e    dst;
    src_sel_e    src_sel;  // SrcReg, SrcMemC, SrcMemD, SrcImm
    reg_idx_e    src;
    logic        hi;       // ldh: 16-bit value placed in bits 31:16
    logic        wide;     // 32-bit transfer
    logic [31:0] k;
  } mov_op_t;

  // Memory bit manipulation
  typedef struct packed {
    logic       valid;
    bit_kind_e  kind;
    logic [3:0] k;
    logic       tc;
  } bit_op_t;

  // Store data of a write port
  typedef enum logic [2:0] {
    StNone  = 3'd0,
    StReg   = 3'd1,  // register (low 16 or 32 bits)
    StHigh  = 3'd2,  // shifter store result
    StImm   = 3'd3,
    StMemC  = 3'd4,  // memory-to-memory move
    StBit   = 3'd5,  // bit manipulation result
    StFrame = 3'd6   // call or entry frame word pair
  } st_sel_e;

  typedef struct packed {
    st_sel_e  sel;
    reg_idx_e src;
    logic     frame_hi;  // frame pair {cfct, st1} instead of reta
  } st_op_t;

  typedef enum logic [3:0] {
    FlowNone  = 4'd0,
    FlowB     = 4'd1,
    FlowBcc   = 4'd2,
    FlowCall  = 4'd3,
    FlowCcall = 4'd4,
    FlowRet   = 4'd5,
    FlowReti  = 4'd6,
    FlowRpt   = 4'd7,
    FlowRptb  = 4'd8,
    FlowIdle  = 4'd9,
    FlowTrap  = 4'd10,
    FlowIsync = 4'd11,
    FlowEi    = 4'd12,
    FlowDi    = 4'd13,
    FlowEntry = 4'd14   // injected entry pseudo-packet
  } flow_kind_e;

  typedef struct packed {
    flow_kind_e kind;
    logic [7:0] cond;
    pc_t        target;      // branch target or block end (last packet address)
    word_t      count;
    logic       pred_taken;  // prediction made for this packet
    logic [3:0] slot;        // vector slot for entries
  } flow_op_t;

  // Register sets by the stage that reads or writes them
  typedef struct packed {
    reg_mask_t rd_d;       // read in D (repeat state)
    reg_mask_t rd_ad;      // read in AD (pointers, circular registers, offsets)
    reg_mask_t rd_r;       // read in R (condition operands)
    reg_mask_t rd_x;       // read in X (data and store sources)
    reg_mask_t wr_ad;      // written in AD (pointer file)
    reg_mask_t wr_w;       // written at W from X results
    logic      serialize;
  } reg_use_t;

  typedef struct packed {
    logic                     valid;
    pc_t                      pc;
    logic [3:0]               len;           // packet bytes (up to 12 for an illegal pair)
    logic                     user;
    fault_e                   fault;         // fault found up to this stage
    logic                     fetch_ecc;     // the fault is an uncorrectable ITCM word
    logic [1:0]               ecc_word;      // that word, counted from the word of pc
    logic                     paired;
    memop_t                   rd_b;
    memop_t                   rd_c;
    memop_t                   rd_d;
    memop_t                   wr_e;
    memop_t                   wr_f;
    logic                     wr_e_is_rd_c;  // read-modify-write: E writes the address read on C
    adop_t                    adop;
    mac_op_t [1:0]            mac;
    alu_op_t                  alu;
    shift_op_t                shift;
    au_op_t                   au;
    mov_op_t [1:0]            mov;
    bit_op_t                  bitop;
    st_op_t                   st_e;
    st_op_t                   st_f;
    word_t                    st_k;          // constant stored by st #k16
    flow_op_t flow;
    reg_use_t                 regs;
    ptr_read_t [PtrReads-1:0] ptr_rd;        // filled in AD
    ad_write_t [AdWrites-1:0] ad_wr;         // filled in AD
  } packet_t;

  // ---------------------------------------------------------------------------
  // DATA MEMORY PORTS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic   valid;
    daddr_t addr;
    logic   wide;
  } dm_read_t;

  typedef struct packed {
    logic [31:0] data;    // corrected
    logic [1:0]  corr;    // corrected single error per word
    logic [1:0]  uncorr;  // uncorrectable per word
  } dm_rdata_t;

  typedef struct packed {
    logic        valid;
    daddr_t      addr;
    logic        wide;
    logic [31:0] data;
  } dm_write_t;

  // Banks of a core's DTCM requests, one-hot, for the cross-core order of the cluster build.
  // Each vector is decoded a stage ahead and registered with its packet: the AC1 reads in AD,
  // the W stores in X. A vector is zero for a request that is not to the DTCM and for an empty
  // stage, and bits at and above the bank count are zero.
  localparam int unsigned MaxDtcmBanks = 16;

  typedef struct packed {
    logic [2:0][MaxDtcmBanks-1:0]      rd;  // B, C, D, both banks of a 32-bit read
    logic [1:0][1:0][MaxDtcmBanks-1:0] wr;  // E, F by word: the addressed word, the odd word
  } dm_banks_t;

  // DMA and debug word access to the DTCM or ITCM
  typedef struct packed {
    logic        valid;
    logic        write;
    logic [23:0] addr;   // word address in the target memory
    logic [31:0] wdata;
    logic [3:0]  strb;
  } tcm_req_t;

  typedef struct packed {
    logic        valid;
    logic [31:0] rdata;
    logic        error;  // uncorrectable
  } tcm_rsp_t;

  // ITCM fetch port
  typedef struct packed {
    logic valid;
    pc_t  addr;   // word aligned
  } ifetch_req_t;

  typedef struct packed {
    logic        valid;
    logic [31:0] data;
    fetch_err_e  err;
  } ifetch_rsp_t;

  // Memory-mapped register bus inside the core complex. A pair access reaches
  // the even register at addr and the odd one above it in the same cycle.
  typedef struct packed {
    logic   valid;
    logic   write;
    logic   pair;      // 32-bit core access, addr even
    daddr_t addr;
    word_t  wdata;
    word_t  wdata_hi;  // odd register of a pair
    logic   user;
  } mmr_req_t;

  typedef struct packed {
    word_t rdata;
    word_t rdata_hi;  // odd register of a pair, zero otherwise
    logic  error;     // no register at the address
  } mmr_rsp_t;

  // Error event towards the error unit
  typedef enum logic [3:0] {
    ArrItcm   = 4'd0,
    ArrDtcm   = 4'd1,
    ArrTag    = 4'd2,
    ArrData   = 4'd3,
    ArrRegDu  = 4'd4,  // accumulators, t0..t3, trn0, trn1
    ArrRegAgu = 4'd5,  // pointers, circular registers, st2
    ArrRegPfu = 4'd6,  // status, repeat, reta, cfct, vbr
    ArrAxi    = 4'd7,  // AXI master responses
    ArrMpu    = 4'd8,  // configuration registers from here on
    ArrIcfg   = 4'd9,
    ArrXpage  = 4'd10,
    ArrIcctrl = 4'd11,
    ArrWdt    = 4'd12,
    ArrScrub  = 4'd13,
    ArrDbg    = 4'd14,
    ArrCluster = 4'd15  // cluster registers, cluster build only
  } array_e;

  typedef enum logic [2:0] {
    ErrCorrected   = 3'd0,  // single-bit error corrected, or cache code error refetched
    ErrUncorrected = 3'd1,  // uncorrectable word read by fetch or a core read port
    ErrParity      = 3'd2,  // register parity error at the faulting packet
    ErrFetchBus    = 3'd3,  // error response on a refill whose bytes a packet used
    ErrLoadBus     = 3'd4,  // error response on an external load
    ErrStoreBus    = 3'd5,  // error response on a posted store
    ErrDma         = 3'd6,  // uncorrectable word read by DMA or debug
    ErrScrub       = 3'd7   // uncorrectable word found by a scrubber
  } err_kind_e;

  // addr: word address in a TCM, program byte address for the cache, the packet's PC for
  // register parity and bus errors on fetch, the data word address for a load or store.
  // syndrome: ECC syndrome, or the register index for register parity.
  typedef struct packed {
    logic        valid;
    array_e      array;
    err_kind_e   kind;
    logic [4:0]  bank;
    logic [23:0] addr;
    logic [6:0]  syndrome;
  } err_event_t;

  // Event inputs of the error unit, one event per source and cycle
  localparam int unsigned ErrSources = 12;
  localparam int unsigned ErrSrcItcm = 0;
  localparam int unsigned ErrSrcDtcm = 1;
  localparam int unsigned ErrSrcCore = 2;
  localparam int unsigned ErrSrcCache = 3;
  localparam int unsigned ErrSrcAxi = 4;
  localparam int unsigned ErrSrcMpu = 5;
  localparam int unsigned ErrSrcIcfg = 6;
  localparam int unsigned ErrSrcXpage = 7;
  localparam int unsigned ErrSrcIcctrl = 8;
  localparam int unsigned ErrSrcScrub = 9;
  localparam int unsigned ErrSrcDbg = 10;
  localparam int unsigned ErrSrcCluster = 11;  // tied off in the default build

  // Configuration register sources report register parity only
  function automatic logic err_config(array_e array);
    return array inside {ArrMpu, ArrIcfg, ArrXpage, ArrIcctrl, ArrWdt, ArrScrub, ArrDbg,
                         ArrCluster};
  endfunction

  // Odd number of ones in a stored entry and its parity bit
  function automatic logic config_parity_error(input logic [WordWidth-1:0] stored,
                                               input logic parity);
    return ^{stored, parity};
  endfunction

  // An error unit kind is uncorrectable when it is not a correction
  function automatic logic err_uncorrectable(err_kind_e kind);
    return kind != ErrCorrected;
  endfunction

  // ---------------------------------------------------------------------------
  // EXTERNAL DATA WINDOW
  // ---------------------------------------------------------------------------
  localparam int unsigned WriteBufferEntries = 4;
  localparam int unsigned KeptLevels = 9;  // priority levels 0..7 and the error NMI

  // Load issued from R. The packet's pc and the address identify its replay.
  typedef struct packed {
    logic   valid;
    pc_t    pc;
    daddr_t addr;  // 0xC000..0xFFFF
    logic   wide;  // even-aligned pair, bits 31:16 from addr + 1
    logic   user;
  } xld_req_t;

  typedef struct packed {
    logic        valid;
    logic [31:0] data;
    logic        err;
    logic        parity;  // refused for XPAGE parity, no bus access made
  } xld_rsp_t;

  // Commits that tie a kept load answer to the replay of its packet
  typedef struct packed {
    logic packet;  // a packet other than an entry commits, a reti included
    logic entry;
    logic reti;
  } xld_commit_t;

  // Store posted at W into the write buffer
  typedef struct packed {
    logic        valid;
    daddr_t      addr;
    logic        wide;
    logic [31:0] data;
    logic        user;
  } xst_req_t;

  // ---------------------------------------------------------------------------
  // INTERRUPTS
  // ---------------------------------------------------------------------------
  localparam int unsigned IrqLevels = 8;
  localparam int unsigned NmiLevel = 8;  // kept-response level of the error NMI

  // Offer of the interrupt controller to the core
  typedef struct packed {
    logic       valid;
    logic       nmi;    // the error NMI, above every level and never masked by INTM
    logic [7:0] slot;   // vector slot, 16 + line
    logic [2:0] level;
  } irq_offer_t;

  // Answers of the core, each in the cycle its packet commits
  typedef struct packed {
    logic       ack;       // an interrupt entry committed
    logic       nmi;       // that entry was the error NMI
    logic [7:0] slot;
    logic [2:0] level;
    logic       end_nmi;   // a reti of an error-NMI entry committed
    logic       end_line;  // a reti of an interrupt-line entry committed
  } irq_answer_t;

  // ---------------------------------------------------------------------------
  // MPU
  // ---------------------------------------------------------------------------
  localparam int unsigned MpuRegions = 8;

  typedef enum logic [1:0] {
    MpuRead  = 2'd0,
    MpuWrite = 2'd1,
    MpuExec  = 2'd2
  } mpu_access_e;

  typedef struct packed {
    logic        enable;
    logic        data;    // 1 data space (word addresses), 0 program space (byte addresses)
    logic        sr;
    logic        sw;
    logic        sx;
    logic        ur;
    logic        uw;
    logic        ux;
    logic [23:0] start;
    logic [23:0] last;    // inclusive
  } mpu_region_t;

  typedef mpu_region_t [MpuRegions-1:0] mpu_cfg_t;

  // The highest-numbered enabled region of the space that holds the address decides.
  // Outside every region, supervisor accesses are allowed and user accesses denied.
  function automatic logic mpu_allows(mpu_cfg_t cfg, logic [23:0] addr, logic data_space,
                                      logic user, mpu_access_e access);
    logic [23:0] key;
    logic allowed;
    key = data_space ? {8'h00, addr[15:0]} : addr;
    allowed = !user;
    for (int r = 0; r < MpuRegions; r++) begin
      logic [23:0] start;
      logic [23:0] last;
      start = data_space ? {8'h00, cfg[r].start[15:0]} : cfg[r].start;
      last  = data_space ? {8'h00, cfg[r].last[15:0]} : cfg[r].last;
      if (cfg[r].enable && cfg[r].data == data_space && key >= start && key <= last) begin
        unique case (access)
          MpuRead:  allowed = user ? cfg[r].ur : cfg[r].sr;
          MpuWrite: allowed = user ? cfg[r].uw : cfg[r].sw;
          default:  allowed = user ? cfg[r].ux : cfg[r].sx;
        endcase
      end
    end
    return allowed;
  endfunction

  // A check reads a region when its stored enable is set, its space matches and the address
  // lies between its stored bounds, whether or not the region decides.
  function automatic logic mpu_reads_bad(mpu_cfg_t cfg, logic [MpuRegions-1:0] bad,
                                         logic [23:0] addr, logic data_space);
    logic [23:0] key;
    logic hit;
    key = data_space ? {8'h00, addr[15:0]} : addr;
    hit = 1'b0;
    for (int r = 0; r < MpuRegions; r++) begin
      logic [23:0] start;
      logic [23:0] last;
      start = data_space ? {8'h00, cfg[r].start[15:0]} : cfg[r].start;
      last  = data_space ? {8'h00, cfg[r].last[15:0]} : cfg[r].last;
      if (bad[r] && cfg[r].enable && cfg[r].data == data_space && key >= start && key <= last) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // ---------------------------------------------------------------------------
  // RETIREMENT TRACE
  // ---------------------------------------------------------------------------
  localparam int unsigned TraceRegWrites = 12;
  localparam int unsigned TraceMemWrites = 4;

  typedef struct packed {
    logic     valid;
    reg_idx_e idx;
    acc_t     value;
  } trace_reg_t;

  // Register write at W, also the broadcast bus into every register file
  typedef trace_reg_t reg_write_t;

  typedef struct packed {
    logic   valid;
    daddr_t addr;
    word_t  data;
  } trace_mem_t;

  typedef struct packed {
    logic                            valid;
    pc_t                             pc;
    logic [3:0]                      len;
    logic                            entry;  // entry pseudo-packet
    logic                            user;
    fault_e                          fault;  // the packet faulted and committed nothing
    trace_reg_t [TraceRegWrites-1:0] regs;
    trace_mem_t [TraceMemWrites-1:0] mems;
  } trace_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
