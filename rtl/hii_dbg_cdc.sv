// Crossing of debug commands from TCK to clk_i and of their results back.
`include "hii_assert.svh"

module hii_dbg_cdc
  import hii_dbg_pkg::*;
#(
    parameter int unsigned CORES = 1
) (
    // TCK side
    input  logic                               tck_i,
    input  logic                               tck_rst_ni,
    input  logic     [CORES-1:0]               update_i,
    input  dbg_cmd_t                           cmd_i,
    output logic     [CORES-1:0][CmdWidth-1:0] capture_o,
    // clk_i side
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               port_rst_ni,  // falls with rst_ni, ahead of it
    output logic     [CORES-1:0]               cmd_valid_o,
    output dbg_cmd_t                           cmd_o,
    input  logic     [CORES-1:0]               cmd_done_i,
    input  dbg_rsp_t [CORES-1:0]               rsp_i
);

  localparam int unsigned CoreWidth = CORES > 1 ? $clog2(CORES) : 1;

  typedef logic [CoreWidth-1:0] core_t;

  // Crossing signals. Each is a flop in its own domain and enters the other through
  // hii_sync, except cmd_q with core_q and rsp_q, which are held stable while their handshake
  // is up. The two flags of the clk_i side pass a gate with the early reset, so the TCK side
  // sees the reset at once. Neither gate can glitch, because the flag behind it holds its
  // reset value from the edge after the early reset falls until after it rises.
  logic     req_q;  // TCK: command waiting in cmd_q
  dbg_cmd_t cmd_q;  // TCK: held while req_q
  core_t    core_q;  // TCK: held with cmd_q
  logic     ack_q;  // clk_i: result waiting in rsp_q
  dbg_rsp_t rsp_q;  // clk_i: held while ack_q
  logic     reset_flag_q;  // clk_i: set by rst_ni until the TCK side has seen it
  logic     reset_ack_q;  // TCK: reset_flag_q seen, no request up
  logic     ack_cross;
  logic     reset_flag_cross;

  assign ack_cross        = ack_q && port_rst_ni;
  assign reset_flag_cross = reset_flag_q || !port_rst_ni;

  // ---------------------------------------------------------------------------
  // TCK SIDE
  // ---------------------------------------------------------------------------
  logic  ack_tck;
  logic  reset_flag_tck;
  logic  tck_idle;
  logic  start;
  core_t start_core;
  logic  req_d;
  dbg_status_e [CORES-1:0] status_d, status_q;  // result of each core's last command
  logic [CORES-1:0][CmdDataWidth-1:0] data_d, data_q;

  hii_sync u_ack_sync (
      .clk_i (tck_i),
      .rst_ni(tck_rst_ni),
      .d_i   (ack_cross),
      .q_o   (ack_tck)
  );

  hii_sync u_reset_flag_sync (
      .clk_i (tck_i),
      .rst_ni(tck_rst_ni),
      .d_i   (reset_flag_cross),
      .q_o   (reset_flag_tck)
  );

  // A command arriving while another is in flight, for either core, is dropped, and a nop
  // changes nothing
  assign tck_idle = !req_q && !ack_tck;
  assign start    = |update_i && cmd_i.op != OpNop && tck_idle;

  always_comb begin
    start_core = '0;
    for (int unsigned core = 1; core < CORES; core++) begin
      if (update_i[core]) begin
        start_core = core_t'(core);
      end
    end
  end

  always_comb begin
    req_d    = req_q;
    status_d = status_q;
    data_d   = data_q;
    if (req_q && ack_tck) begin
      req_d            = 1'b0;
      status_d[core_q] = rsp_q.status;
      data_d[core_q]   = rsp_q.data;
    end else if (req_q && reset_flag_tck) begin
      req_d            = 1'b0;
      status_d[core_q] = StatusReset;
      data_d[core_q]   = '0;
    end else if (start && reset_flag_tck) begin
      status_d[start_core] = StatusReset;
      data_d[start_core]   = '0;
    end else if (start) begin
      req_d = 1'b1;
    end
  end

  always_ff @(posedge tck_i or negedge tck_rst_ni) begin
    if (!tck_rst_ni) begin
      req_q       <= 1'b0;
      reset_ack_q <= 1'b0;
      status_q    <= {CORES{StatusDone}};
      data_q      <= '0;
    end else begin
      req_q       <= req_d;
      reset_ack_q <= reset_flag_tck && !req_q;
      status_q    <= status_d;
      data_q      <= data_d;
    end
  end

  // Held data, reset neither by trst_ni nor rst_ni: the clk_i side may still read it
  always_ff @(posedge tck_i) begin
    if (start) begin
      cmd_q <= cmd_i;
    end
  end

  // Every core reads busy while a command of either core is in flight
  always_comb begin
    for (int unsigned core = 0; core < CORES; core++) begin
      capture_o[core] = {status_q[core], (CmdAddrWidth)'(0), data_q[core]};
      if (!tck_idle) begin
        capture_o[core] = {StatusBusy, (CmdAddrWidth)'(0), data_q[core]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CLK_I SIDE
  // ---------------------------------------------------------------------------
  // A request that trst_ni drops while its command runs is abandoned: the access
  // finishes and its result is discarded. After trst_ni the TAP needs dozens of TCK
  // cycles before it can raise a new request, far longer than the dropped one takes to
  // leave the synchronizer, so cmd_q never changes while a stale request is seen.
  typedef enum logic [1:0] {
    ClkIdle,
    ClkBusy,
    ClkAck
  } clk_state_e;

  logic req_clk;
  logic reset_ack_clk;
  clk_state_e clk_state_d, clk_state_q;
  logic ack_d;
  logic reset_flag_d;
  logic abandon_d, abandon_q;
  logic capture_cmd;
  core_t cmd_core_q;  // core of the command in cmd_o
  logic cmd_done;
  dbg_rsp_t cmd_rsp;

  hii_sync u_req_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (req_q),
      .q_o   (req_clk)
  );

  hii_sync u_reset_ack_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (reset_ack_q),
      .q_o   (reset_ack_clk)
  );

  always_comb begin
    clk_state_d  = clk_state_q;
    ack_d        = ack_q;
    reset_flag_d = reset_flag_q;
    abandon_d    = abandon_q;
    capture_cmd  = 1'b0;
    unique case (clk_state_q)
      ClkIdle: begin
        abandon_d = 1'b0;
        if (reset_flag_q) begin
          // The request raised before the reset is answered by the TCK side
          if (reset_ack_clk && !req_clk) begin
            reset_flag_d = 1'b0;
          end
        end else if (req_clk) begin
          capture_cmd = 1'b1;
          clk_state_d = ClkBusy;
        end
      end
      ClkBusy: begin
        abandon_d = abandon_q || !req_clk;
        if (cmd_done) begin
          if (abandon_q || !req_clk) begin
            clk_state_d = ClkIdle;
          end else begin
            ack_d       = 1'b1;
            clk_state_d = ClkAck;
          end
        end
      end
      ClkAck: begin
        if (!req_clk) begin
          ack_d       = 1'b0;
          clk_state_d = ClkIdle;
        end
      end
      default: clk_state_d = ClkIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_state_q  <= ClkIdle;
      ack_q        <= 1'b0;
      reset_flag_q <= 1'b1;
      abandon_q    <= 1'b0;
    end else begin
      clk_state_q  <= clk_state_d;
      ack_q        <= ack_d;
      reset_flag_q <= reset_flag_d;
      abandon_q    <= abandon_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_cmd) begin
      cmd_o <= cmd_q;
    end
    if (clk_state_q == ClkBusy && cmd_done) begin
      rsp_q <= cmd_rsp;
    end
  end

  // The core number crosses with the command and is held the same way
  if (CORES == 1) begin : gen_one_core
    assign core_q     = '0;
    assign cmd_core_q = '0;
    assign cmd_done   = cmd_done_i[0];
    assign cmd_rsp    = rsp_i[0];
  end else begin : gen_cores
    always_ff @(posedge tck_i) begin
      if (start) begin
        core_q <= start_core;
      end
    end

    always_ff @(posedge clk_i) begin
      if (capture_cmd) begin
        cmd_core_q <= core_q;
      end
    end

    assign cmd_done = cmd_done_i[cmd_core_q];
    assign cmd_rsp  = rsp_i[cmd_core_q];
  end

  for (genvar core = 0; core < CORES; core++) begin : gen_valid
    assign cmd_valid_o[core] = clk_state_q == ClkBusy && cmd_core_q == core_t'(core);
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HII_ASSERT(CmdHeldWhileReq_A, req_q && $past(req_q) |-> $stable(cmd_q), tck_i, tck_rst_ni)
  `HII_ASSERT(ReqWaitsForAckLow_A, $rose(req_q) |-> !$past(ack_tck), tck_i, tck_rst_ni)
  `HII_ASSERT(NoReqDuringResetAck_A, reset_ack_q |-> !req_q, tck_i, tck_rst_ni)
  `HII_ASSERT(RspHeldWhileAck_A, ack_q && $past(ack_q) |-> $stable(rsp_q), clk_i, rst_ni)
  `HII_ASSERT(AckOnlyForReq_A, $rose(ack_q) |-> $past(req_clk), clk_i, rst_ni)
  `HII_ASSERT_INIT(CoresRange_A, CORES >= 1 && CORES <= hii_pkg::MaxCores)
  `HII_ASSERT(DoneOnlyWhenValid_A, (cmd_done_i & ~cmd_valid_o) == '0, clk_i, rst_ni)
  `HII_ASSERT(CmdHeldWhileValid_A, |cmd_valid_o && $past(|cmd_valid_o) |-> $stable(cmd_o)
                                   && $stable(cmd_valid_o), clk_i, rst_ni)
  `HII_ASSERT(CoreHeldWhileReq_A, req_q && $past(req_q) |-> $stable(core_q), tck_i, tck_rst_ni)
  `HII_ASSERT(IdleWhileFlagged_A, reset_flag_q |-> clk_state_q == ClkIdle, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(ReqKnown_A, {cmd_valid_o, ack_q, reset_flag_q}, clk_i, rst_ni)
  `HII_COVER(Abandoned_C, clk_state_q == ClkBusy && cmd_done && abandon_q, clk_i, rst_ni)
  `HII_COVER(ResetAnswered_C, req_q && !ack_tck && reset_flag_tck, tck_i, tck_rst_ni)

endmodule
