// Error unit test against a reference model of its registers, NMI request and watchdog.
module tb_err_unit #(
    parameter int unsigned DTCM_BANKS = 16
);

  import hii_pkg::*;

  // Register offsets from 0x8200
  localparam int FeStatus = 'h00;
  localparam int FeAddrLo = 'h01;
  localparam int FeAddrHi = 'h02;
  localparam int FeSynd = 'h03;
  localparam int FeClear = 'h04;
  localparam int CntItcmC = 'h10;
  localparam int CntItcmU = 'h11;
  localparam int CntTag = 'h12;
  localparam int CntData = 'h13;
  localparam int CntReg = 'h14;
  localparam int CntAxi = 'h15;
  localparam int CntDtcmC = 'h20;
  localparam int CntDtcmU = 'h30;
  localparam int WdtCtrl = 'h40;
  localparam int WdtLoad = 'h41;
  localparam int WdtCount = 'h42;
  localparam int NmiStatus = 'h43;
  localparam int DataSources = ErrSrcMpu;  // the sources below the configuration registers
  localparam int BlockWords = 128;
  localparam int UnitCycles = 256;
  localparam int CounterMax = 'hFFFF;
  localparam logic [15:0] Restart = 16'h5A5A;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  err_event_t [ErrSources-1:0] events;
  mmr_req_t mmr_req;
  mmr_rsp_t mmr_rsp;
  logic halt;
  logic nmi_req;
  logic nmi_ack;
  logic err_nmi;
  logic reset_req;

  always #5 clk = ~clk;

  hii_err_unit #(
      .DTCM_BANKS(DTCM_BANKS)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .event_i    (events),
      .mmr_req_i  (mmr_req),
      .mmr_rsp_o  (mmr_rsp),
      .halt_i     (halt),
      .nmi_req_o  (nmi_req),
      .nmi_ack_i  (nmi_ack),
      .err_nmi_o  (err_nmi),
      .reset_req_o(reset_req)
  );

  // ---------------------------------------------------------------------------
  // RESULTS
  // ---------------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned failed = 0;
  string test_name = "";
  int cycle = 0;

  task automatic check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) begin
        $display("FAIL [%s] cycle %0d: %s", test_name, cycle, message);
      end
    end
  endtask

  task automatic begin_test(string name);
    test_name = name;
    $display("cycle %0d: %s", cycle, name);
  endtask

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  // Counters are kept by register offset. The watchdog keeps the value of its last reload
  // and the counting cycles since then.
  bit m_fe_valid;
  bit m_fe_overflow;
  err_event_t m_fe;
  int m_count[BlockWords];
  bit m_wdt_enable;
  int m_wdt_load;
  int m_wdt_start;
  int m_wdt_elapsed;
  bit m_wdt_first;
  bit m_reset_req;
  bit [3:0] m_nmi_status;
  bit m_nmi_req;

  // Watchdog setup parity: stored parity errors of the enable and WDT_LOAD entries, and
  // the continuous check's flags and event
  localparam int WdtEntries = 2;
  bit [WdtEntries-1:0] m_wdt_par_error;
  bit [WdtEntries-1:0] m_wdt_bad;
  bit [WdtEntries-1:0] m_wdt_reported;
  err_event_t m_wdt_event;

  // coverage of the random run
  int seen_lost = 0;
  int seen_full = 0;
  int seen_saturated = 0;
  int seen_first_timeout = 0;
  int seen_second_timeout = 0;
  int seen_ack_with_new = 0;
  int seen_clear_with_event = 0;
  int seen_halted_running = 0;
  int seen_pair_reads = 0;
  int seen_pair_writes = 0;

  function automatic void model_reset();
    m_fe_valid = 0;
    m_fe_overflow = 0;
    m_fe = '0;
    m_count = '{default: 0};
    m_wdt_enable = 0;
    m_wdt_load = 'hFFFF;
    m_wdt_start = 0;
    m_wdt_elapsed = 0;
    m_wdt_first = 0;
    m_reset_req = 0;
    m_nmi_status = '0;
    m_nmi_req = 0;
    m_wdt_par_error = '0;
    m_wdt_bad = '0;
    m_wdt_reported = '0;
    m_wdt_event = '0;
  endfunction

  function automatic bit counter_listed(int offset);
    return (offset >= CntItcmC && offset <= CntAxi) ||
        (offset >= CntDtcmC && offset < CntDtcmC + DTCM_BANKS) ||
        (offset >= CntDtcmU && offset < CntDtcmU + DTCM_BANKS);
  endfunction

  function automatic int counter_of(err_event_t event_in);
    case (event_in.array)
      ArrItcm: return event_in.kind == ErrCorrected ? CntItcmC : CntItcmU;
      ArrDtcm: return (event_in.kind == ErrCorrected ? CntDtcmC : CntDtcmU) + int'(event_in.bank);
      ArrTag: return CntTag;
      ArrData: return CntData;
      ArrRegDu, ArrRegAgu, ArrRegPfu, ArrMpu, ArrIcfg, ArrXpage, ArrIcctrl, ArrWdt, ArrScrub,
          ArrDbg, ArrCluster:
      return CntReg;
      ArrAxi: return CntAxi;
      default: return -1;
    endcase
  endfunction

  function automatic int wdt_units(int start);
    return start == 0 ? 1 : start;
  endfunction

  function automatic logic [15:0] model_read(int offset);
    if (counter_listed(offset)) begin
      return 16'(m_count[offset]);
    end
    case (offset)
      FeStatus:
      return {m_fe_valid, m_fe_overflow, 3'b000, m_fe.kind, 4'h0, m_fe.array};
      FeAddrLo: return m_fe.addr[15:0];
      FeAddrHi: return {3'b000, m_fe.bank, m_fe.addr[23:16]};
      FeSynd: return {9'h000, m_fe.syndrome};
      WdtCtrl: return {15'h0000, m_wdt_enable};
      WdtLoad: return 16'(m_wdt_load);
      WdtCount: return 16'(m_wdt_start - m_wdt_elapsed / UnitCycles);
      NmiStatus: return {12'h000, m_nmi_status};
      default: return 16'h0000;
    endcase
  endfunction

  // One clock edge with the inputs of the cycle before it
  function automatic void model_step(err_event_t inputs[ErrSources], mmr_req_t req,
                                     bit halted, bit ack);
    err_event_t in_events[ErrSources+1];
    bit [WdtEntries-1:0] entry_write;
    bit [WdtEntries-1:0] waiting;
    bit [WdtEntries-1:0] pick;
    int load_used;
    int offset;
    bit write;
    bit restart;
    bit [3:0] set_bits;
    bit [3:0] clear_bits;
    bit [3:0] new_bits;
    int new_load;
    bit new_enable;

    offset = int'(req.addr) - int'(MmrErrBase);
    write = req.valid && req.write;
    set_bits = '0;
    clear_bits = '0;
    new_load = m_wdt_load;
    new_enable = m_wdt_enable;
    restart = 0;
    entry_write = '0;
    foreach (inputs[source]) in_events[source] = inputs[source];
    in_events[ErrSources] = m_wdt_event;
    load_used = m_wdt_bad[1] ? 1 : m_wdt_load;

    // register writes, which go before the events of their cycle; a pair writes the
    // register above from wdata_hi
    for (int half = 0; half < (req.pair ? 2 : 1); half++) begin
      int at;
      logic [15:0] wdata;
      at = offset + half;
      wdata = half == 0 ? req.wdata : req.wdata_hi;
      if (!write) break;
      if (counter_listed(at)) begin
        m_count[at] = 0;
      end
      case (at)
        FeClear:
        if (wdata[0]) begin
          if (m_fe_valid && (in_events[0].valid || in_events[1].valid || in_events[2].valid ||
                             in_events[3].valid || in_events[4].valid)) begin
            seen_clear_with_event++;
          end
          m_fe_valid = 0;
          m_fe_overflow = 0;
        end
        WdtCtrl: begin
          if (wdata == Restart) begin
            restart = 1;
          end else begin
            restart = wdata[0] && !m_wdt_enable;
            new_enable = wdata[0];
            entry_write[0] = 1;
          end
        end
        WdtLoad: begin
          new_load = int'(wdata);
          entry_write[1] = 1;
        end
        NmiStatus: clear_bits = wdata[3:0];
        default: ;
      endcase
    end

    // events in source order
    begin
      int found;
      found = 0;
      for (int source = 0; source < ErrSources + 1; source++) begin
        err_event_t event_in;
        int counter;
        event_in = in_events[source];
        if (!event_in.valid) begin
          continue;
        end
        if (m_fe_valid) begin
          m_fe_overflow = 1;
          if (found != 0) seen_lost++;
          else seen_full++;
        end else begin
          m_fe_valid = 1;
          m_fe = event_in;
        end
        found++;
        counter = counter_of(event_in);
        if (counter >= 0) begin
          if (m_count[counter] == CounterMax) seen_saturated++;
          m_count[counter] = m_count[counter] == CounterMax ? CounterMax : m_count[counter] + 1;
        end
        if (event_in.kind == ErrDma || event_in.kind == ErrScrub) set_bits[1] = 1;
        if (event_in.kind == ErrStoreBus) set_bits[2] = 1;
        if (err_config(event_in.array)) set_bits[3] = 1;
      end
    end

    // watchdog
    if (restart) begin
      m_wdt_start = load_used;
      m_wdt_elapsed = 0;
      m_wdt_first = 0;
    end else if ((m_wdt_enable || m_wdt_bad[0]) && !halted) begin
      m_wdt_elapsed++;
      if (m_wdt_elapsed == UnitCycles * wdt_units(m_wdt_start)) begin
        m_wdt_start = load_used;
        m_wdt_elapsed = 0;
        if (m_wdt_first) begin
          m_reset_req = 1;
          seen_second_timeout++;
        end else begin
          m_wdt_first = 1;
          set_bits[0] = 1;
          seen_first_timeout++;
        end
      end
    end else if (m_wdt_enable) begin
      seen_halted_running++;
    end
    m_wdt_enable = new_enable;
    m_wdt_load = new_load;

    // watchdog setup check: the lowest waiting entry is reported, a write gives good parity
    waiting = m_wdt_bad & ~m_wdt_reported;
    pick = waiting & -waiting;
    m_wdt_event = '0;
    if (waiting != 0) begin
      m_wdt_event = make_event(ArrWdt, ErrParity, 0, 24'(MmrErrBase + WdtCtrl + (pick[1] ? 1 : 0)),
                               '0);
    end
    m_wdt_reported = m_wdt_bad & ~entry_write & (m_wdt_reported | pick);
    m_wdt_bad = m_wdt_par_error & ~entry_write;
    m_wdt_par_error &= ~entry_write;

    // NMI status and request
    new_bits = set_bits & (~m_nmi_status | clear_bits);
    if (ack && new_bits != 0) seen_ack_with_new++;
    m_nmi_status = (m_nmi_status & ~clear_bits) | set_bits;
    m_nmi_req = (m_nmi_req && !ack) || new_bits != 0;
  endfunction

  // ---------------------------------------------------------------------------
  // CYCLE ENGINE
  // ---------------------------------------------------------------------------
  // Tests fill the inputs of the next cycle and call tick(), which drives them after a
  // falling edge, checks the outputs against the model and steps the model.
  err_event_t ev_next[ErrSources];
  mmr_req_t req_next;
  bit halt_next = 0;
  bit ack_next = 0;
  bit auto_ack = 0;
  int p_ack = 30;
  logic [15:0] last_rdata;
  logic [15:0] last_rdata_hi;

  task automatic clear_next();
    foreach (ev_next[source]) ev_next[source] = '0;
    req_next = '0;
    ack_next = 0;
  endtask

  task automatic tick();
    err_event_t in_events[ErrSources];
    for (int source = 0; source < ErrSources; source++) begin
      events[source] = ev_next[source];
      in_events[source] = ev_next[source];
    end
    mmr_req = req_next;
    halt = halt_next;
    if (auto_ack && m_nmi_req && $urandom_range(99) < p_ack) begin
      ack_next = 1;
    end
    check(!ack_next || m_nmi_req, "testbench acknowledges without a request");
    nmi_ack = ack_next;
    #1;
    check(nmi_req === m_nmi_req, $sformatf("nmi_req_o %b, expected %b", nmi_req, m_nmi_req));
    check(err_nmi === (m_nmi_status != 0), $sformatf(
          "err_nmi_o %b with NMI_STATUS %b", err_nmi, m_nmi_status));
    check(reset_req === m_reset_req, $sformatf(
          "reset_req_o %b, expected %b", reset_req, m_reset_req));
    check(mmr_rsp.error === 1'b0, "register bus error");
    if (mmr_req.valid && !mmr_req.write) begin
      int offset;
      logic [15:0] expected;
      logic [15:0] expected_hi;
      offset = int'(mmr_req.addr) - int'(MmrErrBase);
      expected = model_read(offset);
      expected_hi = mmr_req.pair ? model_read(offset + 1) : 16'h0000;
      last_rdata = mmr_rsp.rdata;
      last_rdata_hi = mmr_rsp.rdata_hi;
      check(mmr_rsp.rdata === expected && mmr_rsp.rdata_hi === expected_hi, $sformatf(
            "read of 0x%04h (pair %0d): %h %h, expected %h %h", mmr_req.addr, mmr_req.pair,
            mmr_rsp.rdata, mmr_rsp.rdata_hi, expected, expected_hi));
      if (mmr_req.pair) seen_pair_reads++;
    end else if (mmr_req.valid && mmr_req.pair) begin
      seen_pair_writes++;
    end
    model_step(in_events, mmr_req, halt, nmi_ack);
    clear_next();
    @(negedge clk);
    cycle++;
  endtask

  task automatic ticks(int count);
    repeat (count) tick();
  endtask

  // Reset for some cycles with idle inputs; the next tick is the first cycle after it
  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    events = '0;
    mmr_req = '0;
    nmi_ack = 1'b0;
    halt = halt_next;
    model_reset();
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
    end
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS HELPERS
  // ---------------------------------------------------------------------------
  function automatic mmr_req_t reg_req(bit write, int offset, logic [15:0] wdata);
    mmr_req_t req;
    req.valid = 1'b1;
    req.write = write;
    req.addr = MmrErrBase + daddr_t'(offset);
    req.wdata = wdata;
    req.user = 1'b0;
    req.pair = 1'b0;
    req.wdata_hi = '0;
    return req;
  endfunction

  // A 32-bit access: the even register of offset and the one above it
  function automatic mmr_req_t pair_req(bit write, int offset, logic [15:0] wdata,
                                        logic [15:0] wdata_hi);
    mmr_req_t req;
    req = reg_req(write, offset & ~1, wdata);
    req.pair = 1'b1;
    req.wdata_hi = write ? wdata_hi : '0;
    return req;
  endfunction

  task automatic read_reg(int offset, output logic [15:0] value);
    req_next = reg_req(1'b0, offset, 16'h0000);
    tick();
    value = last_rdata;
  endtask

  task automatic write_reg(int offset, logic [15:0] value);
    req_next = reg_req(1'b1, offset, value);
    tick();
  endtask

  function automatic err_event_t make_event(array_e array, err_kind_e kind, int bank,
                                            logic [23:0] addr, logic [6:0] syndrome);
    err_event_t event_out;
    event_out.valid = 1'b1;
    event_out.array = array;
    event_out.kind = kind;
    event_out.bank = 5'(bank);
    event_out.addr = addr;
    event_out.syndrome = syndrome;
    return event_out;
  endfunction

  // Mostly the events each source sends in the complex, sometimes any array and kind
  function automatic err_event_t random_event(int source);
    array_e array;
    err_kind_e kind;
    int bank;
    err_kind_e tcm_kinds[4] = '{ErrCorrected, ErrUncorrected, ErrDma, ErrScrub};
    array_e config_arrays[7] = '{
        ArrMpu, ArrIcfg, ArrXpage, ArrIcctrl, ArrScrub, ArrDbg, ArrCluster
    };
    bank = 0;
    // the configuration sources send register parity of their own registers only
    if (source >= DataSources) begin
      return make_event(config_arrays[source-DataSources], ErrParity, 0,
                        24'(16'h8100 + 16'($urandom_range(16'h2FF))), '0);
    end
    if ($urandom_range(99) < 70) begin
      case (source)
        ErrSrcItcm: begin
          array = ArrItcm;
          kind  = tcm_kinds[$urandom_range(3)];
        end
        ErrSrcDtcm: begin
          array = ArrDtcm;
          kind  = tcm_kinds[$urandom_range(3)];
          bank  = $urandom_range(DTCM_BANKS - 1);
        end
        ErrSrcCore: begin
          if ($urandom_range(99) < 60) begin
            array = array_e'(ArrRegDu + $urandom_range(2));
            kind  = ErrParity;
          end else begin
            array = ArrAxi;
            kind  = $urandom_range(1) != 0 ? ErrFetchBus : ErrLoadBus;
          end
        end
        ErrSrcCache: begin
          array = $urandom_range(1) != 0 ? ArrTag : ArrData;
          kind  = ErrCorrected;
        end
        default: begin
          array = ArrAxi;
          kind  = ErrStoreBus;
        end
      endcase
    end else begin
      array = array_e'($urandom_range(ArrAxi));
      kind  = err_kind_e'($urandom_range(7));
      bank  = array == ArrDtcm ? $urandom_range(DTCM_BANKS - 1) : $urandom_range(31);
    end
    return make_event(array, kind, bank, 24'($urandom()), 7'($urandom()));
  endfunction

  function automatic int random_offset(int p_wdt);
    int pick;
    if ($urandom_range(99) < p_wdt) return WdtCtrl + $urandom_range(3);
    pick = $urandom_range(99);
    if (pick < 15) return $urandom_range(BlockWords - 1);
    if (pick < 30) return FeStatus + $urandom_range(4);
    if (pick < 45) return CntItcmC + $urandom_range(5);
    if (pick < 80) return ($urandom_range(1) != 0 ? CntDtcmC : CntDtcmU) +
        $urandom_range(DTCM_BANKS - 1);
    return NmiStatus;
  endfunction

  function automatic logic [15:0] random_wdata(int offset);
    int pick;
    pick = $urandom_range(99);
    case (offset)
      FeClear: return pick < 70 ? 16'h0001 : 16'($urandom());
      WdtCtrl: return pick < 40 ? Restart : pick < 70 ? 16'h0001 : pick < 90 ? 16'h0000 :
          16'($urandom());
      WdtLoad: return pick < 95 ? 16'($urandom_range(4)) : 16'($urandom());
      NmiStatus: return pick < 80 ? 16'($urandom_range(15)) : 16'($urandom());
      default: return 16'($urandom());
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  // Reset values, unlisted offsets, and an access in the first cycle after reset
  task automatic test_reset_values();
    logic [15:0] value;
    begin_test("reset values");
    for (int offset = 0; offset < BlockWords; offset++) begin
      read_reg(offset, value);
      check(value == (offset == WdtLoad ? 16'hFFFF : 16'h0000), $sformatf(
            "offset 0x%02h reads %h after reset", offset, value));
    end
    // every write to an unlisted or read-only offset is ignored
    for (int offset = 0; offset < BlockWords; offset++) begin
      if (!counter_listed(offset) && offset != WdtCtrl && offset != WdtLoad &&
          offset != NmiStatus && offset != FeClear) begin
        write_reg(offset, 16'hFFFF);
      end
    end
    for (int offset = 0; offset < BlockWords; offset++) begin
      read_reg(offset, value);
    end
    apply_reset(2);
    read_reg(WdtLoad, value);
    check(value == 16'hFFFF, $sformatf("WDT_LOAD %h in the first cycle after reset", value));
    apply_reset(1);
    write_reg(WdtLoad, 16'h0003);
    read_reg(WdtLoad, value);
    check(value == 16'h0003, "write in the first cycle after reset lost");
  endtask

  // Capture of every array and kind, overflow and FE_CLEAR
  task automatic test_capture();
    logic [15:0] value;
    begin_test("capture");
    for (int array = 0; array <= int'(ArrAxi); array++) begin
      for (int kind = 0; kind < 8; kind++) begin
        err_event_t event_in;
        int source;
        int bank;
        bank = array == int'(ArrDtcm) ? $urandom_range(DTCM_BANKS - 1) : 0;
        event_in = make_event(array_e'(array), err_kind_e'(kind), bank, 24'($urandom()),
                              7'($urandom()));
        source = $urandom_range(DataSources - 1);
        write_reg(FeClear, 16'h0001);
        ev_next[source] = event_in;
        tick();
        read_reg(FeStatus, value);
        check(value == {1'b1, 1'b0, 3'b000, 3'(kind), 4'h0, 4'(array)}, $sformatf(
              "FE_STATUS %h for array %0d kind %0d", value, array, kind));
        read_reg(FeAddrLo, value);
        check(value == event_in.addr[15:0], "FE_ADDR_LO");
        read_reg(FeAddrHi, value);
        check(value == {3'b000, 5'(bank), event_in.addr[23:16]}, "FE_ADDR_HI");
        read_reg(FeSynd, value);
        check(value == {9'h000, event_in.syndrome}, "FE_SYND");
      end
    end

    // two sources in one cycle: the lower one is captured and the other overflows
    for (int first = 0; first < DataSources; first++) begin
      for (int second = first + 1; second < DataSources; second++) begin
        write_reg(FeClear, 16'h0001);
        ev_next[second] = make_event(ArrTag, ErrCorrected, 0, 24'h00BEEF, 7'h11);
        ev_next[first] = make_event(ArrAxi, ErrStoreBus, 0, 24'(first), 7'h22);
        tick();
        read_reg(FeStatus, value);
        check(value == 16'hC507, $sformatf("sources %0d and %0d: FE_STATUS %h", first, second,
                                           value));
        read_reg(FeAddrLo, value);
        check(value == 16'(first), $sformatf("sources %0d and %0d: captured %h", first, second,
                                             value));
      end
    end

    // an event that finds the capture full only sets the overflow
    write_reg(FeClear, 16'h0001);
    ev_next[ErrSrcAxi] = make_event(ArrData, ErrCorrected, 0, 24'h123456, 7'h33);
    tick();
    read_reg(FeStatus, value);
    check(value == 16'h8003, $sformatf("single event: FE_STATUS %h", value));
    ev_next[ErrSrcItcm] = make_event(ArrItcm, ErrUncorrected, 0, 24'h000777, 7'h44);
    tick();
    read_reg(FeStatus, value);
    check(value == 16'hC003, $sformatf("event on a full capture: FE_STATUS %h", value));
    read_reg(FeAddrLo, value);
    check(value == 16'h3456, "first error replaced");

    // FE_CLEAR needs bit 0
    write_reg(FeClear, 16'hFFFE);
    read_reg(FeStatus, value);
    check(value == 16'hC003, "FE_CLEAR without bit 0 cleared");
    write_reg(FeClear, 16'h0001);
    read_reg(FeStatus, value);
    check(value == 16'h0003, $sformatf("FE_CLEAR left FE_STATUS %h", value));

    // a clear in the cycle of an event: the event is captured
    ev_next[ErrSrcItcm] = make_event(ArrItcm, ErrCorrected, 0, 24'h000100, 7'h01);
    tick();
    req_next = reg_req(1'b1, FeClear, 16'h0001);
    ev_next[ErrSrcCache] = make_event(ArrTag, ErrCorrected, 0, 24'h100200, 7'h02);
    tick();
    read_reg(FeStatus, value);
    check(value == 16'h8002, $sformatf("clear and event in one cycle: FE_STATUS %h", value));
    read_reg(FeAddrLo, value);
    check(value == 16'h0200, "clear and event in one cycle: event not captured");
    write_reg(FeClear, 16'h0001);
  endtask

  // Clear NMI_STATUS and take a pending request
  task automatic settle_nmi();
    write_reg(NmiStatus, 16'h0007);
    if (m_nmi_req) begin
      ack_next = 1;
      tick();
    end
  endtask

  // Counter routing, clears, saturation
  task automatic test_counters();
    int expected[BlockWords];
    logic [15:0] value;
    begin_test("counters");
    for (int offset = 0; offset < BlockWords; offset++) begin
      if (counter_listed(offset)) write_reg(offset, 16'h0000);
    end
    expected = '{default: 0};
    // a known number of events per counter, from every source
    for (int round = 0; round < 6; round++) begin
      for (int bank = 0; bank < DTCM_BANKS; bank++) begin
        for (int source = 0; source < DataSources; source++) begin
          ev_next[source] = make_event(ArrDtcm, source % 2 == 0 ? ErrCorrected : ErrScrub,
                                       (bank + source) % DTCM_BANKS, 24'(bank), 7'h01);
          expected[(source % 2 == 0 ? CntDtcmC : CntDtcmU) + (bank + source) % DTCM_BANKS]++;
        end
        tick();
      end
      ev_next[0] = make_event(ArrItcm, ErrCorrected, 0, 24'h1, 7'h1);
      ev_next[1] = make_event(ArrItcm, ErrUncorrected, 0, 24'h2, 7'h1);
      ev_next[2] = make_event(ArrItcm, ErrDma, 0, 24'h3, 7'h1);
      ev_next[3] = make_event(ArrItcm, ErrScrub, 0, 24'h4, 7'h1);
      ev_next[4] = make_event(ArrTag, ErrCorrected, 0, 24'h5, 7'h1);
      expected[CntItcmC] += 1;
      expected[CntItcmU] += 3;
      expected[CntTag] += 1;
      tick();
      ev_next[0] = make_event(ArrData, ErrCorrected, 0, 24'h1, 7'h1);
      ev_next[1] = make_event(ArrRegDu, ErrParity, 0, 24'h2, 7'h1);
      ev_next[2] = make_event(ArrRegAgu, ErrParity, 0, 24'h3, 7'h1);
      ev_next[3] = make_event(ArrRegPfu, ErrParity, 0, 24'h4, 7'h1);
      ev_next[4] = make_event(ArrAxi, err_kind_e'(ErrFetchBus + round % 3), 0, 24'h5, 7'h1);
      expected[CntData] += 1;
      expected[CntReg] += 3;
      expected[CntAxi] += 1;
      tick();
    end
    for (int offset = 0; offset < BlockWords; offset++) begin
      read_reg(offset, value);
      if (counter_listed(offset)) begin
        check(int'(value) == expected[offset], $sformatf(
              "counter 0x%02h: %0d, expected %0d", offset, value, expected[offset]));
      end
    end

    // saturation at 0xFFFF, three events a cycle on one counter and two on another
    write_reg(CntReg, 16'h0000);
    write_reg(CntDtcmU + DTCM_BANKS - 1, 16'h0000);
    for (int index = 0; index < CounterMax / 2 + 2; index++) begin
      ev_next[0] = make_event(ArrRegDu, ErrParity, 0, 24'h0, 7'h0);
      ev_next[1] = make_event(ArrRegAgu, ErrParity, 0, 24'h0, 7'h0);
      ev_next[2] = make_event(ArrRegPfu, ErrParity, 0, 24'h0, 7'h0);
      ev_next[3] = make_event(ArrDtcm, ErrUncorrected, DTCM_BANKS - 1, 24'h0, 7'h0);
      ev_next[4] = make_event(ArrDtcm, ErrDma, DTCM_BANKS - 1, 24'h0, 7'h0);
      tick();
      if (index == CounterMax / 3 - 2) begin
        read_reg(CntReg, value);
        check(value == 16'(CounterMax - 3), $sformatf("CNT_REG %0d before saturation", value));
        read_reg(CntDtcmU + DTCM_BANKS - 1, value);
        check(value == 16'(2 * (CounterMax / 3 - 1)), $sformatf("CNT_DTCM_U %0d", value));
      end
    end
    ticks(1);
    read_reg(CntReg, value);
    check(value == 16'hFFFF, $sformatf("CNT_REG %h not saturated", value));
    read_reg(CntDtcmU + DTCM_BANKS - 1, value);
    check(value == 16'hFFFF, $sformatf("CNT_DTCM_U %h not saturated", value));

    // a write clears, and an event in the same cycle still counts
    req_next = reg_req(1'b1, CntReg, 16'h1234);
    ev_next[2] = make_event(ArrRegDu, ErrParity, 0, 24'h0, 7'h0);
    ev_next[4] = make_event(ArrRegPfu, ErrParity, 0, 24'h0, 7'h0);
    tick();
    read_reg(CntReg, value);
    check(value == 16'h0002, $sformatf("CNT_REG %h after a clear with two events", value));
    write_reg(CntDtcmU + DTCM_BANKS - 1, 16'h0000);
    read_reg(CntDtcmU + DTCM_BANKS - 1, value);
    check(value == 16'h0000, "CNT_DTCM_U not cleared");
    write_reg(FeClear, 16'h0001);
    settle_nmi();
  endtask

  // 32-bit accesses: the even register in bits 15:0 and the one above it in bits 31:16
  task automatic pair_read(int offset, output logic [31:0] value);
    req_next = pair_req(1'b0, offset, 16'h0000, 16'h0000);
    tick();
    value = {last_rdata_hi, last_rdata};
  endtask

  task automatic test_pairs();
    logic [31:0] value;
    begin_test("pairs");
    write_reg(FeClear, 16'h0001);
    write_reg(WdtCtrl, 16'h0000);
    write_reg(WdtLoad, 16'hFFFF);
    req_next = pair_req(1'b1, CntReg, 16'h0000, 16'h0000);
    tick();
    settle_nmi();

    // capture: FE_STATUS with FE_ADDR_LO, FE_ADDR_HI with FE_SYND
    ev_next[1] = make_event(ArrDtcm, ErrCorrected, 5, 24'h00_1234, 7'h2A);
    tick();
    pair_read(FeStatus, value);
    check(value == 32'h1234_8001, $sformatf("FE_STATUS and FE_ADDR_LO %h", value));
    pair_read(FeAddrHi, value);
    check(value == 32'h002A_0500, $sformatf("FE_ADDR_HI and FE_SYND %h", value));

    // FE_CLEAR through the low half, nothing above it
    req_next = pair_req(1'b1, FeClear, 16'h0001, 16'hFFFF);
    tick();
    pair_read(FeStatus, value);
    check(value[15] == 1'b0, $sformatf("FE_STATUS %h after a pair clear", value[15:0]));

    // two counters read and cleared at once
    ev_next[0] = make_event(ArrRegDu, ErrParity, 0, 24'h0, 7'h0);
    ev_next[4] = make_event(ArrAxi, ErrLoadBus, 0, 24'h0, 7'h0);
    tick();
    ev_next[4] = make_event(ArrAxi, ErrLoadBus, 0, 24'h0, 7'h0);
    tick();
    pair_read(CntReg, value);
    check(value == 32'h0002_0001, $sformatf("CNT_REG and CNT_AXI %h", value));
    req_next = pair_req(1'b1, CntReg, 16'h0000, 16'h0000);
    tick();
    pair_read(CntReg, value);
    check(value == 32'h0000_0000, $sformatf("CNT_REG and CNT_AXI %h after a pair write", value));

    // WDT_LOAD written with WDT_CTRL: the enabling reload takes the old WDT_LOAD
    req_next = pair_req(1'b1, WdtCtrl, 16'h0001, 16'h0003);
    tick();
    pair_read(WdtCtrl, value);
    check(value == 32'h0003_0001, $sformatf("WDT_CTRL and WDT_LOAD %h", value));
    pair_read(WdtCount, value);
    check(value[15:0] == 16'hFFFF, $sformatf("WDT_COUNT %h after the enabling pair", value[15:0]));
    write_reg(WdtCtrl, 16'h0000);

    // NMI_STATUS is the odd register above the read-only WDT_COUNT
    ev_next[4] = make_event(ArrAxi, ErrStoreBus, 0, 24'h0, 7'h0);
    tick();
    pair_read(WdtCount, value);
    check(value[31:16] == 16'h0004, $sformatf("NMI_STATUS %h", value[31:16]));
    req_next = pair_req(1'b1, WdtCount, 16'h0000, 16'h0004);
    ack_next = m_nmi_req;
    tick();
    pair_read(WdtCount, value);
    check(value == 32'h0000_FFFF, $sformatf("WDT_COUNT and NMI_STATUS %h after a pair write",
                                             value));
    write_reg(FeClear, 16'h0001);
    settle_nmi();
  endtask

  // NMI_STATUS bits, err_nmi_o and the request against the acknowledge
  task automatic test_nmi();
    logic [15:0] value;
    begin_test("nmi");
    check(!nmi_req && !err_nmi, "NMI pending at the start");

    // kinds that set no bit
    for (int kind = 0; kind < 5; kind++) begin
      ev_next[kind] = make_event(ArrAxi, err_kind_e'(kind), 0, 24'h0, 7'h0);
    end
    tick();
    ticks(1);
    check(!nmi_req && !err_nmi, "an event of kind 0 to 4 raised the NMI");

    // a store bus error: request from the next cycle, held until the acknowledge
    ev_next[ErrSrcAxi] = make_event(ArrAxi, ErrStoreBus, 0, 24'h0, 7'h0);
    tick();
    check(nmi_req && err_nmi, "store bus error did not raise the NMI");
    ticks(5);
    check(nmi_req, "request withdrawn before the acknowledge");
    ack_next = 1;
    tick();
    check(!nmi_req && err_nmi, "request held after the acknowledge, or status lost");
    read_reg(NmiStatus, value);
    check(value == 16'h0004, $sformatf("NMI_STATUS %h after a store bus error", value));

    // the same bit again while set: no new request
    ev_next[ErrSrcCore] = make_event(ArrAxi, ErrStoreBus, 0, 24'h0, 7'h0);
    tick();
    check(!nmi_req, "a bit already set requested again");

    // a new bit in the cycle of the acknowledge keeps the request, a bit already set does not
    ev_next[ErrSrcItcm] = make_event(ArrItcm, ErrDma, 0, 24'h0, 7'h0);
    tick();
    check(nmi_req, "DMA uncorrectable did not request");
    write_reg(NmiStatus, 16'h0004);
    check(nmi_req, "request withdrawn by a clear");
    ev_next[ErrSrcDtcm] = make_event(ArrDtcm, ErrScrub, 0, 24'h0, 7'h0);
    ev_next[ErrSrcAxi] = make_event(ArrAxi, ErrStoreBus, 0, 24'h0, 7'h0);
    ack_next = 1;
    tick();
    check(nmi_req, "request lost with a bit set in the cycle of the acknowledge");
    ticks(3);
    check(nmi_req, "request lost");
    ev_next[ErrSrcDtcm] = make_event(ArrDtcm, ErrScrub, 0, 24'h0, 7'h0);
    ack_next = 1;
    tick();
    check(!nmi_req, "a bit already set kept the request over the acknowledge");

    // write 1 clears, per bit
    write_reg(NmiStatus, 16'h0004);
    read_reg(NmiStatus, value);
    check(value == 16'h0002 && err_nmi, $sformatf("NMI_STATUS %h after clearing bit 2", value));
    write_reg(NmiStatus, 16'hFFFA);
    read_reg(NmiStatus, value);
    check(value == 16'h0000 && !err_nmi, $sformatf("NMI_STATUS %h after clearing all", value));

    // set in the cycle of its clear: stays set and requests again
    ev_next[ErrSrcDtcm] = make_event(ArrDtcm, ErrDma, 0, 24'h0, 7'h0);
    tick();
    ack_next = 1;
    tick();
    check(!nmi_req, "no acknowledge taken");
    req_next = reg_req(1'b1, NmiStatus, 16'h0002);
    ev_next[ErrSrcItcm] = make_event(ArrItcm, ErrScrub, 0, 24'h0, 7'h0);
    tick();
    check(nmi_req && err_nmi, "bit set in the cycle of its clear did not request");
    read_reg(NmiStatus, value);
    check(value == 16'h0002, $sformatf("NMI_STATUS %h", value));
    ack_next = 1;
    write_reg(NmiStatus, 16'h0007);
    check(!nmi_req && !err_nmi, "NMI left after acknowledge and clear");

    // a request outlives the clear of its bit until the acknowledge
    ev_next[ErrSrcAxi] = make_event(ArrAxi, ErrStoreBus, 0, 24'h0, 7'h0);
    tick();
    write_reg(NmiStatus, 16'h0004);
    check(nmi_req && !err_nmi, "request withdrawn by the clear of its bit");
    ack_next = 1;
    tick();
    check(!nmi_req, "request after the acknowledge");
  endtask

  // First cycle NMI_STATUS bit 0 or reset_req_o is seen, reading NMI_STATUS every cycle
  task automatic wait_watchdog(int limit, bit for_reset, output int seen_at);
    logic [15:0] value;
    seen_at = -1;
    for (int index = 0; index < limit && seen_at < 0; index++) begin
      int at;
      logic reset_seen;
      at = cycle;
      reset_seen = reset_req;
      read_reg(NmiStatus, value);
      if (for_reset ? reset_seen : value[0]) begin
        seen_at = at;
      end
    end
  endtask

  task automatic test_watchdog();
    logic [15:0] value;
    int start;
    int seen_at;
    begin_test("watchdog");
    apply_reset(1);

    // first timeout after WDT_LOAD units, counted from the cycle after the enable
    write_reg(WdtLoad, 16'h0002);
    read_reg(WdtCount, value);
    check(value == 16'h0000, "WDT_COUNT moved while disabled");
    start = cycle;
    write_reg(WdtCtrl, 16'h0001);
    read_reg(WdtCount, value);
    check(value == 16'h0002, $sformatf("WDT_COUNT %0d after the enable", value));
    ticks(UnitCycles - 1);
    read_reg(WdtCount, value);
    check(value == 16'h0001, $sformatf("WDT_COUNT %0d after one unit", value));
    wait_watchdog(2 * UnitCycles, 1'b0, seen_at);
    check(seen_at == start + 2 * UnitCycles + 1, $sformatf(
          "first timeout seen %0d cycles after the enable", seen_at - start));
    check(nmi_req && !reset_req, "first timeout: NMI requested, no reset");
    read_reg(WdtCount, value);
    check(value == 16'h0002, $sformatf("WDT_COUNT %0d after the reload", value));

    // a restart ends the first timeout, so the next one is a first timeout again
    ack_next = 1;
    write_reg(NmiStatus, 16'h0001);
    start = cycle;
    write_reg(WdtCtrl, Restart);
    read_reg(WdtCtrl, value);
    check(value == 16'h0001, "restart changed the enable");
    wait_watchdog(3 * UnitCycles, 1'b0, seen_at);
    check(seen_at == start + 2 * UnitCycles + 1 && !reset_req, $sformatf(
          "timeout after a restart seen %0d cycles after it, reset %b", seen_at - start,
          reset_req));
    check(nmi_req, "timeout after a restart did not request the NMI");

    // no restart: the second timeout asks for a reset, and clearing bit 0 does not help
    ack_next = 1;
    write_reg(NmiStatus, 16'h0001);
    start = seen_at;
    wait_watchdog(3 * UnitCycles, 1'b1, seen_at);
    check(seen_at == start + 2 * UnitCycles, $sformatf(
          "reset request %0d cycles after the first timeout", seen_at - start));
    check(!nmi_req, "second timeout requested the NMI");
    read_reg(NmiStatus, value);
    check(value == 16'h0000, $sformatf("NMI_STATUS %h after the second timeout", value));
    write_reg(WdtCtrl, Restart);
    write_reg(WdtCtrl, 16'h0000);
    ticks(3 * UnitCycles);
    check(reset_req, "reset request not held until reset");
    apply_reset(1);
    tick();
    check(!reset_req, "reset request held through reset");

    // halt pauses the count, disable freezes it, enable while enabled does not reload
    write_reg(WdtLoad, 16'h0001);
    start = cycle;
    write_reg(WdtCtrl, 16'h0001);
    ticks(100);
    halt_next = 1;
    ticks(300);
    halt_next = 0;
    write_reg(WdtCtrl, 16'h0000);
    ticks(500);
    write_reg(WdtCtrl, 16'h8000);
    read_reg(WdtCtrl, value);
    check(value == 16'h0000, "bit 15 enabled the watchdog");
    start = cycle;
    write_reg(WdtCtrl, 16'h0001);
    ticks(100);
    write_reg(WdtCtrl, 16'h0003);
    wait_watchdog(2 * UnitCycles, 1'b0, seen_at);
    check(seen_at == start + UnitCycles + 1, $sformatf(
          "timeout %0d cycles after the enable, with a second enable write", seen_at - start));
    ack_next = 1;
    write_reg(NmiStatus, 16'h0001);

    // halt shifts the timeout by the halted cycles
    start = cycle;
    write_reg(WdtCtrl, Restart);
    ticks(50);
    halt_next = 1;
    ticks(77);
    halt_next = 0;
    wait_watchdog(2 * UnitCycles, 1'b0, seen_at);
    check(seen_at == start + UnitCycles + 77 + 1, $sformatf(
          "timeout %0d cycles after the restart, 77 of them halted", seen_at - start));
    ack_next = 1;
    write_reg(NmiStatus, 16'h0001);

    // a WDT_LOAD write waits for the next reload
    write_reg(WdtLoad, 16'h0003);
    start = cycle;
    write_reg(WdtCtrl, Restart);
    write_reg(WdtLoad, 16'h0001);
    read_reg(WdtCount, value);
    check(value == 16'h0003, $sformatf("WDT_COUNT %0d, the new load was taken early", value));
    wait_watchdog(4 * UnitCycles, 1'b0, seen_at);
    check(seen_at == start + 3 * UnitCycles + 1, $sformatf(
          "timeout %0d cycles after a restart with 3 units", seen_at - start));
    read_reg(WdtCount, value);
    check(value == 16'h0001, $sformatf("WDT_COUNT %0d after reloading the new load", value));
    ack_next = 1;
    write_reg(NmiStatus, 16'h0001);

    // a restart in the cycle of the timeout wins
    start = cycle;
    write_reg(WdtCtrl, Restart);
    ticks(UnitCycles - 1);
    write_reg(WdtCtrl, Restart);
    tick();
    check(!nmi_req && !err_nmi, "timeout taken in the cycle of a restart");

    // WDT_LOAD 0 acts as one unit, and a restart while disabled keeps it disabled
    write_reg(WdtLoad, 16'h0000);
    write_reg(WdtCtrl, 16'h0000);
    write_reg(WdtCtrl, Restart);
    read_reg(WdtCtrl, value);
    check(value == 16'h0000, "restart enabled the watchdog");
    read_reg(WdtCount, value);
    check(value == 16'h0000, "restart while disabled did not reload");
    start = cycle;
    write_reg(WdtCtrl, 16'h0001);
    wait_watchdog(2 * UnitCycles, 1'b0, seen_at);
    check(seen_at == start + UnitCycles + 1, $sformatf(
          "WDT_LOAD 0: timeout %0d cycles after the enable", seen_at - start));
    write_reg(WdtCtrl, 16'h0000);
    apply_reset(1);
  endtask

  // Stored bits of the watchdog setup flipped by hierarchy between two edges, as an upset
  task automatic flip_wdt(bit load, int position);
    if (load) begin
      u_dut.wdt_load_q[position] = !u_dut.wdt_load_q[position];
      m_wdt_load = m_wdt_load ^ (1 << position);
    end else begin
      u_dut.wdt_enable_par_q = !u_dut.wdt_enable_par_q;
    end
    m_wdt_par_error[load] = 1;
  endtask

  task automatic test_watchdog_parity();
    logic [15:0] value;
    int start;
    int seen_at;
    begin_test("watchdog setup parity");
    apply_reset(1);

    // a bad enable counts from WDT_COUNT as it stands (0 after reset, so one unit)
    write_reg(WdtLoad, 16'h0003);
    start = cycle;
    flip_wdt(1'b0, 0);
    ticks(3);
    read_reg(FeStatus, value);
    check(value == (16'h8000 | 16'(ErrParity) << 8 | 16'(ArrWdt)), $sformatf(
          "FE_STATUS %h after an upset of the enable entry", value));
    read_reg(FeAddrLo, value);
    check(value == MmrErrBase + 16'(WdtCtrl), $sformatf("FE_ADDR %h", value));
    read_reg(CntReg, value);
    check(value == 16'h0001, $sformatf("CNT_REG %0d", value));
    read_reg(NmiStatus, value);
    check(value == 16'h0008 && nmi_req, $sformatf("NMI_STATUS %h, request %b", value, nmi_req));
    read_reg(WdtCtrl, value);
    check(value == 16'h0000, "WDT_CTRL reads its stored value");
    wait_watchdog(2 * UnitCycles, 1'b0, seen_at);
    check(seen_at == start + UnitCycles + 1, $sformatf(
          "bad enable: timeout %0d cycles after the upset", seen_at - start));
    read_reg(WdtCount, value);
    check(value == 16'h0003, $sformatf("WDT_COUNT %0d after the reload", value));
    ack_next = 1;
    write_reg(NmiStatus, 16'h0009);

    // a write of the enable gives good parity, so the watchdog stops
    write_reg(WdtCtrl, 16'h0000);
    ticks(4 * UnitCycles);
    read_reg(NmiStatus, value);
    check(value == 16'h0000, "watchdog counted after the enable was rewritten");

    // a bad WDT_LOAD reloads 1 at the enable and at a timeout
    write_reg(FeClear, 16'h0001);
    flip_wdt(1'b1, 5);
    ticks(3);
    read_reg(FeAddrLo, value);
    check(value == MmrErrBase + 16'(WdtLoad), $sformatf("FE_ADDR %h", value));
    read_reg(WdtLoad, value);
    check(value == 16'h0023, $sformatf("WDT_LOAD reads %h", value));
    start = cycle;
    write_reg(WdtCtrl, 16'h0001);
    read_reg(WdtCount, value);
    check(value == 16'h0001, $sformatf("WDT_COUNT %0d after an enable with a bad WDT_LOAD", value));
    wait_watchdog(2 * UnitCycles, 1'b0, seen_at);
    check(seen_at == start + UnitCycles + 1, $sformatf(
          "bad WDT_LOAD: timeout %0d cycles after the enable", seen_at - start));
    ack_next = 1;
    write_reg(NmiStatus, 16'h0009);

    // a write of WDT_LOAD ends it, and the next reload takes the new value
    write_reg(WdtLoad, 16'h0002);
    write_reg(WdtCtrl, Restart);
    read_reg(WdtCount, value);
    check(value == 16'h0002, $sformatf("WDT_COUNT %0d after WDT_LOAD was rewritten", value));
    read_reg(CntReg, value);
    check(value == 16'h0002, $sformatf("CNT_REG %0d after two upsets", value));
    write_reg(WdtCtrl, 16'h0000);
    apply_reset(1);
  endtask

  // Random events, register traffic, halts, acknowledges and resets
  // One parity event of every configuration input: its source number, address, CNT_REG,
  // NMI_STATUS bit 3 and the request; then the scrub setup and debug inputs in one cycle
  task automatic test_config_sources();
    logic [15:0] value;
    array_e arrays[7] = '{ArrMpu, ArrIcfg, ArrXpage, ArrIcctrl, ArrScrub, ArrDbg, ArrCluster};
    logic [23:0] addresses[7] = '{24'h008185, 24'h008102, 24'h008300, 24'h008310, 24'h008321,
                                  24'h00003D, 24'h008339};
    begin_test("configuration sources");
    for (int index = 0; index < 7; index++) begin
      int source;
      source = ErrSrcMpu + index;
      write_reg(FeClear, 16'h0001);
      write_reg(CntReg, 16'h0000);
      write_reg(NmiStatus, 16'h000F);
      if (nmi_req) begin
        ack_next = 1;
        tick();
      end
      ev_next[source] = make_event(arrays[index], ErrParity, 0, addresses[index], '0);
      tick();
      check(nmi_req, $sformatf("source %0d: no error NMI request", int'(arrays[index])));
      read_reg(FeStatus, value);
      check(value == (16'h8000 | 16'(ErrParity) << 8 | 16'(arrays[index])), $sformatf(
            "source %0d: FE_STATUS %h", int'(arrays[index]), value));
      read_reg(FeAddrLo, value);
      check(value == addresses[index][15:0], $sformatf("source %0d: FE_ADDR_LO %h",
                                                       int'(arrays[index]), value));
      read_reg(FeSynd, value);
      check(value == 16'h0000, $sformatf("source %0d: FE_SYND %h", int'(arrays[index]), value));
      read_reg(CntReg, value);
      check(value == 16'h0001, $sformatf("source %0d: CNT_REG %h", int'(arrays[index]), value));
      read_reg(NmiStatus, value);
      check(value == 16'h0008, $sformatf("source %0d: NMI_STATUS %h", int'(arrays[index]),
                                         value));
    end
    write_reg(FeClear, 16'h0001);
    ev_next[ErrSrcDbg] = make_event(ArrDbg, ErrParity, 0, 24'h000039, '0);
    ev_next[ErrSrcScrub] = make_event(ArrScrub, ErrParity, 0, 24'h008320, '0);
    tick();
    read_reg(FeStatus, value);
    check(value == (16'hC000 | 16'(ErrParity) << 8 | 16'(ArrScrub)), $sformatf(
          "scrub setup and debug in one cycle: FE_STATUS %h", value));
    read_reg(CntReg, value);
    check(value == 16'h0003, $sformatf("scrub setup and debug in one cycle: CNT_REG %h", value));
    write_reg(NmiStatus, 16'h000F);
    write_reg(FeClear, 16'h0001);
    if (nmi_req) begin
      ack_next = 1;
      tick();
    end
  endtask

  task automatic test_random(int phases, int phase_cycles);
    begin_test("random");
    seen_lost = 0;
    seen_full = 0;
    seen_saturated = 0;
    seen_first_timeout = 0;
    seen_second_timeout = 0;
    seen_ack_with_new = 0;
    seen_clear_with_event = 0;
    seen_halted_running = 0;
    auto_ack = 1;
    for (int phase = 0; phase < phases; phase++) begin
      int p_event;
      int p_reg;
      int p_write;
      int p_halt;
      int p_wdt;
      p_event = phase % 4 == 0 ? 90 : phase % 4 == 1 ? 30 : phase % 4 == 2 ? 5 : 0;
      p_wdt = phase % 3 == 0 ? 0 : phase % 3 == 1 ? 3 : 30;
      // a running watchdog that software leaves alone
      if (p_wdt == 0 && $urandom_range(1) != 0) begin
        write_reg(WdtLoad, 16'(1 + $urandom_range(1)));
        write_reg(WdtCtrl, 16'h0001);
      end
      p_reg = 10 + $urandom_range(60);
      p_write = 20 + $urandom_range(50);
      p_halt = $urandom_range(3);
      p_ack = 5 + $urandom_range(60);
      for (int index = 0; index < phase_cycles; index++) begin
        if ($urandom_range(4999) == 0) begin
          apply_reset(1 + $urandom_range(3));
          // the first cycle after reset carries a register access and events
          req_next = reg_req($urandom_range(1), random_offset(p_wdt), 16'($urandom()));
          for (int source = 0; source < ErrSources; source++) begin
            if ($urandom_range(1) != 0) ev_next[source] = random_event(source);
          end
          tick();
          continue;
        end
        for (int source = 0; source < ErrSources; source++) begin
          if ($urandom_range(99) < p_event) begin
            ev_next[source] = random_event(source);
          end
        end
        if ($urandom_range(99) < p_reg) begin
          int offset;
          bit write;
          offset = random_offset(p_wdt);
          write = $urandom_range(99) < p_write;
          req_next = reg_req(write, offset, write ? random_wdata(offset) : 16'h0000);
          if ($urandom_range(99) < 25) begin
            offset = offset & ~1;
            req_next = pair_req(write, offset, write ? random_wdata(offset) : 16'h0000,
                                write ? random_wdata(offset + 1) : 16'h0000);
          end
        end
        if ($urandom_range(999) < 10 * p_halt) begin
          halt_next = !halt_next;
        end
        tick();
      end
    end
    auto_ack = 0;
    halt_next = 0;
    $display("  coverage: %0d lost in a cycle, %0d on a full capture, %0d saturated,",
             seen_lost, seen_full, seen_saturated);
    $display("  %0d first and %0d second timeouts, %0d new bits on an acknowledge,",
             seen_first_timeout, seen_second_timeout, seen_ack_with_new);
    $display("  %0d clears with an event, %0d halted cycles", seen_clear_with_event,
             seen_halted_running);
    // saturation takes 65,535 events on one counter and is tested on its own
    check(seen_lost > 0 && seen_full > 0 && seen_first_timeout > 0 && seen_second_timeout > 0 &&
          seen_ack_with_new > 0 && seen_clear_with_event > 0 && seen_halted_running > 0 &&
          seen_pair_reads > 100 && seen_pair_writes > 100, "a case was not reached");
    $display("  %0d pair reads, %0d pair writes", seen_pair_reads, seen_pair_writes);
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    clear_next();
    events = '0;
    mmr_req = '0;
    halt = 1'b0;
    nmi_ack = 1'b0;
    model_reset();
    @(negedge clk);
    apply_reset(3);
    test_reset_values();
    test_capture();
    test_counters();
    test_nmi();
    test_watchdog();
    test_watchdog_parity();
    test_config_sources();
    test_pairs();
    test_random(100, 3000);
    $display("tb_err_unit DTCM_BANKS=%0d", DTCM_BANKS);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_err_unit failed");
    end
    $finish;
  end

  initial begin
    #(64'd100_000_000);
    $fatal(1, "tb_err_unit timed out");
  end

endmodule
