// System slave unit test: random AXI traffic against a value-history model of every target.
module tb_sys_slave #(
    parameter int unsigned ITCM_WORDS = 8192,
    parameter int unsigned DTCM_WORDS = 32768,
    parameter int unsigned BANKS      = 16
);

  import hii_pkg::*;

  // ---------------------------------------------------------------------------
  // MAP AND CODES (from the specification)
  // ---------------------------------------------------------------------------
  localparam longint ItcmBytes = 4 * longint'(ITCM_WORDS);
  localparam longint DtcmBase = 'h10_0000;
  localparam longint DtcmBytes = 2 * longint'(DTCM_WORDS);
  localparam longint MmrBase = 'h20_0000;
  localparam longint MmrBytes = 'h800;
  localparam longint CoreRegBytes = 'h200;  // registers 0x8000 to 0x80FF
  localparam int unsigned StarveLimit = 8;
  localparam int unsigned ItcmCodeWidth = 39;
  localparam int unsigned DtcmCodeWidth = 22;
  localparam int unsigned DtcmAddrWidth = $clog2(DTCM_WORDS);
  localparam int unsigned BankWidth = $clog2(BANKS);
  localparam int unsigned RowWidth = DtcmAddrWidth - BankWidth;
  localparam int unsigned BankRows = DTCM_WORDS / BANKS;
  localparam longint Never = 64'h7FFF_FFFF_FFFF_FFFF;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;
  localparam logic [1:0] DecErr = 2'b11;

  localparam int Fixed = 0;
  localparam int Incr = 1;
  localparam int Wrap = 2;

  typedef enum int {
    RegionNone,
    RegionItcm,
    RegionDtcm,
    RegionMmr
  } region_e;

  typedef enum int {
    KindItcm,
    KindDtcm,
    KindMmr,
    KindShape,
    KindCore,
    KindOutside,
    KindUnmapped
  } kind_e;

  localparam hii_secded_pkg::rows_t ItcmRows = hii_secded_pkg::rows(32, 7);
  localparam hii_secded_pkg::rows_t DtcmRows = hii_secded_pkg::rows(16, 6);

  function automatic logic [ItcmCodeWidth-1:0] itcm_encode(logic [31:0] data);
    logic [6:0] check_bits;
    for (int row = 0; row < 7; row++) begin
      check_bits[row] = ^(data & ItcmRows[row][31:0]);
    end
    return {check_bits, data};
  endfunction

  function automatic logic [DtcmCodeWidth-1:0] dtcm_encode(logic [15:0] data);
    logic [5:0] check_bits;
    for (int row = 0; row < 6; row++) begin
      check_bits[row] = ^(data & DtcmRows[row][15:0]);
    end
    return {check_bits, data};
  endfunction

  function automatic int dtcm_bank(int word);
    return ((word >> (RowWidth + 1)) << 1) | (word & 1);
  endfunction

  function automatic int dtcm_row(int word);
    return (word >> 1) & ((1 << RowWidth) - 1);
  endfunction

  function automatic logic [31:0] mix(longint seed);
    logic [63:0] value;
    value = 64'(seed) * 64'h9E37_79B9_7F4A_7C15;
    return value[63:32] ^ value[31:0];
  endfunction

  // ---------------------------------------------------------------------------
  // DUT AND MEMORIES
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic [3:0] awid = '0;
  logic [31:0] awaddr = '0;
  logic [7:0] awlen = '0;
  logic [2:0] awsize = '0;
  logic [1:0] awburst = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic wlast = 1'b0;
  logic wvalid = 1'b0;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;
  logic [3:0] arid = '0;
  logic [31:0] araddr = '0;
  logic [7:0] arlen = '0;
  logic [2:0] arsize = '0;
  logic [1:0] arburst = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [3:0] rid;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready = 1'b0;

  tcm_req_t itcm_req;
  logic itcm_ready;
  tcm_rsp_t itcm_rsp;
  tcm_req_t dtcm_req;
  logic dtcm_ready;
  tcm_rsp_t dtcm_rsp;
  mmr_req_t mmr_req;
  logic mmr_gnt;
  mmr_rsp_t mmr_rsp;

  ifetch_req_t fetch_req = '0;
  logic fetch_gnt;
  ifetch_rsp_t fetch_rsp;
  err_event_t itcm_event;
  err_event_t dtcm_event;
  mmr_rsp_t dmem_mmr_rsp;
  logic itcm_scrub_en;
  dm_rdata_t dm_rdata_b, dm_rdata_c, dm_rdata_d;
  logic ac1_hold, w_hold;

  always #5 clk = ~clk;

  hii_sys_slave #(
      .ITCM_WORDS(ITCM_WORDS),
      .DTCM_WORDS(DTCM_WORDS)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axi_awid_i   (awid),
      .s_axi_awaddr_i (awaddr),
      .s_axi_awlen_i  (awlen),
      .s_axi_awsize_i (awsize),
      .s_axi_awburst_i(awburst),
      .s_axi_awcache_i(4'b0000),
      .s_axi_awprot_i (3'b000),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_wdata_i  (wdata),
      .s_axi_wstrb_i  (wstrb),
      .s_axi_wlast_i  (wlast),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wready_o (wready),
      .s_axi_bid_o    (bid),
      .s_axi_bresp_o  (bresp),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (bready),
      .s_axi_arid_i   (arid),
      .s_axi_araddr_i (araddr),
      .s_axi_arlen_i  (arlen),
      .s_axi_arsize_i (arsize),
      .s_axi_arburst_i(arburst),
      .s_axi_arcache_i(4'b0000),
      .s_axi_arprot_i (3'b000),
      .s_axi_arvalid_i(arvalid),
      .s_axi_arready_o(arready),
      .s_axi_rid_o    (rid),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp),
      .s_axi_rlast_o  (rlast),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (rready),
      .itcm_req_o     (itcm_req),
      .itcm_ready_i   (itcm_ready),
      .itcm_rsp_i     (itcm_rsp),
      .dtcm_req_o     (dtcm_req),
      .dtcm_ready_i   (dtcm_ready),
      .dtcm_rsp_i     (dtcm_rsp),
      .mmr_req_o      (mmr_req),
      .mmr_gnt_i      (mmr_gnt),
      .mmr_rsp_i      (mmr_rsp)
  );

  hii_itcm #(
      .ITCM_WORDS(ITCM_WORDS)
  ) u_itcm (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ram_rst_ni (rst_n),
      .fetch_req_i(fetch_req),
      .fetch_gnt_o(fetch_gnt),
      .fetch_rsp_o(fetch_rsp),
      .ext_req_i  (itcm_req),
      .ext_keep_i (1'b0),
      .ext_ready_o(itcm_ready),
      .ext_rsp_o  (itcm_rsp),
      .scrub_en_i (1'b0),
      .fault_req_i('0),
      .fault_ack_o(),
      .err_event_o(itcm_event)
  );

  hii_pkg::err_event_t unused_scrub_cfg_event;

  hii_dmem #(
      .DTCM_WORDS(DTCM_WORDS),
      .BANKS     (BANKS)
  ) u_dmem (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ram_rst_ni     (rst_n),
      .rd_b_i         ('0),
      .rd_c_i         ('0),
      .rd_d_i         ('0),
      .ac1_valid_i    (1'b0),
      .ac1_advance_i  (1'b0),
      .ac1_hold_o     (ac1_hold),
      .ac2_advance_i  (1'b0),
      .r_advance_i    (1'b0),
      .flush_i        (1'b0),
      .rdata_b_o      (dm_rdata_b),
      .rdata_c_o      (dm_rdata_c),
      .rdata_d_o      (dm_rdata_d),
      .wr_e_i         ('0),
      .wr_f_i         ('0),
      .w_hold_o       (w_hold),
      .w_force_o      (),
      .ext_req_i      (dtcm_req),
      .ext_keep_i     (1'b0),
      .ext_ready_o    (dtcm_ready),
      .ext_rsp_o      (dtcm_rsp),
      .mmr_req_i      ('0),
      .mmr_rsp_o      (dmem_mmr_rsp),
      .itcm_scrub_en_o(itcm_scrub_en),
      .err_event_o    (dtcm_event),
      .cfg_event_o    (unused_scrub_cfg_event)
  );

  tb_slave_regs u_regs (
      .clk_i(clk),
      .req_i(mmr_req),
      .gnt_o(mmr_gnt),
      .rsp_o(mmr_rsp)
  );

  // ---------------------------------------------------------------------------
  // RESULTS
  // ---------------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned failed = 0;
  string phase = "";
  longint cycle = 0;

  task automatic check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) begin
        $display("FAIL [%s] cycle %0d: %s", phase, cycle, message);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // BACKDOOR
  // ---------------------------------------------------------------------------
  // DTCM banks sit in generate blocks, so one trigger lets every block serve the listed
  // requests for its own bank, fill its bank or copy it into the image.
  typedef enum int {
    BdList,
    BdFill,
    BdSnapshot
  } bd_mode_e;

  typedef struct {
    bit                       flip;
    bit                       poke;
    int                       word;
    int                       bit_index;
    logic [DtcmCodeWidth-1:0] code;
  } bd_req_t;

  bd_mode_e bd_mode;
  bd_req_t bd_reqs[$];
  int bd_served;
  logic [DtcmCodeWidth-1:0] image[DTCM_WORDS];
  event bd_go;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_backdoor
    always begin
      @(bd_go);
      for (int row = 0; row < BankRows; row++) begin
        int word;
        word = ((bank >> 1) << (RowWidth + 1)) | (row << 1) | (bank & 1);
        if (bd_mode == BdFill) begin
          u_dmem.gen_bank[bank].u_sram.poke(row[RowWidth-1:0], dtcm_encode(dtcm_init(word)));
        end else if (bd_mode == BdSnapshot) begin
          image[word] = u_dmem.gen_bank[bank].u_sram.peek(row[RowWidth-1:0]);
        end
      end
      if (bd_mode == BdList) begin
        foreach (bd_reqs[index]) begin
          if (dtcm_bank(bd_reqs[index].word) == bank) begin
            logic [RowWidth-1:0] row;
            row = RowWidth'(dtcm_row(bd_reqs[index].word));
            if (bd_reqs[index].flip) begin
              u_dmem.gen_bank[bank].u_sram.flip_bit(row, bd_reqs[index].bit_index);
            end else if (bd_reqs[index].poke) begin
              u_dmem.gen_bank[bank].u_sram.poke(row, bd_reqs[index].code);
            end
          end
        end
      end
      bd_served++;
    end
  end

  task automatic backdoor(bd_mode_e mode);
    bd_served = 0;
    bd_mode = mode;
    ->bd_go;
    wait (bd_served == BANKS);
    bd_reqs.delete();
  endtask

  function automatic void dtcm_flip(int word, int bit_index);
    bd_reqs.push_back('{flip: 1, poke: 0, word: word, bit_index: bit_index, code: '0});
  endfunction

  function automatic void dtcm_poke(int word, logic [DtcmCodeWidth-1:0] code);
    bd_reqs.push_back('{flip: 0, poke: 1, word: word, bit_index: 0, code: code});
  endfunction

  function automatic logic [31:0] itcm_init(int word);
    return mix(longint'(word) + 64'h1_0000_0000);
  endfunction

  function automatic logic [15:0] dtcm_init(int word);
    return 16'(mix(longint'(word) + 64'h2_0000_0000));
  endfunction

  task automatic preload();
    for (int word = 0; word < ITCM_WORDS; word++) begin
      u_itcm.u_sram.poke(word[$clog2(ITCM_WORDS)-1:0], itcm_encode(itcm_init(word)));
    end
    backdoor(BdFill);
  endtask

  // ---------------------------------------------------------------------------
  // VALUE HISTORY
  // ---------------------------------------------------------------------------
  // Every ITCM word, DTCM word pair and register keeps the values it takes, in write
  // order. A value can be seen from the handshake of its W beat, and it is certainly
  // replaced once the B response of the next value's burst has been given.
  typedef struct {
    logic [31:0] value;
    logic [1:0]  poison;  // uncorrectable 16-bit half (DTCM) or word (ITCM, bit 0)
    longint      appear;
    longint      landed;
    int          serial;  // write burst
  } entry_t;

  class history_c;
    entry_t q[$];
  endclass

  history_c words[longint];
  longint oldest_read = 0;  // address handshake of the oldest read still open

  localparam longint SpaceItcm = 64'h1_0000_0000;
  localparam longint SpaceDtcm = 64'h2_0000_0000;
  localparam longint SpaceReg = 64'h3_0000_0000;

  function automatic logic [31:0] init_value(longint key);
    if (key >= SpaceReg) begin
      return 32'(u_regs.init_value(int'(key - SpaceReg)));
    end
    if (key >= SpaceDtcm) begin
      return {dtcm_init(2 * int'(key - SpaceDtcm) + 1), dtcm_init(2 * int'(key - SpaceDtcm))};
    end
    return itcm_init(int'(key - SpaceItcm));
  endfunction

  function automatic history_c history(longint key);
    history_c hist;
    if (!words.exists(key)) begin
      hist = new;
      hist.q.push_back('{value: init_value(key), poison: 2'b00, appear: -1, landed: -1, serial: -1
                       });
      words[key] = hist;
    end
    hist = words[key];
    while (hist.q.size() > 1 && hist.q[1].landed != Never && hist.q[1].landed < oldest_read) begin
      void'(hist.q.pop_front());
    end
    return hist;
  endfunction

  function automatic entry_t latest(longint key);
    history_c hist;
    hist = history(key);
    return hist.q[hist.q.size()-1];
  endfunction

  function automatic void add_value(longint key, logic [31:0] value, logic [1:0] poison,
                                    int serial);
    history_c hist;
    hist = history(key);
    hist.q.push_back('{value: value, poison: poison, appear: cycle, landed: Never, serial: serial});
  endfunction

  // A value put in through the backdoor while the slave is idle
  function automatic void set_value(longint key, logic [31:0] value, logic [1:0] poison);
    history_c hist;
    hist = history(key);
    hist.q.push_back('{value: value, poison: poison, appear: cycle, landed: cycle, serial: -1});
  endfunction

  function automatic void land(longint key, int serial);
    history_c hist;
    hist = history(key);
    foreach (hist.q[index]) begin
      if (hist.q[index].serial == serial && hist.q[index].landed == Never) begin
        hist.q[index].landed = cycle;
      end
    end
  endfunction

  // Values that the key may hold at some time between the read's address handshake and now
  typedef entry_t entries_t[$];

  int unsigned overlap_reads = 0;

  function automatic entries_t candidates(longint key, longint start);
    history_c hist;
    entries_t found;
    hist = history(key);
    for (int index = 0; index < hist.q.size(); index++) begin
      longint gone;
      gone = index + 1 < hist.q.size() ? hist.q[index+1].landed : Never;
      if (hist.q[index].appear <= cycle && gone >= start) begin
        found.push_back(hist.q[index]);
      end
    end
    if (found.size() > 1) begin
      overlap_reads++;
    end
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // TRANSACTIONS AND THE SPECIFICATION'S BURST RULES
  // ---------------------------------------------------------------------------
  class txn_c;
    int          serial;
    bit          write;
    logic [3:0]  id;
    logic [31:0] addr;
    int          len;  // AxLEN
    int          size;
    int          burst;
    logic [31:0] data[$];
    logic [3:0]  strb[$];
    longint      at;  // address handshake
    int          beats_done;
    logic [1:0]  bresp_expected;
    longint      touched[$];
    longint      first_beat;
    longint      last_beat;
    bit          measure;
  endclass

  int serial_next = 0;

  function automatic region_e region_of(longint addr);
    if (addr >= 0 && addr < ItcmBytes) return RegionItcm;
    if (addr >= DtcmBase && addr < DtcmBase + DtcmBytes) return RegionDtcm;
    if (addr >= MmrBase && addr < MmrBase + MmrBytes) return RegionMmr;
    return RegionNone;
  endfunction

  function automatic bit bad_shape(txn_c txn);
    int bytes;
    if (txn.size > 2 || txn.burst == 3) return 1;
    bytes = 1 << txn.size;
    if (txn.burst == Wrap) begin
      if (!(txn.len == 1 || txn.len == 3 || txn.len == 7 || txn.len == 15)) return 1;
      if (txn.addr % bytes != 0) return 1;
    end
    return 0;
  endfunction

  function automatic longint beat_addr(txn_c txn, int beat);
    longint bytes;
    longint start;
    longint aligned;
    longint total;
    longint base;
    bytes = 1 << txn.size;
    start = longint'(txn.addr);
    aligned = start - start % bytes;
    case (txn.burst)
      Fixed: return start;
      Wrap: begin
        total = bytes * (txn.len + 1);
        base  = start - start % total;
        return base + (start - base + beat * bytes) % total;
      end
      default: return beat == 0 ? start : aligned + beat * bytes;
    endcase
  endfunction

  function automatic kind_e beat_kind(txn_c txn, int beat);
    region_e first;
    longint addr;
    first = region_of(longint'(txn.addr));
    if (first == RegionNone) return KindUnmapped;
    if (bad_shape(txn)) return KindShape;
    addr = beat_addr(txn, beat);
    if (region_of(addr) != first) return KindOutside;
    if (first == RegionMmr && addr - MmrBase < CoreRegBytes) return KindCore;
    if (first == RegionItcm) return KindItcm;
    if (first == RegionDtcm) return KindDtcm;
    return KindMmr;
  endfunction

  function automatic logic [1:0] kind_resp(kind_e kind);
    if (kind == KindUnmapped || kind == KindOutside) return DecErr;
    if (kind == KindShape || kind == KindCore) return SlvErr;
    return Okay;
  endfunction

  // Byte lanes of a beat
  function automatic logic [3:0] lanes(txn_c txn, int beat);
    longint addr;
    int bytes;
    int low;
    int high;
    logic [3:0] mask;
    addr = beat_addr(txn, beat);
    bytes = 1 << (txn.size > 2 ? 2 : txn.size);
    low = int'(addr % 4);
    high = int'((addr - addr % bytes) % 4) + bytes - 1;
    mask = '0;
    for (int lane = low; lane <= high; lane++) begin
      mask[lane] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic [31:0] byte_mask(logic [3:0] lane_mask);
    logic [31:0] mask;
    for (int lane = 0; lane < 4; lane++) begin
      mask[8*lane+:8] = {8{lane_mask[lane]}};
    end
    return mask;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] value, logic [3:0] strb);
    logic [31:0] mask;
    mask = byte_mask(strb);
    return (old & ~mask) | (value & mask);
  endfunction

  function automatic logic [1:0] worse(logic [1:0] resp_a, logic [1:0] resp_b);
    return resp_a > resp_b ? resp_a : resp_b;
  endfunction

  function automatic int reg_of(longint addr, int half);
    return 'h8000 + int'(((addr - MmrBase) >> 2) << 1) + half;
  endfunction

  // ---------------------------------------------------------------------------
  // COVERAGE
  // ---------------------------------------------------------------------------
  typedef enum int {
    CovReadItcm,
    CovReadDtcm,
    CovReadMmr,
    CovWriteItcm,
    CovWriteDtcm,
    CovWriteMmr,
    CovFixed,
    CovIncr,
    CovWrap,
    CovLong,
    CovNarrow,
    CovUnaligned,
    CovPartialItcm,
    CovHalfDtcm,
    CovUnmapped,
    CovOutside,
    CovShape,
    CovCore,
    CovSplitDtcm,
    CovSplitMmr,
    CovPoisonRead,
    CovPoisonMerge,
    CovCorrected,
    CovRBackpressure,
    CovBBackpressure,
    CovGrantWithheld,
    CovItcmWait,
    CovItcmForced,
    CovOverlap,
    CovResetMidBurst,
    CovFirstCycle,
    CovCount
  } cov_e;

  int unsigned cov[CovCount];

  // ---------------------------------------------------------------------------
  // MASTER STATE
  // ---------------------------------------------------------------------------
  txn_c ar_todo[$];
  txn_c aw_todo[$];
  txn_c w_todo[$];
  txn_c ar_cur;
  txn_c aw_cur;
  txn_c rd_open[$];
  txn_c wr_open[$];
  int w_beat = 0;

  int p_addr = 60;
  int p_wvalid = 70;
  int p_rready = 70;
  int p_bready = 70;
  int p_fetch = 0;

  // register accesses the slave must make, in order per direction
  int reg_reads_expected[$];
  int reg_writes_expected[$];
  logic [15:0] reg_wdata_expected[$];

  // ITCM accesses in flight, to spot the merges that block the port
  bit itcm_flight[$];
  int itcm_merges = 0;
  int itcm_wait = 0;
  int dtcm_wait = 0;
  int max_itcm_wait = 0;

  // events of the memories
  int events_corrected = 0;
  int events_dma = 0;
  bit event_words[longint];

  // ---------------------------------------------------------------------------
  // WRITE BEAT EFFECT
  // ---------------------------------------------------------------------------
  task automatic apply_write_beat(txn_c txn, int beat);
    kind_e kind;
    longint addr;
    logic [31:0] value;
    logic [3:0] strb;
    logic [1:0] resp;
    entry_t last;
    longint key;
    logic [1:0] full;
    logic [1:0] any;

    kind = beat_kind(txn, beat);
    addr = beat_addr(txn, beat);
    value = txn.data[beat];
    strb = txn.strb[beat];
    resp = kind_resp(kind);
    full = {&strb[3:2], &strb[1:0]};
    any = {|strb[3:2], |strb[1:0]};

    case (kind)
      KindItcm: begin
        key  = SpaceItcm + (addr >> 2);
        last = latest(key);
        if (strb == 4'hF) begin
          add_value(key, value, 2'b00, txn.serial);
          txn.touched.push_back(key);
        end else if (strb != 4'h0) begin
          cov[CovPartialItcm]++;
          if (last.poison[0]) begin
            cov[CovPoisonMerge]++;
            resp = SlvErr;
          end else begin
            add_value(key, merge(last.value, value, strb), 2'b00, txn.serial);
            txn.touched.push_back(key);
          end
        end
      end
      KindDtcm: begin
        key = SpaceDtcm + ((addr - DtcmBase) >> 2);
        if ((any & ~full) != 2'b00) begin
          cov[CovSplitDtcm]++;
          resp = SlvErr;
        end else if (full != 2'b00) begin
          last = latest(key);
          if (full != 2'b11) begin
            cov[CovHalfDtcm]++;
          end
          add_value(key, merge(last.value, value, {{2{full[1]}}, {2{full[0]}}}), last.poison & ~full,
                    txn.serial);
          txn.touched.push_back(key);
        end
      end
      KindMmr: begin
        if ((any & ~full) != 2'b00) begin
          cov[CovSplitMmr]++;
          resp = SlvErr;
        end else begin
          for (int half = 0; half < 2; half++) begin
            if (full[half]) begin
              key = SpaceReg + reg_of(addr, half);
              add_value(key, 32'(value[16*half+:16]), 2'b00, txn.serial);
              txn.touched.push_back(key);
              reg_writes_expected.push_back(reg_of(addr, half));
              reg_wdata_expected.push_back(value[16*half+:16]);
            end
          end
        end
      end
      default: ;
    endcase

    txn.bresp_expected = beat == 0 ? resp : worse(txn.bresp_expected, resp);
  endtask

  // ---------------------------------------------------------------------------
  // READ BEAT CHECK
  // ---------------------------------------------------------------------------
  task automatic check_read_beat(txn_c txn, int beat, logic [31:0] data, logic [1:0] resp,
                                 logic last_flag, logic [3:0] id);
    kind_e kind;
    longint addr;
    logic [31:0] mask;
    entries_t found;
    bit ok;
    string where;

    kind = beat_kind(txn, beat);
    addr = beat_addr(txn, beat);
    mask = byte_mask(lanes(txn, beat));
    where = $sformatf("read %0d beat %0d of %0d at %h (%s)", txn.serial, beat, txn.len + 1, addr,
                      kind.name());

    check(id == txn.id, $sformatf("%s: RID %h, expected %h", where, id, txn.id));
    check(last_flag == (beat == txn.len), $sformatf("%s: RLAST %b", where, last_flag));

    case (kind)
      KindItcm, KindDtcm: begin
        longint key;
        key = kind == KindItcm ? SpaceItcm + (addr >> 2) : SpaceDtcm + ((addr - DtcmBase) >> 2);
        found = candidates(key, txn.at);
        ok = 0;
        foreach (found[index]) begin
          if (found[index].poison != 2'b00) begin
            ok |= resp == SlvErr;
          end else begin
            ok |= resp == Okay && ((found[index].value ^ data) & mask) == 0;
          end
        end
        if (resp == SlvErr) begin
          cov[CovPoisonRead]++;
        end
        if (found.size() > 1) begin
          cov[CovOverlap]++;
        end
        if (!ok) begin
          check(0, $sformatf("%s: data %h resp %b, candidates %p", where, data, resp, found));
        end else begin
          check(1, "");
        end
      end
      KindMmr: begin
        check(resp == Okay, $sformatf("%s: RRESP %b", where, resp));
        for (int half = 0; half < 2; half++) begin
          if (mask[16*half+:16] != '0) begin
            found = candidates(SpaceReg + reg_of(addr, half), txn.at);
            ok = 0;
            foreach (found[index]) begin
              ok |= ((found[index].value[15:0] ^ data[16*half+:16]) & mask[16*half+:16]) == 0;
            end
            check(ok, $sformatf("%s: register %h reads %h", where, reg_of(addr, half),
                                data[16*half+:16]));
          end
        end
      end
      KindCore: begin
        check(resp == SlvErr && (data & mask) == 0, $sformatf(
              "%s: core register answers %b data %h", where, resp, data));
      end
      default: begin
        check(resp == kind_resp(kind), $sformatf("%s: RRESP %b, expected %b", where, resp,
                                                 kind_resp(kind)));
      end
    endcase
  endtask

  // Register reads the slave must make for a burst, in order
  task automatic expect_reg_reads(txn_c txn);
    for (int beat = 0; beat <= txn.len; beat++) begin
      if (beat_kind(txn, beat) == KindMmr) begin
        logic [3:0] mask;
        mask = lanes(txn, beat);
        for (int half = 0; half < 2; half++) begin
          if (mask[2*half+:2] != 2'b00) begin
            reg_reads_expected.push_back(reg_of(beat_addr(txn, beat), half));
          end
        end
      end
    end
  endtask

  task automatic count_burst(txn_c txn);
    region_e region;
    region = region_of(longint'(txn.addr));
    case (txn.burst)
      Fixed: cov[CovFixed]++;
      Incr: cov[CovIncr]++;
      Wrap: if (!bad_shape(txn)) cov[CovWrap]++;
      default: ;
    endcase
    if (txn.len >= 64) cov[CovLong]++;
    if (txn.size < 2) cov[CovNarrow]++;
    if (txn.size <= 2 && txn.addr % (1 << txn.size) != 0) cov[CovUnaligned]++;
    if (region == RegionNone) cov[CovUnmapped]++;
    else if (bad_shape(txn)) cov[CovShape]++;
    for (int beat = 0; beat <= txn.len; beat++) begin
      kind_e kind;
      kind = beat_kind(txn, beat);
      if (kind == KindOutside) cov[CovOutside]++;
      if (kind == KindCore) cov[CovCore]++;
      if (kind == KindItcm) cov[txn.write ? CovWriteItcm : CovReadItcm]++;
      if (kind == KindDtcm) cov[txn.write ? CovWriteDtcm : CovReadDtcm]++;
      if (kind == KindMmr) cov[txn.write ? CovWriteMmr : CovReadMmr]++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // MONITOR
  // ---------------------------------------------------------------------------
  task automatic check_reset_outputs();
    check(!awready && !wready && !arready && !bvalid && !rvalid && !itcm_req.valid &&
              !dtcm_req.valid && !mmr_req.valid, $sformatf(
          "in reset: awready %b wready %b arready %b bvalid %b rvalid %b requests %b%b%b",
          awready, wready, arready, bvalid, rvalid, itcm_req.valid, dtcm_req.valid, mmr_req.valid));
  endtask

  task automatic monitor();
    // address handshakes
    if (arvalid && arready) begin
      ar_cur.at = cycle;
      rd_open.push_back(ar_cur);
      expect_reg_reads(ar_cur);
      count_burst(ar_cur);
      ar_cur = null;
    end
    if (awvalid && awready) begin
      aw_cur.at = cycle;
      count_burst(aw_cur);
      aw_cur = null;
    end
    if (wvalid && wready) begin
      txn_c txn;
      txn = w_todo[0];
      check(wlast == (w_beat == txn.len), "WLAST driven wrongly");
      if (w_beat == 0) txn.first_beat = cycle;
      txn.last_beat = cycle;
      apply_write_beat(txn, w_beat);
      w_beat++;
      if (w_beat > txn.len) begin
        wr_open.push_back(w_todo.pop_front());
        w_beat = 0;
      end
    end

    // responses
    if (rvalid && rready) begin
      if (rd_open.size() == 0) begin
        check(0, $sformatf("R beat id %h with no read open", rid));
      end else begin
        txn_c txn;
        txn = rd_open[0];
        if (txn.beats_done == 0) txn.first_beat = cycle;
        txn.last_beat = cycle;
        check_read_beat(txn, txn.beats_done, rdata, rresp, rlast, rid);
        txn.beats_done++;
        if (txn.beats_done > txn.len) begin
          void'(rd_open.pop_front());
          if (txn.measure) begin
            $display("read of %0d beats at %h: first R beat %0d cycles after AR, last %0d after first",
                     txn.len + 1, txn.addr, txn.first_beat - txn.at, txn.last_beat - txn.first_beat);
            check(txn.last_beat - txn.first_beat == txn.len, $sformatf(
                  "read burst of %0d beats at %h took %0d cycles from first to last beat",
                  txn.len + 1, txn.addr, txn.last_beat - txn.first_beat + 1));
          end
        end
      end
    end
    if (rvalid && !rready) cov[CovRBackpressure]++;

    if (bvalid && bready) begin
      if (wr_open.size() == 0) begin
        check(0, $sformatf("B response id %h with no write finished", bid));
      end else begin
        txn_c txn;
        txn = wr_open.pop_front();
        check(bid == txn.id && bresp == txn.bresp_expected, $sformatf(
              "write %0d at %h len %0d size %0d burst %0d: B id %h resp %b, expected %h %b",
              txn.serial, txn.addr, txn.len, txn.size, txn.burst, bid, bresp, txn.id,
              txn.bresp_expected));
        foreach (txn.touched[index]) begin
          land(txn.touched[index], txn.serial);
        end
        if (txn.measure) begin
          $display("write of %0d beats at %h: last W beat %0d after first, B %0d after last W",
                   txn.len + 1, txn.addr, txn.last_beat - txn.first_beat, cycle - txn.last_beat);
          check(txn.last_beat - txn.first_beat == txn.len, $sformatf(
                "write burst of %0d beats at %h took %0d cycles from first to last W beat",
                txn.len + 1, txn.addr, txn.last_beat - txn.first_beat + 1));
        end
      end
    end
    if (bvalid && !bready) cov[CovBBackpressure]++;

    oldest_read = rd_open.size() > 0 ? rd_open[0].at : cycle;
    if (ar_cur != null && arvalid) begin
      oldest_read = cycle < oldest_read ? cycle : oldest_read;
    end

    // register bus
    if (mmr_req.valid && !mmr_gnt) cov[CovGrantWithheld]++;
    if (mmr_req.valid && mmr_gnt) begin
      if (mmr_req.write) begin
        if (reg_writes_expected.size() == 0) begin
          check(0, $sformatf("register write %h = %h not expected", mmr_req.addr, mmr_req.wdata));
        end else begin
          int reg_addr;
          logic [15:0] reg_data;
          reg_addr = reg_writes_expected.pop_front();
          reg_data = reg_wdata_expected.pop_front();
          check(int'(mmr_req.addr) == reg_addr && mmr_req.wdata == reg_data, $sformatf(
                "register write %h = %h, expected %h = %h", mmr_req.addr, mmr_req.wdata,
                reg_addr, reg_data));
        end
      end else begin
        if (reg_reads_expected.size() == 0) begin
          check(0, $sformatf("register read %h not expected", mmr_req.addr));
        end else begin
          int reg_addr;
          reg_addr = reg_reads_expected.pop_front();
          check(int'(mmr_req.addr) == reg_addr, $sformatf("register read %h, expected %h",
                                                          mmr_req.addr, reg_addr));
        end
      end
      check(!mmr_req.user, "register access in user mode");
    end

    // starvation bound on the TCM ports, not counting a merge in the ITCM
    if (itcm_req.valid && itcm_ready) begin
      itcm_flight.push_back(itcm_req.write && itcm_req.strb != 4'hF && itcm_req.strb != 4'h0);
      if (itcm_flight[$]) itcm_merges++;
    end
    if (itcm_rsp.valid) begin
      if (itcm_flight.size() == 0) begin
        check(0, "ITCM response with no access in flight");
      end else if (itcm_flight.pop_front()) begin
        itcm_merges--;
      end
    end
    if (itcm_req.valid && !itcm_ready && itcm_merges == 0) begin
      itcm_wait++;
      cov[CovItcmWait]++;
      if (itcm_wait == StarveLimit) cov[CovItcmForced]++;
      check(itcm_wait <= StarveLimit, $sformatf("ITCM request waits %0d cycles", itcm_wait));
    end else begin
      itcm_wait = 0;
    end
    max_itcm_wait = itcm_wait > max_itcm_wait ? itcm_wait : max_itcm_wait;
    if (dtcm_req.valid && !dtcm_ready) begin
      dtcm_wait++;
      check(dtcm_wait <= StarveLimit, $sformatf("DTCM request waits %0d cycles", dtcm_wait));
    end else begin
      dtcm_wait = 0;
    end

    // memory events
    if (itcm_event.valid) note_event(itcm_event, SpaceItcm + longint'(itcm_event.addr));
    if (dtcm_event.valid) note_event(dtcm_event, SpaceDtcm + longint'(dtcm_event.addr >> 1));
  endtask

  task automatic note_event(err_event_t event_in, longint key);
    check(event_words.exists(key), $sformatf("%s event at %h on a word never upset",
                                             event_in.array.name(), event_in.addr));
    if (event_in.kind == ErrCorrected) begin
      events_corrected++;
      cov[CovCorrected]++;
    end else begin
      check(event_in.kind == ErrDma, $sformatf("uncorrectable DMA read reported as kind %s",
                                               event_in.kind.name()));
      events_dma++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // DRIVER
  // ---------------------------------------------------------------------------
  task automatic drive();
    txn_c txn;

    if (ar_cur == null) begin
      arvalid <= 1'b0;
      if (ar_todo.size() > 0 && $urandom_range(99) < p_addr) begin
        ar_cur = ar_todo.pop_front();
        arvalid <= 1'b1;
        arid <= ar_cur.id;
        araddr <= ar_cur.addr;
        arlen <= 8'(ar_cur.len);
        arsize <= 3'(ar_cur.size);
        arburst <= 2'(ar_cur.burst);
      end
    end

    if (aw_cur == null) begin
      awvalid <= 1'b0;
      if (aw_todo.size() > 0 && $urandom_range(99) < p_addr) begin
        aw_cur = aw_todo.pop_front();
        awvalid <= 1'b1;
        awid <= aw_cur.id;
        awaddr <= aw_cur.addr;
        awlen <= 8'(aw_cur.len);
        awsize <= 3'(aw_cur.size);
        awburst <= 2'(aw_cur.burst);
      end
    end

    // W beats keep AW order and may lead their address
    if (!wvalid || wready) begin
      wvalid <= 1'b0;
      if (w_todo.size() > 0 && $urandom_range(99) < p_wvalid) begin
        txn = w_todo[0];
        wvalid <= 1'b1;
        wdata <= txn.data[w_beat];
        wstrb <= txn.strb[w_beat];
        wlast <= w_beat == txn.len;
      end
    end

    rready <= $urandom_range(99) < p_rready;
    bready <= $urandom_range(99) < p_bready;

    fetch_req <= '0;
    if ($urandom_range(99) < p_fetch) begin
      fetch_req.valid <= 1'b1;
      fetch_req.addr  <= pc_t'($urandom_range(ITCM_WORDS - 1) * 4);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      check_reset_outputs();
    end else begin
      monitor();
      drive();
    end
  end

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  typedef enum int {
    AimItcm,
    AimDtcm,
    AimMmr,
    AimCore,
    AimUnmapped,
    AimEdge,
    AimHot
  } aim_e;

  int hot_itcm = 0;  // byte address of a small window that reads and writes share
  int hot_dtcm = 0;
  int hot_mmr = 0;
  int w_aim[7] = '{30, 30, 12, 3, 4, 8, 13};
  bit wide_only = 0;

  function automatic int pick(int weights[7]);
    int total;
    int roll;
    total = 0;
    foreach (weights[index]) total += weights[index];
    roll = $urandom_range(total - 1);
    foreach (weights[index]) begin
      if (roll < weights[index]) return index;
      roll -= weights[index];
    end
    return 0;
  endfunction

  function automatic void new_hot();
    hot_itcm = $urandom_range(ITCM_WORDS / 16 - 1) * 64;
    hot_dtcm = $urandom_range(DTCM_WORDS / 32 - 1) * 64;
    hot_mmr  = int'(CoreRegBytes) + $urandom_range(int'(MmrBytes - CoreRegBytes) / 64 - 1) * 64;
  endfunction

  function automatic void fill_data(txn_c txn);
    for (int beat = 0; beat <= txn.len; beat++) begin
      logic [3:0] mask;
      logic [3:0] strb;
      mask = lanes(txn, beat);
      strb = mask;
      if (!wide_only && $urandom_range(99) < 20) begin
        strb = mask & 4'($urandom_range(15));
      end
      txn.data.push_back($urandom());
      txn.strb.push_back(strb);
    end
  endfunction

  function automatic txn_c new_txn(bit write, logic [31:0] addr, int len, int size, int burst);
    txn_c txn;
    txn = new;
    txn.serial = serial_next++;
    txn.write = write;
    txn.id = 4'($urandom_range(15));
    txn.addr = addr;
    txn.len = len;
    txn.size = size;
    txn.burst = burst;
    txn.bresp_expected = Okay;
    if (write) fill_data(txn);
    return txn;
  endfunction

  function automatic txn_c random_txn(bit write);
    int aim;
    int size;
    int burst;
    int len;
    int bytes;
    longint addr;
    longint span;

    // shape
    size = pick('{10, 15, 72, 3, 0, 0, 0});
    size = wide_only ? 2 : size;
    burst = pick('{15, 60, 22, 3, 0, 0, 0});
    len = $urandom_range(15);
    if ($urandom_range(99) < 10) len = $urandom_range(63);
    if ($urandom_range(99) < 3) len = $urandom_range(255);
    if (burst == Wrap) begin
      len = (2 << $urandom_range(3)) - 1;
      if ($urandom_range(99) < 8) len = $urandom_range(20);
    end
    bytes = 1 << (size > 2 ? 2 : size);
    span = longint'(bytes) * (len + 1);

    // place
    aim = pick(w_aim);
    case (aim)
      AimItcm: addr = $urandom_range(ITCM_WORDS - 1) * 4;
      AimDtcm: addr = DtcmBase + $urandom_range(DTCM_WORDS / 2 - 1) * 4;
      AimMmr: addr = MmrBase + CoreRegBytes + $urandom_range(int'(MmrBytes - CoreRegBytes) / 4 - 1) * 4;
      AimCore: addr = MmrBase + $urandom_range(int'(CoreRegBytes) / 4 - 1) * 4;
      AimUnmapped: begin
        longint choices[5];
        choices = '{ItcmBytes, DtcmBase - 4, DtcmBase + DtcmBytes, MmrBase + MmrBytes,
                    longint'($urandom())};
        addr = choices[$urandom_range(4)];
        if (region_of(addr) != RegionNone) addr = 'h3000_0000;
      end
      AimEdge: begin
        longint ends[3];
        ends = '{ItcmBytes, DtcmBase + DtcmBytes, MmrBase + MmrBytes};
        addr = ends[$urandom_range(2)] - 4 * $urandom_range(4) - 4;
      end
      default: begin
        int which;
        which = $urandom_range(2);
        addr = which == 0 ? hot_itcm : which == 1 ? DtcmBase + hot_dtcm : MmrBase + hot_mmr;
        addr += 4 * $urandom_range(7);
      end
    endcase
    // keep bursts that start inside a target from running into the next 4 KB page,
    // except at the edges of a target
    if (aim != AimEdge && burst == Incr && (addr % 4096) + span > 4096) begin
      len = int'((4096 - addr % 4096) / bytes) - 1;
      len = len < 0 ? 0 : len;
    end
    if (burst == Wrap && $urandom_range(99) >= 8) begin
      addr -= addr % bytes;
    end else if (size <= 2 && $urandom_range(99) < 12) begin
      addr += $urandom_range(3);
    end else begin
      addr -= addr % bytes;
    end
    return new_txn(write, 32'(addr), len, size, burst);
  endfunction

  task automatic queue_txn(txn_c txn);
    if (txn.write) begin
      aw_todo.push_back(txn);
      w_todo.push_back(txn);
    end else begin
      ar_todo.push_back(txn);
    end
  endtask

  function automatic bit idle();
    return ar_todo.size() == 0 && aw_todo.size() == 0 && w_todo.size() == 0 && ar_cur == null &&
        aw_cur == null && rd_open.size() == 0 && wr_open.size() == 0;
  endfunction

  task automatic drain(int limit);
    int waited;
    waited = 0;
    while (!idle() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(idle(), $sformatf("traffic still open after %0d cycles: %0d AR %0d AW %0d W %0d R %0d B",
                            limit, ar_todo.size(), aw_todo.size(), w_todo.size(), rd_open.size(),
                            wr_open.size()));
    repeat (4) @(posedge clk);
    check(reg_reads_expected.size() == 0 && reg_writes_expected.size() == 0, $sformatf(
          "%0d register reads and %0d writes never made", reg_reads_expected.size(),
          reg_writes_expected.size()));
  endtask

  task automatic random_traffic(int count);
    for (int index = 0; index < count; index++) begin
      if (index % 200 == 0) new_hot();
      queue_txn(random_txn($urandom_range(1)));
      while (ar_todo.size() + aw_todo.size() > 8) @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  // The slave restarts empty and the memories keep their contents. A word touched by a
  // write without a response holds one of the values in its history from the newest
  // answered one on.
  task automatic resync();
    longint keys[$];
    backdoor(BdSnapshot);
    foreach (words[key]) keys.push_back(key);
    foreach (keys[index]) begin
      longint key;
      history_c hist;
      logic [31:0] actual;
      bit clean;
      int first;
      bit found;
      key = keys[index];
      hist = words[key];
      clean = 1;
      if (key >= SpaceReg) begin
        actual = 32'(u_regs.peek(int'(key - SpaceReg)));
      end else if (key >= SpaceDtcm) begin
        logic [DtcmCodeWidth-1:0] code_low;
        logic [DtcmCodeWidth-1:0] code_high;
        code_low  = image[2*int'(key-SpaceDtcm)];
        code_high = image[2*int'(key-SpaceDtcm)+1];
        actual = {code_high[15:0], code_low[15:0]};
        clean = code_low == dtcm_encode(code_low[15:0]) && code_high == dtcm_encode(code_high[15:0]);
      end else begin
        logic [ItcmCodeWidth-1:0] code;
        code = u_itcm.u_sram.peek($clog2(ITCM_WORDS)'(key - SpaceItcm));
        actual = code[31:0];
        clean = code == itcm_encode(code[31:0]);
      end
      first = 0;
      foreach (hist.q[entry]) begin
        if (hist.q[entry].landed != Never) first = entry;
      end
      found = 0;
      for (int entry = first; entry < hist.q.size(); entry++) begin
        found |= hist.q[entry].value == actual;
      end
      check(found && clean, $sformatf("after reset key %h holds %h (clean %b), history %p", key,
                                      actual, clean, hist.q));
      hist.q.delete();
      hist.q.push_back('{value: actual, poison: 2'b00, appear: -1, landed: -1, serial: -1});
    end
  endtask

  task automatic reset_now(int cycles, bit first_cycle_transfer);
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    check_reset_outputs();
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    rready = 1'b0;
    bready = 1'b0;
    fetch_req = '0;
    if (rd_open.size() > 0 || wr_open.size() > 0 || ar_cur != null || aw_cur != null ||
        w_beat != 0) begin
      cov[CovResetMidBurst]++;
    end
    ar_todo.delete();
    aw_todo.delete();
    w_todo.delete();
    rd_open.delete();
    wr_open.delete();
    ar_cur = null;
    aw_cur = null;
    w_beat = 0;
    reg_reads_expected.delete();
    reg_writes_expected.delete();
    reg_wdata_expected.delete();
    itcm_flight.delete();
    itcm_merges = 0;
    itcm_wait = 0;
    dtcm_wait = 0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    resync();

    // transfers presented in the first cycle after the release
    if (first_cycle_transfer) begin
      txn_c rd_txn;
      txn_c wr_txn;
      rd_txn = random_txn(0);
      wr_txn = random_txn(1);
      ar_cur = rd_txn;
      arvalid = 1'b1;
      arid = rd_txn.id;
      araddr = rd_txn.addr;
      arlen = 8'(rd_txn.len);
      arsize = 3'(rd_txn.size);
      arburst = 2'(rd_txn.burst);
      aw_cur = wr_txn;
      w_todo.push_back(wr_txn);
      awvalid = 1'b1;
      awid = wr_txn.id;
      awaddr = wr_txn.addr;
      awlen = 8'(wr_txn.len);
      awsize = 3'(wr_txn.size);
      awburst = 2'(wr_txn.burst);
      wvalid = 1'b1;
      wdata = wr_txn.data[0];
      wstrb = wr_txn.strb[0];
      wlast = wr_txn.len == 0;
      cov[CovFirstCycle]++;
    end
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // UPSETS
  // ---------------------------------------------------------------------------
  // Single flips are corrected and leave the value. Double flips make the word
  // uncorrectable until a write replaces it.
  task automatic upset_itcm(int word, bit two);
    int first;
    entry_t last;
    longint key;
    key = SpaceItcm + word;
    last = latest(key);
    first = $urandom_range(ItcmCodeWidth - 1);
    u_itcm.u_sram.flip_bit($clog2(ITCM_WORDS)'(word), first);
    if (two) begin
      u_itcm.u_sram.flip_bit($clog2(ITCM_WORDS)'(word),
                             (first + 1 + $urandom_range(ItcmCodeWidth - 2)) % ItcmCodeWidth);
      set_value(key, last.value, 2'b01);
    end
    event_words[key] = 1;
  endtask

  task automatic upset_dtcm(int word, bit two);
    int first;
    entry_t last;
    longint key;
    key = SpaceDtcm + word / 2;
    last = latest(key);
    first = $urandom_range(DtcmCodeWidth - 1);
    dtcm_flip(word, first);
    if (two) begin
      dtcm_flip(word, (first + 1 + $urandom_range(DtcmCodeWidth - 2)) % DtcmCodeWidth);
      set_value(key, last.value, last.poison | (2'b01 << (word % 2)));
    end
    backdoor(BdList);
    event_words[key] = 1;
  endtask

  // Upset words are written back whole through the backdoor before the next phase
  task automatic repair_upsets();
    foreach (event_words[key]) begin
      entry_t last;
      last = latest(key);
      if (key >= SpaceDtcm) begin
        dtcm_poke(2 * int'(key - SpaceDtcm), dtcm_encode(last.value[15:0]));
        dtcm_poke(2 * int'(key - SpaceDtcm) + 1, dtcm_encode(last.value[31:16]));
      end else begin
        u_itcm.u_sram.poke($clog2(ITCM_WORDS)'(key - SpaceItcm), itcm_encode(last.value));
      end
      set_value(key, last.value, 2'b00);
    end
    backdoor(BdList);
  endtask

  task automatic upset_phase(int rounds);
    for (int round = 0; round < rounds; round++) begin
      int itcm_word;
      int dtcm_word;
      int itcm_bad;
      txn_c narrow;
      new_hot();
      drain(20000);
      // two different words of each memory, one certainly uncorrectable
      itcm_word = $urandom_range(15);
      dtcm_word = $urandom_range(31);
      @(negedge clk);
      upset_itcm(hot_itcm / 4 + itcm_word, $urandom_range(1));
      itcm_bad = hot_itcm / 4 + (itcm_word + 1 + $urandom_range(14)) % 16;
      upset_itcm(itcm_bad, 1);
      upset_dtcm(hot_dtcm / 2 + dtcm_word, $urandom_range(1));
      upset_dtcm(hot_dtcm / 2 + (dtcm_word + 1 + $urandom_range(30)) % 32, 1);
      // a partial write to the uncorrectable ITCM word, then reads and writes around it
      narrow = new_txn(1, 32'(itcm_bad * 4 + $urandom_range(3)), 0, 0, Incr);
      narrow.strb[0] = lanes(narrow, 0);
      queue_txn(narrow);
      for (int index = 0; index < 24; index++) begin
        int which;
        txn_c txn;
        bit write;
        which = $urandom_range(1);
        write = $urandom_range(99) < 35;
        txn = new_txn(write, which == 0 ? 32'(hot_itcm + 4 * $urandom_range(15)) :
                      32'(DtcmBase + hot_dtcm + 4 * $urandom_range(15)), $urandom_range(3),
                      $urandom_range(99) < 70 ? 2 : $urandom_range(1), Incr);
        queue_txn(txn);
      end
      drain(20000);
      @(negedge clk);
      repair_upsets();
    end
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED CASES
  // ---------------------------------------------------------------------------
  task automatic directed();
    txn_c txn;
    logic [31:0] itcm_last;
    logic [31:0] dtcm_last;
    itcm_last = 32'(ItcmBytes - 4);
    dtcm_last = 32'(DtcmBase + DtcmBytes - 4);

    // one beat to each target and back
    queue_txn(new_txn(1, 32'h0, 0, 2, Incr));
    queue_txn(new_txn(1, itcm_last, 0, 2, Incr));
    queue_txn(new_txn(1, 32'(DtcmBase), 0, 2, Incr));
    queue_txn(new_txn(1, dtcm_last, 0, 2, Incr));
    queue_txn(new_txn(1, 32'(MmrBase + 'h200), 0, 2, Incr));
    queue_txn(new_txn(0, 32'h0, 0, 2, Incr));
    queue_txn(new_txn(0, itcm_last, 0, 2, Incr));
    queue_txn(new_txn(0, 32'(DtcmBase), 0, 2, Incr));
    queue_txn(new_txn(0, dtcm_last, 0, 2, Incr));
    queue_txn(new_txn(0, 32'(MmrBase + 'h200), 0, 2, Incr));
    drain(2000);

    // narrow writes: ITCM byte, DTCM half, DTCM byte, register byte, register half
    txn = new_txn(1, 32'h11, 0, 0, Incr);
    txn.strb[0] = 4'b0010;
    queue_txn(txn);
    txn = new_txn(1, 32'(DtcmBase + 'h22), 0, 1, Incr);
    txn.strb[0] = 4'b1100;
    queue_txn(txn);
    txn = new_txn(1, 32'(DtcmBase + 'h31), 0, 0, Incr);
    txn.strb[0] = 4'b0010;
    queue_txn(txn);
    txn = new_txn(1, 32'(MmrBase + 'h301), 0, 0, Incr);
    txn.strb[0] = 4'b0010;
    queue_txn(txn);
    txn = new_txn(1, 32'(MmrBase + 'h306), 0, 1, Incr);
    txn.strb[0] = 4'b1100;
    queue_txn(txn);
    queue_txn(new_txn(0, 32'h10, 0, 2, Incr));
    queue_txn(new_txn(0, 32'(DtcmBase + 'h20), 0, 2, Incr));
    queue_txn(new_txn(0, 32'(DtcmBase + 'h30), 0, 2, Incr));
    queue_txn(new_txn(0, 32'(MmrBase + 'h300), 1, 2, Incr));
    drain(2000);

    // errors: core registers, unmapped, leaving a target, shapes
    queue_txn(new_txn(1, 32'(MmrBase + 'h10), 1, 2, Incr));
    queue_txn(new_txn(0, 32'(MmrBase + 'h10), 1, 2, Incr));
    queue_txn(new_txn(0, 32'(MmrBase + 'h1F8), 3, 2, Incr));
    queue_txn(new_txn(1, 32'(ItcmBytes), 0, 2, Incr));
    queue_txn(new_txn(0, 32'(DtcmBase + DtcmBytes), 1, 2, Incr));
    queue_txn(new_txn(0, 32'h4000_0000, 0, 2, Incr));
    queue_txn(new_txn(1, itcm_last - 4, 3, 2, Incr));
    queue_txn(new_txn(0, itcm_last - 4, 3, 2, Incr));
    queue_txn(new_txn(0, dtcm_last, 2, 2, Incr));
    queue_txn(new_txn(1, 32'(MmrBase + MmrBytes - 8), 3, 2, Incr));
    queue_txn(new_txn(0, 32'h40, 1, 3, Incr));
    queue_txn(new_txn(1, 32'h40, 2, 2, Wrap));
    queue_txn(new_txn(0, 32'h42, 3, 2, Wrap));
    queue_txn(new_txn(0, 32'h40, 1, 2, 3));
    queue_txn(new_txn(0, 32'h1_0000, 1, 2, Wrap));
    drain(2000);

    // WRAP and FIXED
    queue_txn(new_txn(1, 32'h48, 3, 2, Wrap));
    queue_txn(new_txn(0, 32'h48, 3, 2, Wrap));
    queue_txn(new_txn(0, 32'h40, 7, 2, Incr));
    queue_txn(new_txn(1, 32'(DtcmBase + 'h5C), 15, 2, Wrap));
    queue_txn(new_txn(0, 32'(DtcmBase + 'h46), 15, 1, Wrap));
    queue_txn(new_txn(1, 32'(DtcmBase + 'h80), 5, 2, Fixed));
    queue_txn(new_txn(0, 32'(DtcmBase + 'h80), 2, 2, Fixed));
    queue_txn(new_txn(1, 32'(MmrBase + 'h404), 3, 2, Wrap));
    queue_txn(new_txn(0, 32'(MmrBase + 'h400), 3, 2, Incr));
    drain(4000);
  endtask

  // One beat per cycle inside long bursts while the memory is free
  task automatic throughput();
    txn_c txn;
    logic [31:0] bases[2];
    bases = '{32'h400, 32'(DtcmBase + 'h400)};
    p_addr = 100;
    p_wvalid = 100;
    p_rready = 100;
    p_bready = 100;
    p_fetch = 0;
    wide_only = 1;
    foreach (bases[target]) begin
      txn = new_txn(0, bases[target], 0, 2, Incr);
      txn.measure = 1;
      queue_txn(txn);
      drain(2000);
      txn = new_txn(1, bases[target], 255, 2, Incr);
      txn.measure = 1;
      queue_txn(txn);
      drain(2000);
      txn = new_txn(0, bases[target], 255, 2, Incr);
      txn.measure = 1;
      queue_txn(txn);
      drain(2000);
    end
    wide_only = 0;
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin : sequence_run
    #1;
    rst_n = 1'b0;
    @(posedge clk);
    preload();
    new_hot();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    phase = "directed";
    directed();

    phase = "throughput";
    throughput();

    phase = "random";
    u_regs.p_busy = 30;
    u_regs.max_run = 4;
    p_fetch = 50;
    random_traffic(1500);
    drain(200000);

    phase = "random, hard backpressure and fetch";
    p_addr = 30;
    p_wvalid = 40;
    p_rready = 25;
    p_bready = 20;
    p_fetch = 95;
    u_regs.p_busy = 60;
    u_regs.max_run = 12;
    random_traffic(800);
    drain(400000);

    phase = "random, full rate";
    p_addr = 100;
    p_wvalid = 100;
    p_rready = 100;
    p_bready = 100;
    p_fetch = 100;
    u_regs.p_busy = 0;
    random_traffic(800);
    drain(200000);

    phase = "upsets";
    p_fetch = 0;
    p_addr = 70;
    p_wvalid = 80;
    p_rready = 80;
    p_bready = 80;
    u_regs.p_busy = 20;
    upset_phase(12);
    check(events_corrected > 0 && events_dma > 0, $sformatf(
          "memory events: %0d corrected, %0d uncorrectable", events_corrected, events_dma));
    event_words.delete();

    phase = "resets";
    p_fetch = 50;
    for (int round = 0; round < 12; round++) begin
      for (int index = 0; index < 40; index++) begin
        queue_txn(random_txn($urandom_range(1)));
      end
      repeat ($urandom_range(40, 600)) @(posedge clk);
      reset_now($urandom_range(1, 4), round % 3 != 2);
      repeat (2) @(posedge clk);
      drain(100000);
    end

    phase = "coverage";
    foreach (cov[index]) begin
      cov_e name;
      name = cov_e'(index);
      check(cov[index] > 0, $sformatf("case never reached: %s", name.name()));
    end

    $display("reads seeing a write in flight: %0d, longest ITCM wait %0d cycles", overlap_reads,
             max_itcm_wait);
    for (int index = 0; index < CovCount; index++) begin
      cov_e name;
      name = cov_e'(index);
      $display("  %-18s %0d", name.name(), cov[index]);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_sys_slave failed");
    end
    $finish;
  end

  initial begin : watchdog
    repeat (20_000_000) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_sys_slave timed out");
  end

endmodule
