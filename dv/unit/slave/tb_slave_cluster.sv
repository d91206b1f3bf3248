// System slave map test: both cores' ITCMs and register windows and the shared DTCM.
module tb_slave_cluster #(
    parameter int unsigned CORES = 2
);

  import hii_pkg::*;

  // ---------------------------------------------------------------------------
  // MAP (from the specification)
  // ---------------------------------------------------------------------------
  localparam int unsigned ItcmWords = 8192;
  localparam int unsigned DtcmWords = 32768;
  localparam longint ItcmBytes = 4 * longint'(ItcmWords);
  localparam longint Itcm1Base = 'h40_0000;
  localparam longint DtcmBase = 'h10_0000;
  localparam longint DtcmBytes = 2 * longint'(DtcmWords);
  localparam longint MmrBase = 'h20_0000;
  localparam longint Mmr1Base = 'h20_0800;
  localparam longint MmrBytes = 'h800;
  localparam longint CoreRegBytes = 'h200;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;
  localparam logic [1:0] DecErr = 2'b11;

  typedef enum int {
    TargetItcm,
    TargetDtcm,
    TargetMmr,
    TargetCoreRegs,
    TargetNone
  } target_e;

  typedef struct {
    target_e     target;
    int unsigned core;
    longint      offset;  // byte offset in the target
  } place_t;

  // Core 1's ranges exist only in the cluster build
  function automatic place_t place_of(longint addr);
    if (addr < ItcmBytes) return '{TargetItcm, 0, addr};
    if (addr >= DtcmBase && addr < DtcmBase + DtcmBytes) return '{TargetDtcm, 0, addr - DtcmBase};
    if (addr >= MmrBase && addr < MmrBase + MmrBytes) begin
      return '{addr - MmrBase < CoreRegBytes ? TargetCoreRegs : TargetMmr, 0, addr - MmrBase};
    end
    if (CORES > 1 && addr >= Itcm1Base && addr < Itcm1Base + ItcmBytes) begin
      return '{TargetItcm, 1, addr - Itcm1Base};
    end
    if (CORES > 1 && addr >= Mmr1Base && addr < Mmr1Base + MmrBytes) begin
      return '{addr - Mmr1Base < CoreRegBytes ? TargetCoreRegs : TargetMmr, 1, addr - Mmr1Base};
    end
    return '{TargetNone, 0, 0};
  endfunction

  // ---------------------------------------------------------------------------
  // DUT AND MODELS
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic [3:0] awid = '0;
  logic [31:0] awaddr = '0;
  logic [7:0] awlen = '0;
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
  logic arvalid = 1'b0;
  logic arready;
  logic [3:0] rid;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready = 1'b0;

  tcm_req_t [CORES-1:0] itcm_req;
  logic [CORES-1:0] itcm_ready;
  tcm_rsp_t [CORES-1:0] itcm_rsp;
  tcm_req_t dtcm_req;
  logic dtcm_ready;
  tcm_rsp_t dtcm_rsp;
  mmr_req_t [CORES-1:0] mmr_req;
  logic [CORES-1:0] mmr_gnt;
  mmr_rsp_t [CORES-1:0] mmr_rsp;

  hii_sys_slave #(
      .CORES     (CORES),
      .ITCM_WORDS(ItcmWords),
      .DTCM_WORDS(DtcmWords)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axi_awid_i   (awid),
      .s_axi_awaddr_i (awaddr),
      .s_axi_awlen_i  (awlen),
      .s_axi_awsize_i (3'd2),
      .s_axi_awburst_i(2'b01),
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
      .s_axi_arsize_i (3'd2),
      .s_axi_arburst_i(2'b01),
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

  for (genvar core = 0; core < CORES; core++) begin : gen_core
    tb_slave_tcm #(
        .WORDS(ItcmWords),
        .SEED (32'h1000 + core)
    ) u_itcm (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .req_i  (itcm_req[core]),
        .ready_o(itcm_ready[core]),
        .rsp_o  (itcm_rsp[core])
    );

    tb_slave_regs u_regs (
        .clk_i(clk),
        .req_i(mmr_req[core]),
        .gnt_o(mmr_gnt[core]),
        .rsp_o(mmr_rsp[core])
    );
  end

  tb_slave_tcm #(
      .WORDS(DtcmWords),
      .SEED (32'h2000)
  ) u_dtcm (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (dtcm_req),
      .ready_o(dtcm_ready),
      .rsp_o  (dtcm_rsp)
  );

  // ---------------------------------------------------------------------------
  // RESULTS
  // ---------------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned failed = 0;
  string test_name = "";

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL [%s] %0t: %s", test_name, $time, message);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  // Values written through the slave; every other word keeps the model's start value
  logic [31:0] ref_itcm[CORES][int unsigned];
  logic [31:0] ref_dtcm[int unsigned];
  logic [15:0] ref_regs[CORES][int unsigned];
  int unsigned beats_to[5];  // beats that answered OKAY, per target

  function automatic logic [31:0] itcm_value(int unsigned core, int unsigned word);
    if (ref_itcm[core].exists(word)) return ref_itcm[core][word];
    return core == 0 ? gen_core[0].u_itcm.init_value(word) :
        gen_core[CORES-1].u_itcm.init_value(word);
  endfunction

  function automatic logic [31:0] dtcm_value(int unsigned pair);
    if (ref_dtcm.exists(pair)) return ref_dtcm[pair];
    return u_dtcm.init_value(pair);
  endfunction

  function automatic logic [15:0] reg_value(int unsigned core, int unsigned addr);
    if (ref_regs[core].exists(addr)) return ref_regs[core][addr];
    return gen_core[0].u_regs.init_value(addr);
  endfunction

  function automatic logic [31:0] mask_of(logic [3:0] strb);
    logic [31:0] mask;
    for (int lane = 0; lane < 4; lane++) mask[8*lane+:8] = {8{strb[lane]}};
    return mask;
  endfunction

  // Response of a beat and, for OKAY, its effect on the reference
  function automatic logic [1:0] beat_resp(place_t first, longint addr);
    place_t place;
    place = place_of(addr);
    if (first.target == TargetNone) return DecErr;
    if (place.core != first.core || (place.target != first.target &&
                                     !(first.target inside {TargetMmr, TargetCoreRegs} &&
                                       place.target inside {TargetMmr, TargetCoreRegs}))) begin
      return DecErr;
    end
    if (place.target == TargetCoreRegs) return SlvErr;
    return Okay;
  endfunction

  function automatic void apply_write(longint addr, logic [31:0] data, logic [3:0] strb);
    place_t place;
    int unsigned word;
    place = place_of(addr);
    word  = int'(place.offset >> 2);
    unique case (place.target)
      TargetItcm: begin
        ref_itcm[place.core][word] = (itcm_value(place.core, word) & ~mask_of(strb)) |
            (data & mask_of(strb));
        beats_to[place.core == 0 ? 0 : 1]++;
      end
      TargetDtcm: begin
        ref_dtcm[2*word] = data;
        beats_to[2]++;
      end
      TargetMmr: begin
        ref_regs[place.core][32'h8000+2*word] = data[15:0];
        ref_regs[place.core][32'h8000+2*word+1] = data[31:16];
        beats_to[place.core == 0 ? 3 : 4]++;
      end
      default: ;
    endcase
  endfunction

  function automatic logic [31:0] read_value(longint addr);
    place_t place;
    int unsigned word;
    place = place_of(addr);
    word  = int'(place.offset >> 2);
    unique case (place.target)
      TargetItcm: return itcm_value(place.core, word);
      TargetDtcm: return dtcm_value(2 * word);
      TargetMmr: begin
        return {reg_value(place.core, 32'h8000 + 2 * word + 1),
                reg_value(place.core, 32'h8000 + 2 * word)};
      end
      default: return '0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // ADDRESSES
  // ---------------------------------------------------------------------------
  // Word-aligned starts in small windows of every range and at the edges between them
  function automatic longint random_addr(int unsigned core);
    longint base;
    case ($urandom_range(9))
      0, 1: return (core == 0 ? 0 : Itcm1Base) + 4 * longint'($urandom_range(63));
      2: return (core == 0 ? 0 : Itcm1Base) + ItcmBytes - 4 * longint'($urandom_range(1, 3));
      3, 4: return DtcmBase + 4 * longint'($urandom_range(63));
      5, 6: return (core == 0 ? MmrBase : Mmr1Base) + CoreRegBytes + 4 * longint'($urandom_range(63));
      7: begin
        base = core == 0 ? MmrBase : Mmr1Base;
        return base + MmrBytes - 4 * longint'($urandom_range(1, 3));
      end
      8: return (core == 0 ? MmrBase : Mmr1Base) + CoreRegBytes - 4;
      default: return 'h30_0000 + 4 * longint'($urandom_range(63));
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // MASTER
  // ---------------------------------------------------------------------------
  int unsigned p_bready = 70;
  int unsigned p_rready = 70;

  task automatic write_burst(longint addr, int unsigned beats, logic [3:0] id);
    logic [31:0] data[$];
    logic [3:0] strb[$];
    logic [1:0] expected;
    place_t first;
    first = place_of(addr);
    expected = Okay;
    // Partial strobes go to the ITCM only, which merges them
    for (int beat = 0; beat < int'(beats); beat++) begin
      bit partial;
      partial = place_of(addr + 4 * beat).target == TargetItcm && $urandom_range(3) == 0;
      data.push_back($urandom());
      strb.push_back(partial ? 4'($urandom_range(0, 15)) : 4'hF);
    end
    @(negedge clk);
    awid = id;
    awaddr = 32'(addr);
    awlen = 8'(beats - 1);
    awvalid = 1'b1;
    do @(posedge clk); while (!awready);
    @(negedge clk);
    awvalid = 1'b0;
    for (int beat = 0; beat < int'(beats); beat++) begin
      wdata  = data[beat];
      wstrb  = strb[beat];
      wlast  = beat == int'(beats) - 1;
      wvalid = 1'b1;
      do @(posedge clk); while (!wready);
      @(negedge clk);
    end
    wvalid = 1'b0;
    for (int beat = 0; beat < int'(beats); beat++) begin
      logic [1:0] resp;
      longint beat_addr;
      beat_addr = addr + 4 * beat;
      resp = beat_resp(first, beat_addr);
      if (resp == Okay && strb[beat] != 4'h0) apply_write(beat_addr, data[beat], strb[beat]);
      if (resp > expected) expected = resp;
    end
    forever begin
      bready = $urandom_range(99) < p_bready;
      @(posedge clk);
      if (bvalid && bready) break;
      @(negedge clk);
    end
    check(bid == id, "BID");
    check(bresp == expected, $sformatf(
          "write %h x%0d: BRESP %0d, expected %0d", addr, beats, bresp, expected));
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic read_burst(longint addr, int unsigned beats, logic [3:0] id);
    place_t first;
    first = place_of(addr);
    @(negedge clk);
    arid = id;
    araddr = 32'(addr);
    arlen = 8'(beats - 1);
    arvalid = 1'b1;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    for (int beat = 0; beat < int'(beats); beat++) begin
      logic [1:0] expected;
      longint beat_addr;
      beat_addr = addr + 4 * beat;
      expected  = beat_resp(first, beat_addr);
      forever begin
        rready = $urandom_range(99) < p_rready;
        @(posedge clk);
        if (rvalid && rready) break;
        @(negedge clk);
      end
      check(rid == id && rlast == (beat == int'(beats) - 1), "RID and RLAST");
      check(rresp == expected, $sformatf(
            "read %h beat %0d: RRESP %0d, expected %0d", addr, beat, rresp, expected));
      if (expected == Okay) begin
        check(rdata == read_value(beat_addr), $sformatf(
              "read %h: %h, expected %h", beat_addr, rdata, read_value(beat_addr)));
      end
      @(negedge clk);
    end
    rready = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // PORT MONITOR
  // ---------------------------------------------------------------------------
  // Every access reaches the port of its own core and target
  int unsigned port_accesses[5];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < CORES; core++) begin
        if (itcm_req[core].valid && itcm_ready[core]) port_accesses[core]++;
        if (mmr_req[core].valid && mmr_gnt[core]) begin
          port_accesses[3+core]++;
          check(32'(mmr_req[core].addr) >= 32'h8100 && 32'(mmr_req[core].addr) < 32'h8400,
                "register access outside the unit registers");
        end
      end
      if (dtcm_req.valid && dtcm_ready) port_accesses[2]++;
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  function automatic void sweep();
    for (int core = 0; core < CORES; core++) begin
      foreach (ref_itcm[core][word]) begin
        logic [31:0] held;
        held = core == 0 ? gen_core[0].u_itcm.peek(word) : gen_core[CORES-1].u_itcm.peek(word);
        check(held == ref_itcm[core][word], $sformatf(
              "ITCM %0d word %0d holds %h, expected %h", core, word, held, ref_itcm[core][word]));
      end
      foreach (ref_regs[core][addr]) begin
        logic [15:0] held;
        held = core == 0 ? gen_core[0].u_regs.peek(addr) : gen_core[CORES-1].u_regs.peek(addr);
        check(held == ref_regs[core][addr], $sformatf(
              "register %h of core %0d holds %h, expected %h",
              addr,
              core,
              held,
              ref_regs[core][addr]
              ));
      end
    end
    foreach (ref_dtcm[pair]) begin
      check(u_dtcm.peek(pair) == ref_dtcm[pair], $sformatf("DTCM pair %0d", pair));
    end
  endfunction

  initial begin
    gen_core[0].u_regs.p_busy = 30;
    gen_core[0].u_regs.max_run = 3;
    gen_core[CORES-1].u_regs.p_busy = 30;
    gen_core[CORES-1].u_regs.max_run = 3;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // One transaction at a time over the whole map, core 1's ranges included
    test_name = "map, one transaction at a time";
    for (int count = 0; count < 3000; count++) begin
      longint addr;
      int unsigned core;
      core = $urandom_range(1);
      addr = random_addr(core);
      if ($urandom_range(1)) begin
        write_burst(addr, $urandom_range(1, 4), 4'($urandom()));
      end else begin
        read_burst(addr, $urandom_range(1, 4), 4'($urandom()));
      end
    end
    sweep();

    // Reads of one core's ranges beside writes to the other core's, both channels at once
    test_name = "both channels on different cores";
    for (int count = 0; count < 1500; count++) begin
      longint write_addr;
      longint read_addr;
      int unsigned core;
      core = $urandom_range(1);
      write_addr = random_addr(core);
      read_addr = random_addr(1 - core);
      if (place_of(write_addr).target == TargetDtcm) write_addr += 'h1000;
      fork
        write_burst(write_addr, $urandom_range(1, 4), 4'($urandom()));
        read_burst(read_addr, $urandom_range(1, 4), 4'($urandom()));
      join
    end
    sweep();

    // Every range read back after the traffic
    test_name = "read back";
    for (int core = 0; core < CORES; core++) begin
      foreach (ref_itcm[core][word]) read_burst((core == 0 ? 0 : Itcm1Base) + 4 * word, 1, 4'h3);
      foreach (ref_regs[core][addr]) begin
        if (addr % 2 == 0) read_burst((core == 0 ? MmrBase : Mmr1Base) + 2 * (addr - 'h8000), 1, 4'h5);
      end
    end

    $display("OKAY beats written: ITCM0 %0d, ITCM1 %0d, DTCM %0d, registers0 %0d, registers1 %0d",
             beats_to[0], beats_to[1], beats_to[2], beats_to[3], beats_to[4]);
    $display("port accesses: ITCM0 %0d, ITCM1 %0d, DTCM %0d, registers0 %0d, registers1 %0d",
             port_accesses[0], port_accesses[1], port_accesses[2], port_accesses[3],
             port_accesses[4]);
    check(beats_to[0] > 100 && beats_to[2] > 100 && beats_to[3] > 100, "core 0 and DTCM traffic");
    if (CORES > 1) begin
      check(beats_to[1] > 100 && beats_to[4] > 100, "core 1 traffic");
    end else begin
      check(beats_to[1] == 0 && beats_to[4] == 0, "core 1 ranges answer DECERR");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_slave_cluster failed");
    $finish;
  end

endmodule
