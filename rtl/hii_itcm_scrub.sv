// ITCM scrubber: one word per step, corrected words written back when nothing newer landed.
`include "hii_assert.svh"

module hii_itcm_scrub #(
    parameter  int unsigned ADDR_WIDTH = 13,
    parameter  int unsigned INTERVAL   = 256,
    localparam int unsigned DataWidth  = 32,
    localparam int unsigned CheckWidth = hii_pkg::ImemCheckWidth,
    localparam int unsigned CodeWidth  = DataWidth + CheckWidth
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  enable_i,
    // array
    output logic                  req_valid_o,
    output logic                  req_write_o,
    output logic [ADDR_WIDTH-1:0] req_addr_o,
    output logic [ CodeWidth-1:0] req_code_o,
    input  logic                  grant_i,
    input  logic                  write_en_i,     // any write in this cycle
    input  logic [ADDR_WIDTH-1:0] write_addr_i,
    input  logic [ CodeWidth-1:0] sram_rdata_i,
    // error report
    output logic                  err_valid_o,
    output logic                  err_uncorr_o,
    output logic [ADDR_WIDTH-1:0] err_addr_o,
    output logic [CheckWidth-1:0] err_syndrome_o
);

  localparam int unsigned TimerWidth = $clog2(INTERVAL + 1);

  typedef enum logic [2:0] {
    StIdle,
    StRead,
    StWait,
    StCheck,
    StWrite
  } state_e;

  state_e state_q, state_d;
  logic [TimerWidth-1:0] timer_q, timer_d;
  logic [ADDR_WIDTH-1:0] addr_q, addr_d;
  logic stale_q, stale_d;
  logic [CodeWidth-1:0] raw_q;
  logic [CodeWidth-1:0] code_q;
  logic [DataWidth-1:0] corrected;
  logic [CodeWidth-1:0] corrected_code;
  logic single;
  logic double;
  logic hit;

  hii_secded_dec #(
      .DATA_WIDTH (DataWidth),
      .CHECK_WIDTH(CheckWidth)
  ) u_dec (
      .code_i    (raw_q),
      .data_o    (corrected),
      .syndrome_o(err_syndrome_o),
      .single_o  (single),
      .double_o  (double)
  );

  hii_secded_enc #(
      .DATA_WIDTH (DataWidth),
      .CHECK_WIDTH(CheckWidth)
  ) u_enc (
      .data_i(corrected),
      .code_o(corrected_code)
  );

  assign hit = write_en_i && write_addr_i == addr_q;

  // STEPS
  always_comb begin
    state_d = state_q;
    addr_d  = addr_q;
    stale_d = stale_q || hit;
    timer_d = timer_q != '0 ? timer_q - 1'b1 : '0;
    unique case (state_q)
      StIdle: begin
        if (enable_i && timer_q == '0) begin
          state_d = StRead;
          timer_d = TimerWidth'(INTERVAL - 1);
        end
      end
      StRead: begin
        stale_d = 1'b0;
        if (grant_i) begin
          state_d = StWait;
        end
      end
      StWait:  state_d = StCheck;
      StCheck: begin
        if (single && !stale_q && !hit) begin
          state_d = StWrite;
        end else begin
          state_d = StIdle;
          addr_d  = addr_q + 1'b1;
        end
      end
      StWrite: begin
        if (stale_q || grant_i) begin
          state_d = StIdle;
          addr_d  = addr_q + 1'b1;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      timer_q <= '0;
      addr_q  <= '0;
      stale_q <= 1'b0;
    end else begin
      state_q <= state_d;
      timer_q <= timer_d;
      addr_q  <= addr_d;
      stale_q <= stale_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StWait) begin
      raw_q <= sram_rdata_i;
    end
    if (state_q == StCheck) begin
      code_q <= corrected_code;
    end
  end

  assign req_valid_o  = state_q == StRead || (state_q == StWrite && !stale_q);
  assign req_write_o  = state_q == StWrite;
  assign req_addr_o   = addr_q;
  assign req_code_o   = code_q;
  assign err_valid_o  = state_q == StCheck && (single || double);
  assign err_uncorr_o = double;
  assign err_addr_o   = addr_q;

  // INVARIANTS
  `HII_ASSERT_INIT(IntervalSupported_A, INTERVAL >= 1)
  `HII_ASSERT(GrantOnRequest_A, grant_i |-> req_valid_o, clk_i, rst_ni)
  `HII_ASSERT(NotOverNewer_A, grant_i && req_write_o |-> !stale_q, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(StateKnown_A, state_q, clk_i, rst_ni)

endmodule
