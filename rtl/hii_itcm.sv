// ITCM with SECDED, fetch port, DMA and debug port, correction write-back and scrubber.
`include "hii_assert.svh"

module hii_itcm #(
    parameter int unsigned ITCM_WORDS     = 8192,
    parameter int unsigned SCRUB_INTERVAL = 256
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 ram_rst_ni,   // early reset, for the RAM enable gates only
    // fetch
    input  hii_pkg::ifetch_req_t fetch_req_i,
    output logic                 fetch_gnt_o,
    output hii_pkg::ifetch_rsp_t fetch_rsp_o,
    // DMA and debug
    input  hii_pkg::tcm_req_t    ext_req_i,
    output logic                 ext_ready_o,
    output hii_pkg::tcm_rsp_t    ext_rsp_o,
    input  logic                 ext_keep_i,   // a request waits behind the one taken
    // scrubber
    input  logic                 scrub_en_i,
    // errors
    input  hii_pkg::ifetch_req_t fault_req_i,  // word of a packet that faults on its code
    output logic                 fault_ack_o,  // its event is in the error unit from now on
    output hii_pkg::err_event_t  err_event_o
);

  localparam int unsigned AddrWidth = $clog2(ITCM_WORDS);
  localparam int unsigned DataWidth = 32;
  localparam int unsigned CheckWidth = hii_pkg::ImemCheckWidth;
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;
  localparam int unsigned WbDepth = 2;
  localparam int unsigned StarveLimit = 8;

  // Every event comes from one array read and is found two cycles after it, whoever read,
  // so at most one event arrives per cycle and the queue never holds more than one.
  localparam int unsigned EventDepth = 2;
  localparam int unsigned EventSources = 3;
  localparam int unsigned KindWidth = $bits(hii_pkg::err_kind_e);
  localparam int unsigned EventWidth = KindWidth + AddrWidth + CheckWidth;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [CodeWidth-1:0] code_t;
  typedef logic [DataWidth-1:0] data_t;

  // ---------------------------------------------------------------------------
  // ARRAY
  // ---------------------------------------------------------------------------
  logic  sram_req;
  logic  sram_we;
  addr_t sram_addr;
  code_t sram_wdata;
  code_t sram_rdata;
  logic  write_en;

  hii_sram_sp #(
      .DEPTH(ITCM_WORDS),
      .WIDTH(CodeWidth)
  ) u_sram (
      .clk_i     (clk_i),
      .ram_rst_ni(ram_rst_ni),
      .req_i     (sram_req),
      .we_i      (sram_we),
      .addr_i    (sram_addr),
      .wdata_i   (sram_wdata),
      .rdata_o   (sram_rdata)
  );

  assign write_en = sram_req && sram_we;

  function automatic logic hit(addr_t addr, logic en, addr_t written);
    return en && written == addr;
  endfunction

  // ---------------------------------------------------------------------------
  // DMA AND DEBUG REQUEST
  // ---------------------------------------------------------------------------
  // A whole-word write goes straight in. A partial write reads the word, merges the
  // strobed bytes into the corrected word and writes it back, and takes no new request
  // until that write is done. An address past the ITCM is answered with an error.
  typedef enum logic [1:0] {
    RmwIdle,
    RmwRead,  // read granted, waiting for the decoded word
    RmwWrite  // merged word waiting for the array
  } rmw_e;

  rmw_e rmw_q, rmw_d;
  data_t rmw_wdata_q;
  logic [3:0] rmw_strb_q;
  addr_t rmw_addr_q;
  code_t rmw_code_q;

  logic ext_reject;
  logic ext_no_access;
  logic ext_partial;
  logic ext_active;
  logic ext_write;
  addr_t ext_addr;
  code_t ext_code;
  code_t ext_new_code;
  logic ext_force;
  logic ext_go;
  logic ext_accept;
  logic [$clog2(StarveLimit+1)-1:0] starve_q;

  hii_secded_enc #(
      .DATA_WIDTH (DataWidth),
      .CHECK_WIDTH(CheckWidth)
  ) u_ext_enc (
      .data_i(ext_req_i.wdata),
      .code_o(ext_new_code)
  );

  assign ext_reject = ext_req_i.valid && (|ext_req_i.addr[23:AddrWidth]);
  assign ext_partial = ext_req_i.write && ext_req_i.strb != 4'hF && ext_req_i.strb != 4'h0 &&
      !ext_reject;
  assign ext_no_access = ext_req_i.valid && rmw_q == RmwIdle &&
      (ext_reject || (ext_req_i.write && ext_req_i.strb == 4'h0));

  // One requester carries either a new request or the write of a pending merge
  always_comb begin
    if (rmw_q == RmwWrite) begin
      ext_active = 1'b1;
      ext_write  = 1'b1;
      ext_addr   = rmw_addr_q;
      ext_code   = rmw_code_q;
    end else begin
      ext_active = ext_req_i.valid && rmw_q == RmwIdle && !ext_no_access;
      ext_write  = ext_req_i.write && !ext_partial;
      ext_addr   = ext_req_i.addr[AddrWidth-1:0];
      ext_code   = ext_new_code;
    end
  end

  assign ext_force = 32'(starve_q) >= StarveLimit;

  // ---------------------------------------------------------------------------
  // ARBITRATION
  // ---------------------------------------------------------------------------
  // A starved DMA request, then the fault report, fetch, write-back, scrubber and DMA
  logic ext_forced_go;
  logic fault_valid_q;
  addr_t fault_addr_q;
  logic fault_go;
  logic fetch_go;
  logic [WbDepth-1:0] wb_valid_q;
  logic [WbDepth-1:0] wb_go;
  addr_t [WbDepth-1:0] wb_addr_q;
  code_t [WbDepth-1:0] wb_code;
  logic scrub_req;
  logic scrub_write;
  logic scrub_go;
  addr_t scrub_addr;
  code_t scrub_code;
  logic ext_normal_go;
  addr_t fetch_addr;

  assign fetch_addr    = fetch_req_i.addr[AddrWidth+1:2];
  assign ext_forced_go = ext_active && ext_force;
  assign fault_go      = fault_valid_q && !ext_forced_go;
  assign fetch_go      = fetch_req_i.valid && !ext_forced_go && !fault_valid_q;

  always_comb begin
    logic busy;
    busy = ext_forced_go || fault_go || fetch_go;
    for (int unsigned entry = 0; entry < WbDepth; entry++) begin
      wb_go[entry] = wb_valid_q[entry] && !busy;
      busy = busy || wb_go[entry];
    end
    scrub_go      = scrub_req && !busy;
    busy          = busy || scrub_go;
    ext_normal_go = ext_active && !ext_force && !busy;
  end

  assign ext_go = ext_forced_go || ext_normal_go;

  always_comb begin
    sram_req   = 1'b1;
    sram_we    = 1'b0;
    sram_addr  = '0;
    sram_wdata = '0;
    if (ext_go) begin
      sram_we    = ext_write;
      sram_addr  = ext_addr;
      sram_wdata = ext_code;
    end else if (fault_go) begin
      sram_addr = fault_addr_q;
    end else if (fetch_go) begin
      sram_addr = fetch_addr;
    end else if (|wb_go) begin
      sram_we = 1'b1;
      for (int unsigned entry = 0; entry < WbDepth; entry++) begin
        if (wb_go[entry]) begin
          sram_addr  = wb_addr_q[entry];
          sram_wdata = wb_code[entry];
        end
      end
    end else if (scrub_go) begin
      sram_we    = scrub_write;
      sram_addr  = scrub_addr;
      sram_wdata = scrub_code;
    end else begin
      sram_req = 1'b0;
    end
  end

  assign fetch_gnt_o = fetch_go;
  assign ext_accept  = ext_no_access || (ext_go && rmw_q == RmwIdle);
  assign ext_ready_o = ext_accept;

  // The report of a packet's fault reads its word again for the event, and waits only for a
  // starved DMA request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
    end else if (fault_req_i.valid) begin
      fault_valid_q <= 1'b1;
    end else if (fault_go) begin
      fault_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fault_req_i.valid) begin
      fault_addr_q <= fault_req_i.addr[AddrWidth+1:2];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starve_q <= '0;
    end else if (ext_active && !ext_go) begin
      if (!ext_force) begin
        starve_q <= starve_q + 1'b1;
      end
    end else if (!ext_keep_i) begin
      starve_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // FETCH PIPELINE
  // ---------------------------------------------------------------------------
  logic f1_valid_q;
  logic f2_valid_q;
  logic f1_fault_q;  // read for a fault report
  logic f2_fault_q;
  addr_t f1_addr_q;
  addr_t f2_addr_q;
  code_t f2_raw_q;
  logic f1_stale_q;
  logic f2_stale_q;
  logic f2_hit;
  data_t f2_data;
  logic [CheckWidth-1:0] f2_syndrome;
  logic f2_single;
  logic f2_double;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
      f1_fault_q <= 1'b0;
      f2_fault_q <= 1'b0;
      f1_stale_q <= 1'b0;
      f2_stale_q <= 1'b0;
    end else begin
      f1_valid_q <= fetch_go;
      f2_valid_q <= f1_valid_q;
      f1_fault_q <= fault_go;
      f2_fault_q <= f1_fault_q;
      f1_stale_q <= 1'b0;
      f2_stale_q <= f1_stale_q || hit(f1_addr_q, write_en, sram_addr);
    end
  end

  always_ff @(posedge clk_i) begin
    f1_addr_q <= fault_go ? fault_addr_q : fetch_addr;
    f2_addr_q <= f1_addr_q;
    f2_raw_q  <= sram_rdata;
  end

  hii_secded_dec #(
      .DATA_WIDTH (DataWidth),
      .CHECK_WIDTH(CheckWidth)
  ) u_fetch_dec (
      .code_i    (f2_raw_q),
      .data_o    (f2_data),
      .syndrome_o(f2_syndrome),
      .single_o  (f2_single),
      .double_o  (f2_double)
  );

  assign f2_hit = hit(f2_addr_q, write_en, sram_addr);

  always_comb begin
    fetch_rsp_o       = '0;
    fetch_rsp_o.valid = f2_valid_q;
    fetch_rsp_o.data  = f2_data;
    fetch_rsp_o.err   = f2_double ? hii_pkg::FetchEcc : hii_pkg::FetchOk;
  end

  // ---------------------------------------------------------------------------
  // DMA PIPELINE
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic  read;
    logic  merge;  // read of a partial write
    logic  error;
    addr_t addr;
  } ext_stage_t;

  ext_stage_t ext_new;
  ext_stage_t s1_q;
  ext_stage_t s2_q;
  logic s1_valid_q;
  logic s2_valid_q;
  logic s1_stale_q;
  logic s2_stale_q;
  code_t s2_raw_q;
  data_t s2_data;
  logic [CheckWidth-1:0] s2_syndrome;
  logic s2_single;
  logic s2_double;
  logic s2_checked;
  logic s2_hit;
  data_t merged;
  code_t merged_code;

  // The merge write re-enters the pipeline so that its response follows two cycles later
  always_comb begin
    ext_new.read  = !ext_write && !(rmw_q == RmwIdle && ext_partial);
    ext_new.merge = rmw_q == RmwIdle && ext_partial;
    ext_new.error = rmw_q == RmwIdle && ext_reject;
    ext_new.addr  = ext_addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s1_stale_q <= 1'b0;
      s2_stale_q <= 1'b0;
    end else begin
      s1_valid_q <= ext_accept || (ext_go && rmw_q == RmwWrite);
      s2_valid_q <= s1_valid_q;
      s1_stale_q <= 1'b0;
      s2_stale_q <= s1_stale_q || hit(s1_q.addr, write_en, sram_addr);
    end
  end

  always_ff @(posedge clk_i) begin
    s1_q     <= ext_new;
    s2_q     <= s1_q;
    s2_raw_q <= sram_rdata;
  end

  hii_secded_dec #(
      .DATA_WIDTH (DataWidth),
      .CHECK_WIDTH(CheckWidth)
  ) u_ext_dec (
      .code_i    (s2_raw_q),
      .data_o    (s2_data),
      .syndrome_o(s2_syndrome),
      .single_o  (s2_single),
      .double_o  (s2_double)
  );

  assign s2_checked = s2_valid_q && (s2_q.read || s2_q.merge) && !s2_q.error;
  assign s2_hit     = hit(s2_q.addr, write_en, sram_addr);

  always_comb begin
    for (int unsigned index = 0; index < 4; index++) begin
      merged[8*index+:8] = rmw_strb_q[index] ? rmw_wdata_q[8*index+:8] : s2_data[8*index+:8];
    end
  end

  hii_secded_enc #(
      .DATA_WIDTH (DataWidth),
      .CHECK_WIDTH(CheckWidth)
  ) u_merge_enc (
      .data_i(merged),
      .code_o(merged_code)
  );

  always_comb begin
    ext_rsp_o       = '0;
    ext_rsp_o.valid = s2_valid_q && !s2_q.merge;
    if (s2_valid_q && s2_q.read && !s2_q.error) begin
      ext_rsp_o.rdata = s2_data;
      ext_rsp_o.error = s2_double;
    end
    if (s2_valid_q && s2_q.error) begin
      ext_rsp_o.error = 1'b1;
    end
    // a partial write over an uncorrectable word is dropped and answered at once
    if (s2_valid_q && s2_q.merge && s2_double) begin
      ext_rsp_o.valid = 1'b1;
      ext_rsp_o.error = 1'b1;
    end
  end

  // MERGE STATE
  always_comb begin
    rmw_d = rmw_q;
    unique case (rmw_q)
      RmwIdle:  if (ext_accept && ext_new.merge) rmw_d = RmwRead;
      RmwRead:  if (s2_valid_q && s2_q.merge) rmw_d = s2_double ? RmwIdle : RmwWrite;
      RmwWrite: if (ext_go) rmw_d = RmwIdle;
      default:  rmw_d = RmwIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_q <= RmwIdle;
    end else begin
      rmw_q <= rmw_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rmw_q == RmwIdle) begin
      rmw_wdata_q <= ext_req_i.wdata;
      rmw_strb_q  <= ext_req_i.strb;
      rmw_addr_q  <= ext_req_i.addr[AddrWidth-1:0];
    end
    if (rmw_q == RmwRead) begin
      rmw_code_q <= merged_code;
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE-BACK
  // ---------------------------------------------------------------------------
  // Corrected words from fetch and DMA reads. A full buffer drops the correction, and the
  // word stays correctable for the next read or the scrubber.
  logic [1:0] wb_push;
  addr_t [1:0] wb_push_addr;
  data_t [1:0] wb_push_data;
  logic [WbDepth-1:0] wb_valid_d;
  addr_t [WbDepth-1:0] wb_addr_d;
  data_t [WbDepth-1:0] wb_data_q, wb_data_d;

  assign wb_push[0]      = f2_valid_q && f2_single && !f2_stale_q && !f2_hit;
  assign wb_push_addr[0] = f2_addr_q;
  assign wb_push_data[0] = f2_data;
  assign wb_push[1]      = s2_checked && s2_q.read && s2_single && !s2_stale_q && !s2_hit;
  assign wb_push_addr[1] = s2_q.addr;
  assign wb_push_data[1] = s2_data;

  always_comb begin
    logic [1:0] pending;
    pending = wb_push;
    for (int unsigned entry = 0; entry < WbDepth; entry++) begin
      wb_valid_d[entry] = wb_valid_q[entry] && !wb_go[entry] &&
          !hit(wb_addr_q[entry], write_en, sram_addr);
      wb_addr_d[entry] = wb_addr_q[entry];
      wb_data_d[entry] = wb_data_q[entry];
      if (!wb_valid_q[entry]) begin
        for (int unsigned source = 0; source < 2; source++) begin
          if (pending[source] && !wb_valid_d[entry]) begin
            wb_valid_d[entry] = 1'b1;
            wb_addr_d[entry]  = wb_push_addr[source];
            wb_data_d[entry]  = wb_push_data[source];
            pending[source]   = 1'b0;
          end
        end
      end
    end
  end

  for (genvar entry = 0; entry < WbDepth; entry++) begin : gen_wb
    hii_secded_enc #(
        .DATA_WIDTH (DataWidth),
        .CHECK_WIDTH(CheckWidth)
    ) u_enc (
        .data_i(wb_data_q[entry]),
        .code_o(wb_code[entry])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= '0;
    end else begin
      wb_valid_q <= wb_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    wb_addr_q <= wb_addr_d;
    wb_data_q <= wb_data_d;
  end

  // ---------------------------------------------------------------------------
  // SCRUBBER
  // ---------------------------------------------------------------------------
  logic scrub_err_valid;
  logic scrub_err_uncorr;
  addr_t scrub_err_addr;
  logic [CheckWidth-1:0] scrub_err_syndrome;

  hii_itcm_scrub #(
      .ADDR_WIDTH(AddrWidth),
      .INTERVAL  (SCRUB_INTERVAL)
  ) u_scrub (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (scrub_en_i),
      .req_valid_o   (scrub_req),
      .req_write_o   (scrub_write),
      .req_addr_o    (scrub_addr),
      .req_code_o    (scrub_code),
      .grant_i       (scrub_go),
      .write_en_i    (write_en),
      .write_addr_i  (sram_addr),
      .sram_rdata_i  (sram_rdata),
      .err_valid_o   (scrub_err_valid),
      .err_uncorr_o  (scrub_err_uncorr),
      .err_addr_o    (scrub_err_addr),
      .err_syndrome_o(scrub_err_syndrome)
  );

  // ---------------------------------------------------------------------------
  // ERROR EVENTS
  // ---------------------------------------------------------------------------
  // Fetch, DMA and scrubber events enter the queue in that order and leave one per cycle.
  // The kind names the reader. A fetch read reports only corrections, and the uncorrectable
  // event comes from the read of a fault report, whatever that read finds, so that it counts
  // once for the packet that faulted.
  logic [EventSources-1:0] ev_push;
  logic [EventSources-1:0][EventWidth-1:0] ev_data;
  logic ev_valid;
  logic [EventWidth-1:0] ev_head;
  logic [$clog2(EventDepth+1)-1:0] ev_free;

  // REPORT POSITION
  // The faulting packet waits in W until its event leaves the queue, so the queue slot of the
  // report is followed down to the head. The queue pops every cycle, so the wait is bounded.
  typedef logic [$clog2(EventDepth+1)-1:0] slot_t;
  slot_t report_pos_q;
  slot_t report_pos_d;
  logic  report_queued_q;
  logic  report_queued_d;
  logic  report_at_head;  // on err_event_o this cycle
  logic  fault_ack_q;

  assign report_at_head = report_queued_q && report_pos_q == '0;

  always_comb begin
    report_queued_d = report_queued_q;
    report_pos_d    = report_pos_q;
    if (f2_fault_q) begin
      report_queued_d = 1'b1;
      report_pos_d    = slot_t'(EventDepth) - ev_free - slot_t'(ev_valid);
    end else if (report_at_head) begin
      report_queued_d = 1'b0;
    end else if (report_queued_q) begin
      report_pos_d = report_pos_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_queued_q <= 1'b0;
      report_pos_q    <= '0;
      fault_ack_q     <= 1'b0;
    end else begin
      report_queued_q <= report_queued_d;
      report_pos_q    <= report_pos_d;
      if (fault_req_i.valid) begin
        fault_ack_q <= 1'b0;
      end else if (report_queued_d && report_pos_d == '0) begin
        fault_ack_q <= 1'b1;
      end
    end
  end

  assign fault_ack_o = fault_ack_q;

  assign ev_push[0] = (f2_valid_q && f2_single) || f2_fault_q;
  assign ev_data[0] = {
    f2_fault_q ? hii_pkg::ErrUncorrected : hii_pkg::ErrCorrected, f2_addr_q, f2_syndrome
  };
  assign ev_push[1] = s2_checked && (s2_single || s2_double);
  assign ev_data[1] = {s2_double ? hii_pkg::ErrDma : hii_pkg::ErrCorrected, s2_q.addr, s2_syndrome};
  assign ev_push[2] = scrub_err_valid;
  assign ev_data[2] = {
    scrub_err_uncorr ? hii_pkg::ErrScrub : hii_pkg::ErrCorrected, scrub_err_addr, scrub_err_syndrome
  };

  hii_ecc_queue #(
      .WIDTH  (EventWidth),
      .DEPTH  (EventDepth),
      .SOURCES(EventSources)
  ) u_events (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ev_push),
      .data_i (ev_data),
      .valid_o(ev_valid),
      .data_o (ev_head),
      .free_o (ev_free)
  );

  always_comb begin
    err_event_o          = '0;
    err_event_o.valid    = ev_valid;
    err_event_o.array    = hii_pkg::ArrItcm;
    err_event_o.kind     = hii_pkg::err_kind_e'(ev_head[EventWidth-1-:KindWidth]);
    err_event_o.addr     = 24'(ev_head[CheckWidth+:AddrWidth]);
    err_event_o.syndrome = ev_head[CheckWidth-1:0];
  end

  // ---------------------------------------------------------------------------
  // INVARIANTS
  // ---------------------------------------------------------------------------
  logic unused_fetch_addr;

  assign unused_fetch_addr = ^{fetch_req_i.addr[hii_pkg::PcWidth-1:AddrWidth+2],
                               fetch_req_i.addr[1:0],
                               fault_req_i.addr[hii_pkg::PcWidth-1:AddrWidth+2],
                               fault_req_i.addr[1:0]};

  `HII_ASSERT_INIT(
      SizeSupported_A,
      ITCM_WORDS >= 2048 && ITCM_WORDS <= 16384 && (ITCM_WORDS & (ITCM_WORDS - 1)) == 0)
  `HII_ASSERT(OneUserPerCycle_A, $onehot0({ext_go, fault_go, fetch_go, wb_go, scrub_go}), clk_i,
              rst_ni)
  `HII_ASSERT(FetchInRange_A,
              fetch_req_i.valid |-> fetch_req_i.addr[hii_pkg::PcWidth-1:AddrWidth+2] == '0, clk_i,
              rst_ni)
  `HII_ASSERT(FaultInRange_A,
              fault_req_i.valid |-> fault_req_i.addr[hii_pkg::PcWidth-1:AddrWidth+2] == '0, clk_i,
              rst_ni)
  `HII_ASSERT(
      OneFaultReport_A,
      fault_req_i.valid |-> !fault_valid_q && !f1_fault_q && !f2_fault_q && !report_queued_q,
      clk_i, rst_ni)
  `HII_ASSERT(ReportAtHead_A, report_at_head |-> ev_valid && fault_ack_q, clk_i, rst_ni)
  `HII_ASSERT(ReportKind_A, report_at_head |-> err_event_o.kind == hii_pkg::ErrUncorrected, clk_i,
              rst_ni)
  `HII_ASSERT(OneEventPerCycle_A, $onehot0(ev_push), clk_i, rst_ni)
  `HII_ASSERT(EventQueueNeverFull_A, ev_free != '0, clk_i, rst_ni)
  `HII_ASSERT(MergeOrder_A, rmw_q != RmwIdle |-> !ext_ready_o, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(GrantKnown_A, {fetch_gnt_o, ext_ready_o}, clk_i, rst_ni)
  `HII_COVER(ExtForced_C, ext_forced_go && fetch_req_i.valid, clk_i, rst_ni)

endmodule
