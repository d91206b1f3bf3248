// Continuous parity check of a unit's configuration registers and their error events.
`include "hii_assert.svh"

module hii_cfg_check
  import hii_pkg::*;
#(
    parameter int unsigned ENTRIES = 1,
    parameter array_e ARRAY = ArrMpu,
    parameter daddr_t BASE = MmrMpuBase  // register address of entry 0, entry e at BASE + e
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic       [ENTRIES-1:0] parity_error_i,  // stored bits and parity bit disagree
    input  logic       [ENTRIES-1:0] write_i,         // entry written with fresh parity
    output logic       [ENTRIES-1:0] bad_o,
    output err_event_t               event_o
);

  localparam int unsigned IndexWidth = ENTRIES > 1 ? $clog2(ENTRIES) : 1;

  // ---------------------------------------------------------------------------
  // CHECK FLAGS
  // ---------------------------------------------------------------------------
  // A write stores good parity in its own cycle, so it clears the flag at once
  logic [ENTRIES-1:0] bad_q;
  logic [ENTRIES-1:0] reported_q;
  logic [ENTRIES-1:0] waiting;
  logic [ENTRIES-1:0] pick;
  logic [IndexWidth-1:0] pick_index;

  assign waiting = bad_q & ~reported_q;

  // Lowest waiting entry
  always_comb begin
    pick = '0;
    pick_index = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (waiting[entry]) begin
        pick = '0;
        pick[entry] = 1'b1;
        pick_index = IndexWidth'(entry);
      end
    end
  end

  // The reported bit falls with the flag, also when a second upset restores the parity
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_q      <= '0;
      reported_q <= '0;
    end else begin
      bad_q      <= parity_error_i & ~write_i;
      reported_q <= parity_error_i & ~write_i & (reported_q | pick);
    end
  end

  assign bad_o = bad_q;

  // ---------------------------------------------------------------------------
  // EVENT
  // ---------------------------------------------------------------------------
  err_event_t event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= '{
          valid: |waiting,
          array: ARRAY,
          kind: ErrParity,
          bank: '0,
          addr: 24'(BASE) + 24'(pick_index),
          syndrome: '0
      };
    end
  end

  assign event_o = event_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HII_ASSERT(ReportedIsBad_A, (reported_q & ~bad_q) == '0, clk_i, rst_ni)
  `HII_ASSERT(OnePick_A, $countones(pick) <= 1, clk_i, rst_ni)
  `HII_ASSERT(EventFromWaiting_A, |waiting |=> event_o.valid, clk_i, rst_ni)
  `HII_ASSERT(ReportedOnce_A, |pick |=> (reported_q & $past(pick)) == $past
                              (pick & parity_error_i & ~write_i), clk_i, rst_ni)
  `HII_ASSERT_KNOWN(EventValidKnown_A, event_o.valid, clk_i, rst_ni)
  `HII_COVER(TwoWaiting_C, $countones(waiting) >= 2, clk_i, rst_ni)
  `HII_COVER(WriteClearsBad_C, |(bad_q & write_i), clk_i, rst_ni)

endmodule
