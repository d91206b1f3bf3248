// Error unit: first-error capture, error counters, error NMI and watchdog.
`include "hii_assert.svh"

module hii_err_unit
  import hii_pkg::*;
#(
    parameter int unsigned DTCM_BANKS = 16
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  err_event_t [ErrSources-1:0] event_i,
    // register block 0x8200..0x827F, read data in the request's cycle
    input  mmr_req_t                    mmr_req_i,
    output mmr_rsp_t                    mmr_rsp_o,
    input  logic                        halt_i,
    output logic                        nmi_req_o,
    input  logic                        nmi_ack_i,
    output logic                        err_nmi_o,
    output logic                        reset_req_o
);

  localparam int unsigned OffsetWidth = $clog2(MmrBlockWords);
  localparam int unsigned BankWidth = $clog2(DTCM_BANKS);
  localparam int unsigned CounterWidth = WordWidth;
  localparam int unsigned Sources = ErrSources + 1;  // the inputs and the watchdog setup
  localparam int unsigned IncrementWidth = $clog2(Sources + 1);
  localparam int unsigned PrescaleWidth = 8;  // 256 cycles per watchdog unit
  localparam int unsigned NmiBits = 4;

  // Counter slots
  localparam int unsigned CntItcmC = 0;
  localparam int unsigned CntItcmU = 1;
  localparam int unsigned CntTag = 2;
  localparam int unsigned CntData = 3;
  localparam int unsigned CntReg = 4;
  localparam int unsigned CntAxi = 5;
  localparam int unsigned FixedCounters = 6;
  localparam int unsigned CntDtcmC = FixedCounters;
  localparam int unsigned CntDtcmU = FixedCounters + DTCM_BANKS;
  localparam int unsigned Counters = FixedCounters + 2 * DTCM_BANKS;

  // Register offsets from MmrErrBase
  typedef logic [OffsetWidth-1:0] offset_t;
  localparam offset_t OffFeStatus = 7'h00;
  localparam offset_t OffFeAddrLo = 7'h01;
  localparam offset_t OffFeAddrHi = 7'h02;
  localparam offset_t OffFeSynd = 7'h03;
  localparam offset_t OffFeClear = 7'h04;
  localparam offset_t OffCntFixed = 7'h10;
  localparam offset_t OffCntDtcmC = 7'h20;
  localparam offset_t OffCntDtcmU = 7'h30;
  localparam offset_t OffWdtCtrl = 7'h40;
  localparam offset_t OffWdtLoad = 7'h41;
  localparam offset_t OffWdtCount = 7'h42;
  localparam offset_t OffNmiStatus = 7'h43;

  localparam word_t WdtRestart = 16'h5A5A;
  localparam word_t WdtLoadReset = 16'hFFFF;

  // NMI_STATUS bits
  localparam int unsigned NmiWatchdog = 0;
  localparam int unsigned NmiUncorrected = 1;
  localparam int unsigned NmiStoreBus = 2;
  localparam int unsigned NmiConfig = 3;

  // Watchdog setup entries
  localparam int unsigned WdtEntryEnable = 0;
  localparam int unsigned WdtEntryLoad = 1;

  function automatic offset_t counter_offset(int unsigned counter);
    if (counter < CntDtcmC) begin
      return OffCntFixed + offset_t'(counter);
    end else if (counter < CntDtcmU) begin
      return OffCntDtcmC + offset_t'(counter - CntDtcmC);
    end
    return OffCntDtcmU + offset_t'(counter - CntDtcmU);
  endfunction

  // ---------------------------------------------------------------------------
  // REGISTER ACCESS
  // ---------------------------------------------------------------------------
  // A pair access writes the even register from wdata and the odd one from
  // wdata_hi in one cycle.
  offset_t offset;
  logic reg_write;
  logic reg_read;
  word_t [1:0] half_wdata;  // data for an even and an odd offset
  logic unused_req;

  function automatic logic reg_hit(input offset_t at, input logic pair, input offset_t reg_offset);
    return at[OffsetWidth-1:1] == reg_offset[OffsetWidth-1:1] && (at[0] == reg_offset[0] || pair);
  endfunction

  // The top selects the block, and privilege is checked by the MPU
  assign unused_req = ^{mmr_req_i.addr[DataAddrWidth-1:OffsetWidth], mmr_req_i.user};

  assign offset = mmr_req_i.addr[OffsetWidth-1:0];
  assign reg_write = mmr_req_i.valid && mmr_req_i.write;
  assign reg_read = mmr_req_i.valid && !mmr_req_i.write;
  assign half_wdata[0] = mmr_req_i.wdata;
  assign half_wdata[1] = mmr_req_i.pair ? mmr_req_i.wdata_hi : mmr_req_i.wdata;

  // ---------------------------------------------------------------------------
  // FIRST-ERROR CAPTURE
  // ---------------------------------------------------------------------------
  err_event_t fe_q;  // first error, valid while captured
  logic fe_overflow_q;

  logic first_found;
  logic event_lost;
  err_event_t first_event;
  logic fe_clear;
  logic fe_held;

  // The watchdog setup's own event follows the inputs
  err_event_t [Sources-1:0] events;
  err_event_t wdt_event;

  assign events = {wdt_event, event_i};

  // Source order: the lowest input wins
  always_comb begin
    first_found = 1'b0;
    event_lost  = 1'b0;
    first_event = '0;
    for (int unsigned source = 0; source < Sources; source++) begin
      if (events[source].valid) begin
        event_lost = event_lost || first_found;
        if (!first_found) begin
          first_event = events[source];
        end
        first_found = 1'b1;
      end
    end
  end

  // A clear in the cycle of an event goes first, so the event is captured
  assign fe_clear = reg_write && reg_hit(offset, mmr_req_i.pair, OffFeClear) && half_wdata[0][0];
  assign fe_held  = fe_q.valid && !fe_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_q          <= '0;
      fe_overflow_q <= 1'b0;
    end else begin
      fe_overflow_q <= (fe_overflow_q && !fe_clear) || (fe_held && first_found) || event_lost;
      if (first_found && !fe_held) begin
        fe_q <= first_event;
      end else begin
        fe_q.valid <= fe_held;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COUNTERS
  // ---------------------------------------------------------------------------
  logic [Sources-1:0][Counters-1:0] event_hit;
  logic [Counters-1:0][CounterWidth-1:0] count_q;
  logic [Counters-1:0][CounterWidth-1:0] count_d;
  logic [Counters-1:0] count_clear;

  always_comb begin
    event_hit = '0;
    // The configuration sources report register parity alone, so their valid bits reach
    // CNT_REG without the array decode
    for (int unsigned source = ErrSrcMpu; source < Sources; source++) begin
      event_hit[source][CntReg] = events[source].valid;
    end
    for (int unsigned source = 0; source < ErrSrcMpu; source++) begin
      if (events[source].valid) begin
        unique case (events[source].array)
          ArrItcm: begin
            if (events[source].kind == ErrCorrected) begin
              event_hit[source][CntItcmC] = 1'b1;
            end else begin
              event_hit[source][CntItcmU] = 1'b1;
            end
          end
          ArrDtcm: begin
            if (events[source].kind == ErrCorrected) begin
              event_hit[source][CntDtcmC+32'(events[source].bank[BankWidth-1:0])] = 1'b1;
            end else begin
              event_hit[source][CntDtcmU+32'(events[source].bank[BankWidth-1:0])] = 1'b1;
            end
          end
          ArrTag: event_hit[source][CntTag] = 1'b1;
          ArrData: event_hit[source][CntData] = 1'b1;
          ArrRegDu, ArrRegAgu, ArrRegPfu: event_hit[source][CntReg] = 1'b1;
          ArrAxi: event_hit[source][CntAxi] = 1'b1;
          default: ;
        endcase
      end
    end
  end

  // A write clears the old value and the events of its cycle still count. The clear picks
  // the bare increment after the add, so that the register write, which can arrive late
  // through the bus arbitration, stays off the adder.
  for (genvar counter = 0; counter < Counters; counter++) begin : gen_counter
    logic [IncrementWidth-1:0] increment;
    logic [CounterWidth:0] sum;

    always_comb begin
      increment = '0;
      for (int unsigned source = 0; source < Sources; source++) begin
        increment = increment + IncrementWidth'(event_hit[source][counter]);
      end
    end

    assign count_clear[counter] = reg_write && reg_hit(
        offset, mmr_req_i.pair, counter_offset(counter)
    );
    assign sum = {1'b0, count_q[counter]} + (CounterWidth + 1)'(increment);
    assign count_d[counter] = count_clear[counter] ? CounterWidth'(increment) :
        sum[CounterWidth] ? '1 : sum[CounterWidth-1:0];

    `HII_ASSERT(Saturates_A,
                count_q[counter] == '1 && !count_clear[counter] |=> count_q[counter] == '1, clk_i,
                rst_ni)
    `HII_ASSERT(NeverDrops_A, !count_clear[counter] |=> count_q[counter] >= $past(count_q[counter]),
                clk_i, rst_ni)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // ---------------------------------------------------------------------------
  // WATCHDOG
  // ---------------------------------------------------------------------------
  // A unit ends after 256 counting cycles. The count goes from WDT_LOAD down to 1, and the
  // end of the unit counted as 1 is the timeout, so a WDT_LOAD of 0 acts as 1.
  logic wdt_enable_q;
  logic wdt_enable_d;
  word_t wdt_load_q;
  word_t wdt_count_q;
  word_t wdt_count_d;
  logic [PrescaleWidth-1:0] prescale_q;
  logic [PrescaleWidth-1:0] prescale_d;
  logic wdt_first_q;  // first timeout taken, not yet restarted
  logic wdt_first_d;
  logic reset_req_q;
  logic reset_req_d;

  logic wdt_ctrl_write;
  logic wdt_restart;
  logic wdt_reload;
  logic wdt_running;
  logic wdt_unit_end;
  logic wdt_timeout;

  logic wdt_load_write;
  logic wdt_enable_par_q;
  logic wdt_load_par_q;
  logic [1:0] wdt_entry_write;
  logic [1:0] wdt_entry_error;
  logic [1:0] wdt_bad;
  word_t wdt_load_used;

  assign wdt_ctrl_write = reg_write && reg_hit(offset, mmr_req_i.pair, OffWdtCtrl);
  assign wdt_load_write = reg_write && reg_hit(offset, mmr_req_i.pair, OffWdtLoad);
  assign wdt_restart = wdt_ctrl_write && half_wdata[0] == WdtRestart;
  assign wdt_enable_d = wdt_ctrl_write && !wdt_restart ? half_wdata[0][0] : wdt_enable_q;
  assign wdt_reload = wdt_restart || (wdt_enable_d && !wdt_enable_q);

  // A bad enable keeps the watchdog counting, and a bad WDT_LOAD reloads 1, so that an upset
  // can neither stop it nor lengthen its timeout
  assign wdt_running = (wdt_enable_q || wdt_bad[WdtEntryEnable]) && !halt_i;
  assign wdt_load_used = wdt_bad[WdtEntryLoad] ? word_t'(1) : wdt_load_q;
  assign wdt_unit_end = wdt_running && prescale_q == '1;
  assign wdt_timeout = wdt_unit_end && wdt_count_q <= word_t'(1) && !wdt_reload;

  // A restart in the cycle of the timeout wins
  always_comb begin
    prescale_d  = prescale_q;
    wdt_count_d = wdt_count_q;
    wdt_first_d = wdt_first_q;
    reset_req_d = reset_req_q;
    if (wdt_reload) begin
      prescale_d  = '0;
      wdt_count_d = wdt_load_used;
      wdt_first_d = 1'b0;
    end else if (wdt_running) begin
      prescale_d = prescale_q + 1'b1;
      if (wdt_timeout) begin
        wdt_count_d = wdt_load_used;
        wdt_first_d = 1'b1;
        reset_req_d = reset_req_q || wdt_first_q;
      end else if (wdt_unit_end) begin
        wdt_count_d = wdt_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdt_enable_q <= 1'b0;
      wdt_load_q <= WdtLoadReset;
      wdt_enable_par_q <= 1'b0;
      wdt_load_par_q <= ^WdtLoadReset;
      wdt_count_q <= '0;
      prescale_q <= '0;
      wdt_first_q <= 1'b0;
      reset_req_q <= 1'b0;
    end else begin
      wdt_enable_q <= wdt_enable_d;
      if (wdt_entry_write[WdtEntryEnable]) begin
        wdt_enable_par_q <= half_wdata[0][0];
      end
      if (wdt_load_write) begin
        wdt_load_q <= half_wdata[1];
        wdt_load_par_q <= ^half_wdata[1];
      end
      wdt_count_q <= wdt_count_d;
      prescale_q  <= prescale_d;
      wdt_first_q <= wdt_first_d;
      reset_req_q <= reset_req_d;
    end
  end

  assign reset_req_o = reset_req_q;

  // ---------------------------------------------------------------------------
  // WATCHDOG SETUP PARITY
  // ---------------------------------------------------------------------------
  // A restart write leaves the enable and its parity alone
  assign wdt_entry_write[WdtEntryEnable] = wdt_ctrl_write && !wdt_restart;
  assign wdt_entry_write[WdtEntryLoad] = wdt_load_write;
  assign wdt_entry_error[WdtEntryEnable] = wdt_enable_q ^ wdt_enable_par_q;
  assign wdt_entry_error[WdtEntryLoad] = config_parity_error(wdt_load_q, wdt_load_par_q);

  hii_cfg_check #(
      .ENTRIES(2),
      .ARRAY  (ArrWdt),
      .BASE   (MmrErrBase + daddr_t'(OffWdtCtrl))
  ) u_wdt_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .parity_error_i(wdt_entry_error),
      .write_i       (wdt_entry_write),
      .bad_o         (wdt_bad),
      .event_o       (wdt_event)
  );

  // ---------------------------------------------------------------------------
  // NMI STATUS AND REQUEST
  // ---------------------------------------------------------------------------
  // A bit set in the cycle of its clear stays set and counts as newly set
  logic [NmiBits-1:0] nmi_status_q;
  logic [NmiBits-1:0] nmi_set;
  logic [NmiBits-1:0] nmi_clear;
  logic [NmiBits-1:0] nmi_new;
  logic nmi_pending_q;

  always_comb begin
    nmi_set = '0;
    nmi_set[NmiWatchdog] = wdt_timeout && !wdt_first_q;
    for (int unsigned source = 0; source < Sources; source++) begin
      if (events[source].valid) begin
        if (events[source].kind == ErrDma || events[source].kind == ErrScrub) begin
          nmi_set[NmiUncorrected] = 1'b1;
        end
        if (events[source].kind == ErrStoreBus) begin
          nmi_set[NmiStoreBus] = 1'b1;
        end
        if (err_config(events[source].array)) begin
          nmi_set[NmiConfig] = 1'b1;
        end
      end
    end
  end

  assign nmi_clear = reg_write && reg_hit(
      offset, mmr_req_i.pair, OffNmiStatus
  ) ? half_wdata[1][NmiBits-1:0] : '0;
  assign nmi_new = nmi_set & (~nmi_status_q | nmi_clear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nmi_status_q  <= '0;
      nmi_pending_q <= 1'b0;
    end else begin
      nmi_status_q  <= (nmi_status_q & ~nmi_clear) | nmi_set;
      nmi_pending_q <= (nmi_pending_q && !nmi_ack_i) || |nmi_new;
    end
  end

  assign nmi_req_o = nmi_pending_q;
  assign err_nmi_o = |nmi_status_q;

  // ---------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------
  // Every register read is a flop behind a two-level decode of the offset. The
  // even and the odd register of a pair are read apart.
  word_t [1:0] rdata;

  for (genvar half = 0; half < 2; half++) begin : gen_read
    offset_t at;
    logic [3:0] slot;
    logic dtcm_slot;

    assign at = offset | offset_t'(half);
    assign slot = at[3:0];
    assign dtcm_slot = 32'(slot) < DTCM_BANKS;

    always_comb begin
      rdata[half] = '0;
      unique case (at[OffsetWidth-1:4])
        3'h0: begin
          unique case (slot)
            OffFeStatus[3:0]: begin
              rdata[half][15]   = fe_q.valid;
              rdata[half][14]   = fe_overflow_q;
              rdata[half][10:8] = fe_q.kind;
              rdata[half][3:0]  = fe_q.array;
            end
            OffFeAddrLo[3:0]: rdata[half] = fe_q.addr[15:0];
            OffFeAddrHi[3:0]: rdata[half] = {3'b000, fe_q.bank, fe_q.addr[23:16]};
            OffFeSynd[3:0]: rdata[half] = {9'h000, fe_q.syndrome};
            default: ;
          endcase
        end
        3'h1: begin
          if (32'(slot) < FixedCounters) begin
            rdata[half] = count_q[slot];
          end
        end
        3'h2: begin
          if (dtcm_slot) begin
            rdata[half] = count_q[CntDtcmC+32'(slot[BankWidth-1:0])];
          end
        end
        3'h3: begin
          if (dtcm_slot) begin
            rdata[half] = count_q[CntDtcmU+32'(slot[BankWidth-1:0])];
          end
        end
        3'h4: begin
          unique case (slot)
            OffWdtCtrl[3:0]: rdata[half] = {15'h0000, wdt_enable_q};
            OffWdtLoad[3:0]: rdata[half] = wdt_load_q;
            OffWdtCount[3:0]: rdata[half] = wdt_count_q;
            OffNmiStatus[3:0]: rdata[half] = {{(WordWidth - NmiBits) {1'b0}}, nmi_status_q};
            default: ;
          endcase
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    mmr_rsp_o = '0;
    if (reg_read) begin
      mmr_rsp_o.rdata = rdata[0];
      if (mmr_req_i.pair) begin
        mmr_rsp_o.rdata_hi = rdata[1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // INVARIANTS
  // ---------------------------------------------------------------------------
  `HII_ASSERT_INIT(BanksRange_A, DTCM_BANKS == 8 || DTCM_BANKS == 16)

  for (genvar source = 0; source < ErrSources; source++) begin : gen_event_check
    `HII_ASSERT_KNOWN(EventValidKnown_A, event_i[source].valid, clk_i, rst_ni)
    `HII_ASSERT(EventArray_A, event_i[source].valid |-> event_i[source].array != ArrWdt, clk_i,
                rst_ni)
    `HII_ASSERT(
        ConfigSource_A,
        event_i[source].valid |-> err_config(event_i[source].array) == (source >= ErrSrcMpu), clk_i,
        rst_ni)
    `HII_ASSERT(ConfigIsParity_A,
                event_i[source].valid && err_config(
                    event_i[source].array
                ) |-> event_i[source].kind == ErrParity,
                clk_i, rst_ni)
    `HII_ASSERT(EventBank_A,
                event_i[source].valid && event_i[source].array == ArrDtcm |->
                    32'(event_i[source].bank) < DTCM_BANKS,
                clk_i, rst_ni)
  end

  `HII_ASSERT(NmiHeldUntilAck_A, nmi_req_o && !nmi_ack_i |=> nmi_req_o, clk_i, rst_ni)
  `HII_ASSERT(NmiNewBitRequests_A, |nmi_new |=> nmi_req_o, clk_i, rst_ni)
  `HII_ASSERT(AckOnRequest_A, nmi_ack_i |-> nmi_req_o, clk_i, rst_ni)
  `HII_ASSERT(ResetRequestSticky_A, reset_req_o |=> reset_req_o, clk_i, rst_ni)
  `HII_ASSERT(OverflowNeedsCapture_A, fe_overflow_q |-> fe_q.valid, clk_i, rst_ni)
  `HII_ASSERT(ErrorNeverSet_A, !mmr_rsp_o.error, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(OutputsKnown_A, {nmi_req_o, err_nmi_o, reset_req_o}, clk_i, rst_ni)
  `HII_ASSERT(ReadDataKnown_A, reg_read |-> !$isunknown({mmr_rsp_o.rdata, mmr_rsp_o.rdata_hi}),
              clk_i, rst_ni)

  `HII_COVER(SameCycleOverflow_C, !fe_q.valid && event_lost, clk_i, rst_ni)
  `HII_COVER(ClearAndCapture_C, fe_clear && fe_q.valid && first_found, clk_i, rst_ni)
  `HII_COVER(CounterSaturated_C, count_q[CntReg] == '1 && |event_hit[0][CntReg], clk_i, rst_ni)
  `HII_COVER(CounterClearAndCount_C, count_clear[CntAxi] && count_d[CntAxi] != '0, clk_i, rst_ni)
  `HII_COVER(NewBitOnAck_C, nmi_ack_i && |nmi_new, clk_i, rst_ni)
  `HII_COVER(SetOnClear_C, |(nmi_set & nmi_clear & nmi_status_q), clk_i, rst_ni)
  `HII_COVER(WatchdogNmi_C, nmi_set[NmiWatchdog], clk_i, rst_ni)
  `HII_COVER(WatchdogReset_C, wdt_timeout && wdt_first_q && !reset_req_q, clk_i, rst_ni)
  `HII_COVER(RestartAtTimeout_C, wdt_reload && wdt_unit_end && wdt_count_q <= word_t'(1), clk_i,
             rst_ni)
  `HII_COVER(HaltPause_C, wdt_enable_q && halt_i, clk_i, rst_ni)
  `HII_COVER(WatchdogSetupBad_C, |wdt_bad, clk_i, rst_ni)
  `HII_COVER(ConfigNmi_C, nmi_set[NmiConfig] && |nmi_set[NmiStoreBus:0], clk_i, rst_ni)

endmodule
