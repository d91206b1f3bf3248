// Debug command execution, debug registers and debug counters in the clk_i domain.
`include "hii_assert.svh"

module hii_dbg
  import hii_pkg::*;
  import hii_dbg_pkg::*;
#(
    parameter int unsigned CORES      = 1,
    parameter int unsigned ITCM_WORDS = 8192,
    parameter int unsigned DTCM_WORDS = 32768
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           dbg_rst_ni,           // trst_ni, asynchronous
    // command from the crossing
    input  logic                           cmd_valid_i,
    input  dbg_cmd_t                       cmd_i,
    output logic                           cmd_done_o,
    output dbg_rsp_t                       rsp_o,
    // memories, ahead of DMA
    output tcm_req_t                       itcm_req_o,
    input  logic                           itcm_ready_i,
    input  tcm_rsp_t                       itcm_rsp_i,
    output tcm_req_t                       dtcm_req_o,
    input  logic                           dtcm_ready_i,
    input  tcm_rsp_t                       dtcm_rsp_i,
    // unit register bus as a requester
    output mmr_req_t                       mmr_req_o,
    input  logic                           mmr_gnt_i,
    input  mmr_rsp_t                       mmr_rsp_i,
    // debug counters 0x8280..0x82FF on the unit register bus
    input  mmr_req_t                       cnt_req_i,
    output mmr_rsp_t                       cnt_rsp_o,
    input  logic                           d_hold_i,
    // core run control
    output dbg_run_req_t                   run_req_o,
    input  dbg_run_rsp_t                   run_rsp_i,
    input  logic                           halted_i,
    output dbg_reg_req_t                   reg_req_o,
    input  dbg_reg_rsp_t                   reg_rsp_i,
    output dbg_bp_t      [Breakpoints-1:0] bp_o,
    output dbg_wp_t      [Watchpoints-1:0] wp_o,
    output logic                           halt_on_reset_o,
    // halt group, cluster build only: the other grouped core is halted by its own cause
    input  logic                           group_halt_i = 1'b0,
    output logic                           halted_o,
    // debug register parity
    output err_event_t                     cfg_event_o
);

  localparam int unsigned ItcmByteWidth = $clog2(ITCM_WORDS) + 2;
  localparam int unsigned DtcmAddrWidth = $clog2(DTCM_WORDS);
  localparam int unsigned CounterWidth = 32;
  localparam int unsigned CntOffsetWidth = 2;
  localparam int unsigned CtrlBits = CORES > 1 ? CtrlHaltGroup + 1 : CtrlWidth;

  // Parity entries, one per register from DBG_CTRL up
  localparam int unsigned EntryCtrl = 0;
  localparam int unsigned EntryBp0 = 1;
  localparam int unsigned EntryWp0 = EntryBp0 + Breakpoints;
  localparam int unsigned Entries = EntryWp0 + Watchpoints;
  localparam int unsigned Parts = 2;  // bits 15:0 and bits 31:16 of BPn and WPn

  typedef enum logic [2:0] {
    DbgIdle,
    DbgTcm,
    DbgTcmRsp,
    DbgMmr,
    DbgReg,
    DbgRun,
    DbgDone
  } dbg_state_e;

  typedef enum logic [1:0] {
    TargetNone,
    TargetItcm,
    TargetDtcm,
    TargetMmr
  } target_e;

  // ---------------------------------------------------------------------------
  // COMMAND DECODE
  // ---------------------------------------------------------------------------
  logic                          mem_op;
  logic                          reg_op;
  logic                          run_op;
  logic                          write_op;
  logic      [ProgAddrWidth-1:0] prog_addr;
  daddr_t                        data_addr;
  target_e                       target;
  logic                          half;  // upper 16 bits of the 32-bit memory word
  logic      [  RegIdxWidth-1:0] reg_index;
  reg_part_e                     reg_part;
  logic                          reg_local;

  assign mem_op    = cmd_i.op == OpMemRead || cmd_i.op == OpMemWrite;
  assign reg_op    = cmd_i.op == OpRegRead || cmd_i.op == OpRegWrite;
  assign run_op    = cmd_i.op == OpHalt || cmd_i.op == OpResume || cmd_i.op == OpStep;
  assign write_op  = cmd_i.op == OpMemWrite || cmd_i.op == OpRegWrite;
  assign prog_addr = cmd_i.addr[ProgAddrWidth-1:0];
  assign data_addr = cmd_i.addr[DataAddrWidth-1:0];
  assign reg_index = cmd_i.addr[RegIdxWidth-1:0];
  assign reg_part  = reg_part_e'(cmd_i.addr[RegPartLsb+:2]);
  assign reg_local = reg_index >= RegDbgCtrl;

  // The external program space and data window are not reached from the debug port
  always_comb begin
    target = TargetNone;
    half   = 1'b0;
    if (cmd_i.addr[AddrProgBit]) begin
      half = prog_addr[1];
      if (!prog_addr[0] && prog_addr[ProgAddrWidth-1:ItcmByteWidth] == '0) begin
        target = TargetItcm;
      end
    end else if (cmd_i.addr[AddrProgBit-1:DataAddrWidth] == '0) begin
      half = data_addr[0];
      if (data_addr[DataAddrWidth-1:DtcmAddrWidth] == '0) begin
        target = TargetDtcm;
      end else if (data_addr >= MmrUnitBase && data_addr <= MmrLast) begin
        target = TargetMmr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DEBUG REGISTERS
  // ---------------------------------------------------------------------------
  // Reset by trst_ni only, so that halt-on-reset and the breakpoints outlive rst_ni. The
  // reset is asserted at a clk_i edge as well as released at one, so a register and its
  // parity bit clear together and run control sees the enables change only at an edge.
  logic reg_rst_n;
  logic unused_reg_ram_rst;
  logic unused_reg_port_rst;

  hii_rst_sync #(
      .EXTRA_STAGES(1'b1)
  ) u_reg_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (dbg_rst_ni),
      .rst_no     (reg_rst_n),
      .ram_rst_no (unused_reg_ram_rst),
      .port_rst_no(unused_reg_port_rst)
  );

  logic [CtrlBits-1:0] ctrl_q;
  logic [Breakpoints-1:0][23:0] bp_addr_q;
  logic [Watchpoints-1:0][15:0] wp_addr_q;
  logic [Watchpoints-1:0][15:0] wp_mask_q;
  logic local_write;
  logic [CmdDataWidth-1:0] local_rdata;
  logic [1:0] bp_index;
  logic wp_index;

  assign bp_index = 2'(reg_index - RegBp0);
  assign wp_index = reg_index[0];

  always_comb begin
    local_rdata = '0;
    if (reg_part == PartLow) begin
      if (reg_index == RegDbgCtrl) begin
        local_rdata = CmdDataWidth'(ctrl_q);
      end else if (reg_index < RegWp0) begin
        local_rdata = bp_addr_q[bp_index][15:0];
      end else begin
        local_rdata = wp_addr_q[wp_index];
      end
    end else if (reg_part == PartHigh) begin
      if (reg_index != RegDbgCtrl && reg_index < RegWp0) begin
        local_rdata = CmdDataWidth'(bp_addr_q[bp_index][23:16]);
      end else if (reg_index >= RegWp0) begin
        local_rdata = wp_mask_q[wp_index];
      end
    end
  end

  logic ctrl_write_d, ctrl_write_q;
  logic [Breakpoints-1:0][Parts-1:0] bp_write_d, bp_write_q;
  logic [Watchpoints-1:0][Parts-1:0] wp_write_d, wp_write_q;
  word_t write_data_q;

  always_comb begin
    ctrl_write_d = local_write && reg_part == PartLow && reg_index == RegDbgCtrl;
    bp_write_d   = '0;
    wp_write_d   = '0;
    for (int unsigned bp = 0; bp < Breakpoints; bp++) begin
      if (local_write && reg_index == RegBp0 + RegIdxWidth'(bp)) begin
        bp_write_d[bp][0] = reg_part == PartLow;
        bp_write_d[bp][1] = reg_part == PartHigh;
      end
    end
    for (int unsigned wp = 0; wp < Watchpoints; wp++) begin
      if (local_write && reg_index == RegWp0 + RegIdxWidth'(wp)) begin
        wp_write_d[wp][0] = reg_part == PartLow;
        wp_write_d[wp][1] = reg_part == PartHigh;
      end
    end
  end

  // WRITE STAGE
  // A write reaches the registers one cycle after its command, from flops that rst_ni does
  // not clear. rst_ni can drop local_write close to an edge, and the stage then settles for
  // a whole cycle, so a register and its parity bit take the write together or not at all.
  always_ff @(posedge clk_i or negedge reg_rst_n) begin
    if (!reg_rst_n) begin
      ctrl_write_q <= 1'b0;
      bp_write_q   <= '0;
      wp_write_q   <= '0;
    end else begin
      ctrl_write_q <= ctrl_write_d;
      bp_write_q   <= bp_write_d;
      wp_write_q   <= wp_write_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (local_write) begin
      write_data_q <= cmd_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge reg_rst_n) begin
    if (!reg_rst_n) begin
      ctrl_q    <= '0;
      bp_addr_q <= '0;
      wp_addr_q <= '0;
      wp_mask_q <= '0;
    end else begin
      if (ctrl_write_q) begin
        ctrl_q <= write_data_q[CtrlBits-1:0];
      end
      for (int unsigned bp = 0; bp < Breakpoints; bp++) begin
        if (bp_write_q[bp][0]) begin
          bp_addr_q[bp][15:0] <= write_data_q;
        end
        if (bp_write_q[bp][1]) begin
          bp_addr_q[bp][23:16] <= write_data_q[7:0];
        end
      end
      for (int unsigned wp = 0; wp < Watchpoints; wp++) begin
        if (wp_write_q[wp][0]) begin
          wp_addr_q[wp] <= write_data_q;
        end
        if (wp_write_q[wp][1]) begin
          wp_mask_q[wp] <= write_data_q;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DEBUG REGISTER PARITY
  // ---------------------------------------------------------------------------
  // A part write refreshes its own parity bit and counts as a write of the entry only while
  // the other part is good, so that an upset part keeps its register bad until it is written.
  logic ctrl_par_q;
  logic [Breakpoints-1:0][Parts-1:0] bp_par_q;
  logic [Watchpoints-1:0][Parts-1:0] wp_par_q;
  logic ctrl_error;
  logic [Breakpoints-1:0][Parts-1:0] bp_error;
  logic [Watchpoints-1:0][Parts-1:0] wp_error;
  logic [Entries-1:0] entry_write;
  logic [Entries-1:0] entry_error;
  logic [Entries-1:0] entry_bad;

  always_ff @(posedge clk_i or negedge reg_rst_n) begin
    if (!reg_rst_n) begin
      ctrl_par_q <= 1'b0;
      bp_par_q   <= '0;
      wp_par_q   <= '0;
    end else begin
      if (ctrl_write_q) begin
        ctrl_par_q <= ^write_data_q[CtrlBits-1:0];
      end
      for (int unsigned bp = 0; bp < Breakpoints; bp++) begin
        if (bp_write_q[bp][0]) begin
          bp_par_q[bp][0] <= ^write_data_q;
        end
        if (bp_write_q[bp][1]) begin
          bp_par_q[bp][1] <= ^write_data_q[7:0];
        end
      end
      for (int unsigned wp = 0; wp < Watchpoints; wp++) begin
        for (int unsigned part = 0; part < Parts; part++) begin
          if (wp_write_q[wp][part]) begin
            wp_par_q[wp][part] <= ^write_data_q;
          end
        end
      end
    end
  end

  assign ctrl_error = ^{ctrl_q, ctrl_par_q};
  assign entry_error[EntryCtrl] = ctrl_error;
  assign entry_write[EntryCtrl] = ctrl_write_q;

  for (genvar bp = 0; bp < Breakpoints; bp++) begin : gen_bp_parity
    assign bp_error[bp][0] = config_parity_error(bp_addr_q[bp][15:0], bp_par_q[bp][0]);
    assign bp_error[bp][1] = config_parity_error(word_t'(bp_addr_q[bp][23:16]), bp_par_q[bp][1]);
    assign entry_error[EntryBp0+bp] = |bp_error[bp];
    assign entry_write[EntryBp0+bp] = (bp_write_q[bp][0] && !bp_error[bp][1]) ||
        (bp_write_q[bp][1] && !bp_error[bp][0]);
  end

  for (genvar wp = 0; wp < Watchpoints; wp++) begin : gen_wp_parity
    assign wp_error[wp][0] = config_parity_error(wp_addr_q[wp], wp_par_q[wp][0]);
    assign wp_error[wp][1] = config_parity_error(wp_mask_q[wp], wp_par_q[wp][1]);
    assign entry_error[EntryWp0+wp] = |wp_error[wp];
    assign entry_write[EntryWp0+wp] = (wp_write_q[wp][0] && !wp_error[wp][1]) ||
        (wp_write_q[wp][1] && !wp_error[wp][0]);
  end

  hii_cfg_check #(
      .ENTRIES(Entries),
      .ARRAY  (ArrDbg),
      .BASE   (daddr_t'(RegDbgCtrl))
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .parity_error_i(entry_error),
      .write_i       (entry_write),
      .bad_o         (entry_bad),
      .event_o       (cfg_event_o)
  );

  // ---------------------------------------------------------------------------
  // MATCH ENABLES
  // ---------------------------------------------------------------------------
  // A bad DBG_CTRL acts as its reset value, and a bad BPn or WPn does not match
  for (genvar bp = 0; bp < Breakpoints; bp++) begin : gen_bp
    assign bp_o[bp].enable = ctrl_q[CtrlBpEnable+bp] && !entry_bad[EntryCtrl] &&
        !entry_bad[EntryBp0+bp];
    assign bp_o[bp].addr = bp_addr_q[bp];
  end

  for (genvar wp = 0; wp < Watchpoints; wp++) begin : gen_wp
    assign wp_o[wp].enable = ctrl_q[CtrlWpEnable+wp] && !entry_bad[EntryCtrl] &&
        !entry_bad[EntryWp0+wp];
    assign wp_o[wp].addr = wp_addr_q[wp];
    assign wp_o[wp].mask = wp_mask_q[wp];
  end

  // Taken from the stored parity, because the check flags are still clear in the first cycle
  // after rst_ni while the registers keep their values
  assign halt_on_reset_o = ctrl_q[CtrlHaltOnReset] && !ctrl_error;

  // ---------------------------------------------------------------------------
  // EXECUTION
  // ---------------------------------------------------------------------------
  dbg_state_e state_d, state_q;
  dbg_rsp_t rsp_d, rsp_q;
  tcm_req_t tcm_req_d, tcm_req_q;
  logic tcm_itcm_d, tcm_itcm_q;  // the request goes to the ITCM, else the DTCM
  logic tcm_ready;
  tcm_rsp_t tcm_rsp;
  mmr_req_t mmr_req_d, mmr_req_q;
  dbg_reg_req_t reg_req_d, reg_req_q;
  dbg_run_req_t run_req_d, run_req_q;
  logic group_pend;  // a halt asked by the halt group waits for the core

  assign tcm_ready = tcm_itcm_q ? itcm_ready_i : dtcm_ready_i;
  assign tcm_rsp   = tcm_itcm_q ? itcm_rsp_i : dtcm_rsp_i;

  always_comb begin
    state_d     = state_q;
    rsp_d       = rsp_q;
    tcm_req_d   = tcm_req_q;
    tcm_itcm_d  = tcm_itcm_q;
    mmr_req_d   = mmr_req_q;
    reg_req_d   = reg_req_q;
    run_req_d   = run_req_q;
    local_write = 1'b0;

    unique case (state_q)
      DbgIdle: begin
        if (cmd_valid_i && !(run_op && group_pend)) begin
          state_d = DbgDone;
          rsp_d   = '{status: StatusError, data: '0};
          if (mem_op && target == TargetItcm) begin
            state_d         = DbgTcm;
            tcm_itcm_d      = 1'b1;
            tcm_req_d.valid = 1'b1;
            tcm_req_d.write = write_op;
            tcm_req_d.addr  = 24'(prog_addr[ItcmByteWidth-1:2]);
            tcm_req_d.wdata = {2{cmd_i.data}};
            tcm_req_d.strb  = write_op ? (half ? 4'b1100 : 4'b0011) : 4'b0000;
          end else if (mem_op && target == TargetDtcm) begin
            state_d         = DbgTcm;
            tcm_itcm_d      = 1'b0;
            tcm_req_d.valid = 1'b1;
            tcm_req_d.write = write_op;
            tcm_req_d.addr  = 24'({data_addr[DtcmAddrWidth-1:1], 1'b0});
            tcm_req_d.wdata = {2{cmd_i.data}};
            tcm_req_d.strb  = write_op ? (half ? 4'b1100 : 4'b0011) : 4'b0000;
          end else if (mem_op && target == TargetMmr) begin
            state_d         = DbgMmr;
            mmr_req_d.valid = 1'b1;
            mmr_req_d.write = write_op;
            mmr_req_d.addr  = data_addr;
            mmr_req_d.wdata = cmd_i.data;
            mmr_req_d.user  = 1'b0;
          end else if (reg_op && !halted_i) begin
            rsp_d.status = StatusNotHalted;
          end else if (reg_op && !(reg_part inside {PartLow, PartHigh, PartExt})) begin
            rsp_d.status = StatusError;
          end else if (reg_op && reg_local) begin
            local_write = write_op;
            rsp_d       = '{status: StatusDone, data: write_op ? '0 : local_rdata};
          end else if (reg_op) begin
            state_d         = DbgReg;
            reg_req_d.valid = 1'b1;
            reg_req_d.write = write_op;
            reg_req_d.index = reg_index;
            reg_req_d.part  = reg_part;
            reg_req_d.wdata = cmd_i.data;
          end else if (run_op) begin
            state_d         = DbgRun;
            run_req_d.valid = 1'b1;
            unique case (cmd_i.op)
              OpHalt:   run_req_d.op = RunHalt;
              OpResume: run_req_d.op = RunResume;
              default:  run_req_d.op = RunStep;
            endcase
          end
        end
      end
      DbgTcm: begin
        if (tcm_ready) begin
          tcm_req_d.valid = 1'b0;
          state_d         = DbgTcmRsp;
        end
      end
      DbgTcmRsp: begin
        if (tcm_rsp.valid) begin
          state_d = DbgDone;
          if (tcm_rsp.error) begin
            rsp_d = '{status: StatusError, data: '0};
          end else begin
            rsp_d.status = StatusDone;
            rsp_d.data   = write_op ? '0 : tcm_rsp.rdata[16*half+:16];
          end
        end
      end
      DbgMmr: begin
        if (mmr_gnt_i) begin
          mmr_req_d.valid = 1'b0;
          state_d         = DbgDone;
          rsp_d.status    = StatusDone;
          rsp_d.data      = write_op ? '0 : mmr_rsp_i.rdata;
        end
      end
      DbgReg: begin
        if (reg_rsp_i.valid) begin
          reg_req_d.valid = 1'b0;
          state_d         = DbgDone;
          rsp_d.status    = reg_rsp_i.error ? StatusError : StatusDone;
          rsp_d.data      = write_op || reg_rsp_i.error ? '0 : reg_rsp_i.rdata;
        end
      end
      DbgRun: begin
        if (run_rsp_i.valid) begin
          run_req_d.valid = 1'b0;
          state_d         = DbgDone;
          rsp_d.status    = run_rsp_i.error ? StatusError : StatusDone;
          rsp_d.data      = '0;
        end
      end
      DbgDone: state_d = DbgIdle;
      default: state_d = DbgIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= DbgIdle;
      rsp_q      <= '0;
      tcm_req_q  <= '0;
      tcm_itcm_q <= 1'b0;
      mmr_req_q  <= '0;
      reg_req_q  <= '0;
      run_req_q  <= '0;
    end else begin
      state_q    <= state_d;
      rsp_q      <= rsp_d;
      tcm_req_q  <= tcm_req_d;
      tcm_itcm_q <= tcm_itcm_d;
      mmr_req_q  <= mmr_req_d;
      reg_req_q  <= reg_req_d;
      run_req_q  <= run_req_d;
    end
  end

  always_comb begin
    itcm_req_o       = tcm_req_q;
    itcm_req_o.valid = tcm_req_q.valid && tcm_itcm_q;
    dtcm_req_o       = tcm_req_q;
    dtcm_req_o.valid = tcm_req_q.valid && !tcm_itcm_q;
  end

  assign mmr_req_o  = mmr_req_q;
  assign reg_req_o  = reg_req_q;
  assign cmd_done_o = state_q == DbgDone;
  assign rsp_o      = rsp_q;

  // ---------------------------------------------------------------------------
  // HALT GROUP
  // ---------------------------------------------------------------------------
  // halted_o is high while the core is grouped and halted by a breakpoint, watchpoint, step or
  // command. When the other core's one rises, a grouped core that runs asks its own core to
  // halt, and that halt leaves its halted_o low. The group request waits while a run command
  // is with the core, and a run command waits while the group request is pending, so the
  // request to the core stays held until it is answered.
  if (CORES == 1) begin : gen_no_group
    logic unused_group;

    assign unused_group = group_halt_i;
    assign group_pend   = 1'b0;
    assign halted_o     = 1'b0;
    assign run_req_o    = run_req_q;
  end else begin : gen_group
    logic grouped;
    logic group_halt_q;
    logic group_pend_q;
    logic group_shown;  // the group's halt is the request to the core
    logic by_group_q;  // the current halt was asked by the group
    logic halted_q;

    assign grouped = ctrl_q[CtrlHaltGroup] && !entry_bad[EntryCtrl];
    assign group_shown = group_pend_q && !run_req_q.valid;
    assign group_pend = group_pend_q;
    assign halted_o = grouped && halted_i && !by_group_q && !group_shown;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_halt_q <= 1'b0;
        group_pend_q <= 1'b0;
        by_group_q   <= 1'b0;
        halted_q     <= 1'b0;
      end else begin
        group_halt_q <= group_halt_i;
        halted_q     <= halted_i;
        if (group_shown && run_rsp_i.valid) begin
          group_pend_q <= 1'b0;
        end else if (!group_shown && halted_i) begin
          group_pend_q <= 1'b0;
        end else if (group_halt_i && !group_halt_q && grouped && !halted_i) begin
          group_pend_q <= 1'b1;
        end
        if (group_shown && !(run_rsp_i.valid && run_rsp_i.error)) begin
          by_group_q <= 1'b1;
        end else if (group_shown || (halted_q && !halted_i)) begin
          by_group_q <= 1'b0;
        end
      end
    end

    always_comb begin
      run_req_o = run_req_q;
      if (group_shown) begin
        run_req_o = '{valid: 1'b1, op: RunHalt};
      end
    end

    `HII_ASSERT(GroupWaitsForRun_A, group_pend_q && run_req_q.valid |-> state_q == DbgRun, clk_i,
                rst_ni)
    `HII_COVER(GroupHalt_C, group_shown && run_rsp_i.valid, clk_i, rst_ni)
    `HII_COVER(GroupBehindRun_C, group_pend_q && run_req_q.valid, clk_i, rst_ni)
  end

  // ---------------------------------------------------------------------------
  // DEBUG COUNTERS
  // ---------------------------------------------------------------------------
  // Both stop while the core is halted by debug
  logic [CounterWidth-1:0] cyc_q;
  logic [CounterWidth-1:0] stall_q;
  logic [WordWidth-1:0] cyc_hi_q;
  logic [WordWidth-1:0] stall_hi_q;
  logic [CntOffsetWidth-1:0] cnt_offset;
  logic cnt_read;
  logic unused_cnt_req;  // units never answer an error on the register bus

  assign cnt_offset = cnt_req_i.addr[CntOffsetWidth-1:0];
  assign cnt_read = cnt_req_i.valid && !cnt_req_i.write &&
      cnt_req_i.addr[DataAddrWidth-1:CntOffsetWidth] == MmrDbgBase[DataAddrWidth-1:CntOffsetWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cyc_q      <= '0;
      stall_q    <= '0;
      cyc_hi_q   <= '0;
      stall_hi_q <= '0;
    end else begin
      if (!halted_i) begin
        cyc_q <= cyc_q + 1'b1;
        if (d_hold_i) begin
          stall_q <= stall_q + 1'b1;
        end
      end
      if (cnt_read && cnt_offset == 2'd0) begin
        cyc_hi_q <= cyc_q[CounterWidth-1:WordWidth];
      end
      if (cnt_read && cnt_offset == 2'd2) begin
        stall_hi_q <= stall_q[CounterWidth-1:WordWidth];
      end
    end
  end

  // A pair read of CYC_LO or STALL_LO returns in its high half the bits that
  // the read latches, as a read of the high register right after it would.
  always_comb begin
    cnt_rsp_o = '0;
    if (cnt_read) begin
      unique case (cnt_offset)
        2'd0: cnt_rsp_o.rdata = cyc_q[WordWidth-1:0];
        2'd1: cnt_rsp_o.rdata = cyc_hi_q;
        2'd2: cnt_rsp_o.rdata = stall_q[WordWidth-1:0];
        default: cnt_rsp_o.rdata = stall_hi_q;
      endcase
      if (cnt_req_i.pair) begin
        cnt_rsp_o.rdata_hi = cnt_offset[1] ? stall_q[CounterWidth-1:WordWidth] :
            cyc_q[CounterWidth-1:WordWidth];
      end
    end
  end

  assign unused_cnt_req = ^{cnt_req_i.wdata, cnt_req_i.wdata_hi, cnt_req_i.user, mmr_rsp_i.error,
                            mmr_rsp_i.rdata_hi};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HII_ASSERT(ItcmHeld_A, itcm_req_o.valid && !itcm_ready_i |=> $stable(itcm_req_o), clk_i, rst_ni)
  `HII_ASSERT(DtcmHeld_A, dtcm_req_o.valid && !dtcm_ready_i |=> $stable(dtcm_req_o), clk_i, rst_ni)
  `HII_ASSERT(MmrHeld_A, mmr_req_o.valid && !mmr_gnt_i |=> $stable(mmr_req_o), clk_i, rst_ni)
  `HII_ASSERT(RegHeld_A, reg_req_o.valid && !reg_rsp_i.valid |=> $stable(reg_req_o), clk_i, rst_ni)
  `HII_ASSERT(RunHeld_A, run_req_o.valid && !run_rsp_i.valid |=> $stable(run_req_o), clk_i, rst_ni)
  `HII_ASSERT(OneRequest_A, $onehot0({itcm_req_o.valid, dtcm_req_o.valid, mmr_req_o.valid,
                                      reg_req_o.valid, run_req_o.valid}), clk_i, rst_ni)
  `HII_ASSERT(CmdHeld_A, cmd_valid_i && state_q != DbgIdle |-> $stable(cmd_i), clk_i, rst_ni)
  `HII_ASSERT(NoTcmResponseUnasked_A,
              (itcm_rsp_i.valid || dtcm_rsp_i.valid) |-> state_q == DbgTcmRsp, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(DoneKnown_A, cmd_done_o, clk_i, rst_ni)
  `HII_COVER(TcmWait_C, state_q == DbgTcm && !tcm_ready, clk_i, rst_ni)
  `HII_COVER(MmrWait_C, mmr_req_o.valid && !mmr_gnt_i, clk_i, rst_ni)

  // A debug register changes only by a write or trst_ni, or by an upset that its parity shows
  `HII_ASSERT(ChangeOnWrite_A, $changed({ctrl_q, bp_addr_q, wp_addr_q, wp_mask_q}) |-> $past
                               (|{ctrl_write_q, bp_write_q, wp_write_q}) || !reg_rst_n || !$past
                               (reg_rst_n) || |entry_error, clk_i, rst_ni)
  `HII_COVER(PartWriteOverBadPart_C, |(bp_write_q & bp_error), clk_i, rst_ni)

endmodule
