// Unit testbench of fetch, BTB and instruction queue with a decode-stage model.
module tb_fe;
  import hii_pkg::*;

  localparam int unsigned ItcmBytes = 8192;
  localparam int unsigned ExtBytes = 4096;
  localparam int unsigned Slots = ItcmBytes + ExtBytes;
  localparam pc_t ExtBase = ExtProgBase;
  localparam pc_t HoleBase = pc_t'(ItcmBytes);
  localparam int unsigned ResolveDelay = 4;  // D to R
  localparam int unsigned FaultDelay = 6;  // D to W
  localparam int unsigned SteadyPass = 24;  // short loops run without fetch from this pass on
  localparam int unsigned Watchdog = 400;

  typedef enum int {
    KindNormal,
    KindBranch,
    KindRptb
  } kind_e;

  typedef enum int {
    ModeTaken,
    ModeNotTaken,
    ModeRandom,
    ModeLoop  // taken limit times, then once not taken
  } branch_mode_e;

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND DUT
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cyc = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
  end

  ifetch_req_t itcm_req;
  logic itcm_gnt;
  ifetch_rsp_t itcm_rsp;
  ifetch_req_t icache_req;
  logic icache_gnt;
  ifetch_rsp_t icache_rsp;
  logic icache_cancel;
  logic icache_wait;
  logic fetch_alt;
  pc_t mpu_addr;
  logic mpu_user;
  logic mpu_ok;
  redirect_t redirect;
  alt_fill_t alt_fill;
  logic [1:0] alt_free;
  logic [1:0] alt_done;
  logic [1:0] alt_release;
  loop_level_t [1:0] loop_levels;
  logic loop_load;
  logic loop_back;
  btb_update_t btb_update;
  iq_window_t window;
  logic consume;
  logic [3:0] consume_len;

  hii_fetch #(
      .ItcmBytes(ItcmBytes)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .itcm_req_o        (itcm_req),
      .itcm_gnt_i        (itcm_gnt),
      .itcm_rsp_i        (itcm_rsp),
      .icache_req_o      (icache_req),
      .icache_user_o     (),
      .icache_gnt_i      (icache_gnt),
      .icache_rsp_i      (icache_rsp),
      .icache_cancel_o   (icache_cancel),
      .icache_wait_i     (icache_wait),
      .fetch_alt_o       (fetch_alt),
      .itcm_ext_i        (1'b0),
      .mpu_addr_o        (mpu_addr),
      .mpu_user_o        (mpu_user),
      .mpu_fetch_ok_i    (mpu_ok),
      .mpu_fetch_parity_i(1'b0),
      .redirect_i        (redirect),
      .alt_fill_i        (alt_fill),
      .alt_free_o        (alt_free),
      .alt_done_o        (alt_done),
      .alt_left_o        (),
      .alt_older_o       (),
      .alt_release_i     (alt_release),
      .loop_i            (loop_levels),
      .loop_load_i       (loop_load),
      .loop_back_o       (loop_back),
      .btb_update_i      (btb_update),
      .window_o          (window),
      .consume_i         (consume),
      .consume_len_i     (consume_len)
  );

  // ---------------------------------------------------------------------------
  // KNOBS (per mille unless stated)
  // ---------------------------------------------------------------------------
  typedef struct {
    string name;
    int cycles;
    int p_branch;
    int p_rptb;
    int p_pair;
    int p_illegal;
    int body_min;
    int body_max;
    int count_min;
    int count_max;
    int loop_min;  // ModeLoop limits
    int loop_max;
    bit backward_only;
    int p_near;
    int p_stall;
    int p_exception;
    int p_jump;
    int p_deny;
    int cache_latency;
    int p_ext;
    int hold_max;
    bit regions;
    bit faults;
    bit modes;
    int p_reset;
  } knobs_t;

  knobs_t k;
  bit debug_on;
  initial begin
    int debug_level;
    debug_on = $value$plusargs("debug=%d", debug_level) && debug_level != 0;
  end

  function automatic knobs_t base_knobs(string name);
    knobs_t n;
    n.name = name;
    n.cycles = 20000;
    n.p_branch = 0;
    n.p_rptb = 0;
    n.p_pair = 250;
    n.p_illegal = 0;
    n.body_min = 4;
    n.body_max = 50;
    n.count_min = 1;
    n.count_max = 8;
    n.loop_min = 2;
    n.loop_max = 12;
    n.backward_only = 1'b0;
    n.p_near = 500;
    n.p_stall = 250;
    n.p_exception = 2;
    n.p_jump = 0;
    n.p_deny = 200;
    n.cache_latency = 4;
    n.p_ext = 100;
    n.hold_max = 0;
    n.regions = 1'b0;
    n.faults = 1'b0;
    n.modes = 1'b0;
    n.p_reset = 0;
    return n;
  endfunction

  function automatic bit chance(int per_mille);
    return $urandom_range(999) < per_mille;
  endfunction

  // ---------------------------------------------------------------------------
  // PROGRAM IMAGE
  // ---------------------------------------------------------------------------
  logic [7:0] mem[Slots];
  int unsigned insn_len[Slots];  // 0 where no instruction starts
  kind_e insn_kind[Slots];
  bit packet_start[Slots];
  pc_t branch_target[Slots];
  branch_mode_e branch_mode[Slots];
  int branch_limit[Slots];
  int branch_runs[Slots];
  pc_t rptb_last[Slots];
  int rptb_count[Slots];
  pc_t starts_itcm[$];
  pc_t starts_ext[$];

  function automatic int slot_of(pc_t a);
    if (a < pc_t'(ItcmBytes)) return int'(a);
    if (a >= ExtBase && a < ExtBase + pc_t'(ExtBytes))
      return int'(ItcmBytes) + int'(32'(a - ExtBase));
    return -1;
  endfunction

  function automatic logic [7:0] hash_byte(pc_t a);
    logic [31:0] h;
    h = 32'(a) * 32'h9E37_79B1;
    return h[23:16] ^ h[7:0];
  endfunction

  function automatic logic [7:0] mem_byte(pc_t a);
    int s;
    s = slot_of(a);
    return s >= 0 ? mem[s] : hash_byte(a);
  endfunction

  function automatic logic [31:0] mem_word(pc_t a);
    return {mem_byte(a + 3), mem_byte(a + 2), mem_byte(a + 1), mem_byte(a)};
  endfunction

  // Words with a code error (ITCM) or a bus error (cache), and the MPU's user-denied range
  function automatic bit ecc_word(pc_t a);
    return k.faults && a < pc_t'(ItcmBytes) && (hash_byte(a & ~pc_t'(3)) == 8'h5A);
  endfunction

  function automatic bit bus_word(pc_t a);
    return k.faults && a >= ExtBase && (hash_byte(a & ~pc_t'(3)) == 8'hA5);
  endfunction

  localparam pc_t DenyLo = 24'h00_1800;
  localparam pc_t DenyHi = 24'h00_1A00;

  function automatic bit mpu_denied(pc_t a, logic user);
    return k.faults && user && a >= DenyLo && a < DenyHi;
  endfunction

  function automatic fetch_err_e expected_err(pc_t a, logic user);
    if (a >= HoleBase && a < ExtBase) return FetchAccess;
    if (mpu_denied(a, user)) return FetchMpu;
    if (ecc_word(a)) return FetchEcc;
    if (bus_word(a)) return FetchBus;
    return FetchOk;
  endfunction

  function automatic logic [7:0] first_byte(int len, bit pair);
    logic [3:0] code;
    unique case (len)
      1: code = ($urandom_range(1) == 0) ? 4'h0 : 4'(11 + $urandom_range(4));
      2: code = 4'h1;
      3: code = 4'(2 + $urandom_range(3));
      4: code = 4'(6 + $urandom_range(1));
      5: code = 4'(8 + $urandom_range(1));
      default: code = 4'hA;
    endcase
    return {pair, code, 3'($urandom_range(7))};
  endfunction

  task automatic gen_region(pc_t lo, pc_t hi, ref pc_t starts[$]);
    pc_t a;
    int s;
    int len;
    int prev_len;
    bit pair;
    bit prev_pairable;
    kind_e kind;

    starts.delete();
    a = lo;
    prev_pairable = 1'b0;
    prev_len = 0;
    while (a < hi - 40) begin
      s = slot_of(a);
      if (chance(k.p_branch)) begin
        kind = KindBranch;
        len  = 4;
      end else if (chance(k.p_rptb)) begin
        kind = KindRptb;
        len  = 3;
      end else begin
        kind = KindNormal;
        len  = 1 + $urandom_range(5);
      end
      pair = 1'b0;
      if (kind == KindNormal && prev_pairable && chance(k.p_pair)) begin
        if (chance(k.p_illegal)) begin
          len = 7 - prev_len + $urandom_range(prev_len - 1);
          if (len > 6) len = 6;
          pair = 1'b1;
        end else if (prev_len < 6) begin
          len  = 1 + $urandom_range(6 - prev_len - 1);
          pair = 1'b1;
        end
      end
      unique case (kind)
        KindBranch: mem[s] = 8'h34;
        KindRptb: mem[s] = 8'h22;
        default: mem[s] = first_byte(len, pair);
      endcase
      for (int i = 1; i < len; i++) begin
        mem[s+i] = 8'($urandom());
      end
      insn_len[s] = len;
      insn_kind[s] = kind;
      packet_start[s] = !pair;
      branch_runs[s] = 0;
      if (!pair) starts.push_back(a);
      prev_pairable = kind == KindNormal && !pair;
      prev_len = len;
      a += pc_t'(len);
    end

    // Closing jump to the region start, then filler
    s = slot_of(a);
    mem[s] = 8'h34;
    for (int i = 1; i < 4; i++) mem[s+i] = 8'($urandom());
    insn_len[s] = 4;
    insn_kind[s] = KindBranch;
    packet_start[s] = 1'b1;
    branch_target[s] = lo;
    branch_mode[s] = ModeTaken;
    branch_runs[s] = 0;
    starts.push_back(a);
    for (pc_t b = a + 4; b < hi; b++) begin
      mem[slot_of(b)] = 8'($urandom());
      insn_len[slot_of(b)] = 0;
    end
    mem[slot_of(a+4)][7] = 1'b0;

    // Targets, loop ends and counts
    foreach (starts[i]) begin
      pc_t p;
      s = slot_of(starts[i]);
      p = starts[i];
      if (insn_kind[s] == KindBranch && p != a) begin
        int j;
        if (k.backward_only || chance(k.p_near)) begin
          int lo_i;
          int hi_i;
          lo_i = (i > 12) ? i - 12 : 0;
          hi_i = k.backward_only ? i : ((i + 12 < starts.size()) ? i + 12 : starts.size() - 1);
          j = lo_i + $urandom_range(hi_i - lo_i);
        end else begin
          j = $urandom_range(starts.size() - 1);
        end
        branch_target[s] = starts[j];
        branch_limit[s]  = k.loop_min + $urandom_range(k.loop_max - k.loop_min);
        if (starts[j] <= p) begin
          branch_mode[s] = ModeLoop;
        end else begin
          branch_mode[s] = branch_mode_e'($urandom_range(2));
        end
      end else if (insn_kind[s] == KindRptb) begin
        pc_t body_start;
        pc_t want;
        bit found;
        body_start = p + 3;
        want = body_start + pc_t'(k.body_min + $urandom_range(k.body_max - k.body_min));
        rptb_last[s] = body_start;
        found = 1'b0;
        // The last packet must be a plain instruction, so a body is stretched past want to
        // the next one, and a repeat with none before the closing jump becomes one itself
        for (int j = i + 1; j < starts.size() && (!found || starts[j] <= want); j++) begin
          if (insn_kind[slot_of(starts[j])] == KindNormal) begin
            rptb_last[s] = starts[j];
            found = 1'b1;
          end
        end
        if (!found) begin
          insn_kind[s] = KindNormal;
          mem[s] = first_byte(3, 1'b0);
        end
        rptb_count[s] = k.count_min + $urandom_range(k.count_max - k.count_min);
      end
    end
  endtask

  task automatic gen_program();
    for (int s = 0; s < Slots; s++) begin
      insn_len[s] = 0;
      packet_start[s] = 1'b0;
      insn_kind[s] = KindNormal;
    end
    gen_region(24'h0, pc_t'(ItcmBytes), starts_itcm);
    gen_region(ExtBase, ExtBase + pc_t'(ExtBytes), starts_ext);
  endtask

  // ---------------------------------------------------------------------------
  // MEMORY MODELS
  // ---------------------------------------------------------------------------
  logic itcm_deny;
  logic icache_deny;
  logic [1:0] itcm_stage;
  pc_t itcm_addr[2];
  longint itcm_grants;
  longint itcm_grants_at_reset;

  // Alternate fills always win the ITCM
  assign itcm_gnt   = fetch_alt || !itcm_deny;
  assign icache_gnt = !icache_deny;

  // Fetch makes no request after reset until its first redirect
  longint early_fetches;

  always @(posedge clk) begin
    if (rst_n && !started && (itcm_req.valid || icache_req.valid)) begin
      early_fetches <= early_fetches + 1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itcm_stage <= '0;
    end else begin
      itcm_stage   <= {itcm_stage[0], itcm_req.valid && itcm_gnt};
      itcm_addr[0] <= itcm_req.addr;
      itcm_addr[1] <= itcm_addr[0];
      if (itcm_req.valid && itcm_gnt) itcm_grants <= itcm_grants + 1;
    end
  end

  always_comb begin
    itcm_rsp.valid = itcm_stage[1];
    itcm_rsp.data  = mem_word(itcm_addr[1]);
    itcm_rsp.err   = ecc_word(itcm_addr[1]) ? FetchEcc : FetchOk;
  end

  typedef struct {
    pc_t addr;
    longint due;
  } cache_req_t;
  cache_req_t cache_queue[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_queue.delete();
    end else begin
      if (icache_cancel) cache_queue.delete();
      else if (icache_rsp.valid) void'(cache_queue.pop_front());
      if (icache_req.valid && icache_gnt) begin
        cache_queue.push_back('{addr: icache_req.addr,
                              due: cyc + 1 + longint'($urandom_range(k.cache_latency))});
      end
    end
  end

  // a word due later than the next edge counts as a refill
  always @(negedge clk) begin
    icache_rsp = '0;
    icache_wait = rst_n && cache_queue.size() != 0 && cache_queue[0].due > cyc + 1;
    if (rst_n && cache_queue.size() != 0 && cache_queue[0].due <= cyc) begin
      icache_rsp.valid = 1'b1;
      icache_rsp.data  = mem_word(cache_queue[0].addr);
      icache_rsp.err   = bus_word(cache_queue[0].addr) ? FetchBus : FetchOk;
    end
  end

  assign mpu_ok = !mpu_denied(mpu_addr, mpu_user);

  // ---------------------------------------------------------------------------
  // DECODE-STAGE MODEL
  // ---------------------------------------------------------------------------
  typedef struct {
    longint due;
    longint seq;
    pc_t pc;
    int len;
    pc_t target;
    bit pred;
    bit actual;
    bit tag;
    loop_level_t [1:0] levels;
    logic user;
  } branch_t;

  pc_t expect_pc;
  logic d_user;
  bit after_mark;
  bit halted;
  bit started;
  int start_wait;  // cycles D waits after reset before its first redirect
  loop_level_t [1:0] levels;
  int level_pass[2];
  longint level_grants[2];
  bit load_next;
  branch_t branches[$];
  bit [1:0] owned;
  bit fault_pending;
  longint fault_due;
  longint fault_seq;
  longint seq;
  longint last_dispatch;

  // measurements
  bit measure_active;
  pc_t measure_target;
  longint measure_start;
  redir_kind_e measure_kind;
  bit measure_alt;
  int alt_penalty_max;
  int alt_penalty_hist[8];
  int restart_penalty_max;
  int loop_latency_hist[8];
  int loop_backs_counted;

  // counts
  int errors_bytes;
  int errors_flow;
  int errors_deadlock;
  int errors_short_loop;
  longint dispatched;
  int redirects[8];
  int mispredicts;
  int corrections;
  int queue_hits;
  int queue_loop_backs;
  int queue_branch_backs;
  int btb_taken_runs;
  int btb_marked_runs;
  int short_loop_backs;
  int faults_taken;
  int overruns;
  int resets_done;

  task automatic report_error(ref int counter, input string msg);
    counter++;
    if (counter <= 10) $display("[%0d] ERROR %s: %s", cyc, k.name, msg);
  endtask

  function automatic pc_t random_start(bit allow_other_regions);
    if (allow_other_regions && chance(k.p_ext)) begin
      return starts_ext[$urandom_range(starts_ext.size()-1)];
    end
    if (allow_other_regions && chance(30)) return HoleBase + pc_t'(4 * $urandom_range(64));
    return starts_itcm[$urandom_range(starts_itcm.size()-1)];
  endfunction

  function automatic pc_t near_start(pc_t pc);
    pc_t list[$];
    list = starts_itcm.find(x) with (x + 16 >= pc && x <= pc + 48);
    if (pc >= ExtBase) list = starts_ext.find(x) with (x + 16 >= pc && x <= pc + 48);
    if (list.size() == 0) return random_start(1'b0);
    return list[$urandom_range(list.size()-1)];
  endfunction

  task automatic do_redirect(redir_kind_e kind, pc_t target, logic user, bit use_alt, bit tag);
    redirect = '{
        valid: 1'b1,
        kind: kind,
        target: target,
        user: user,
        use_alt: use_alt,
        alt_tag: tag
    };
    expect_pc = target;
    d_user = user;
    after_mark = 1'b0;
    load_next = 1'b1;
    redirects[kind]++;
    measure_active = 1'b1;
    measure_target = target;
    measure_start = cyc;
    measure_kind = kind;
    measure_alt = use_alt;
  endtask

  task automatic flush_all();
    for (int g = 0; g < 2; g++) begin
      if (owned[g]) alt_release[g] = 1'b1;
    end
    owned = '0;
    branches.delete();
    fault_pending = 1'b0;
    halted = 1'b0;
  endtask

  task automatic exception_redirect();
    logic user;
    flush_all();
    levels = '0;
    user   = k.modes ? 1'($urandom_range(1)) : 1'b0;
    do_redirect(RedirFlush, random_start(k.regions), user, 1'b0, 1'b0);
  endtask

  // Valid bytes, pairing and the packet's length, as D finds them
  typedef enum int {
    ShapeWait,
    ShapeReady,
    ShapeCut,
    ShapeIllegal
  } shape_e;

  function automatic shape_e packet_shape(output int plen);
    int count;
    int len1;
    int len2;
    count = 0;
    for (int i = 0; i < WindowBytes; i++) begin
      if (window.bytes[i].valid) count = i + 1;
    end
    plen = 0;
    if (count == 0) return ShapeWait;
    len1 = int'(insn_length(window.bytes[0].data));
    if (count < len1) return window.bytes[count-1].btb_taken ? ShapeCut : ShapeWait;
    plen = len1;
    if (window.bytes[len1-1].btb_taken) return ShapeReady;
    if (count == len1) return ShapeWait;
    if (!window.bytes[len1].data[7]) return ShapeReady;
    len2 = int'(insn_length(window.bytes[len1].data));
    plen = len1 + len2;
    if (plen > MaxPacketBytes) return ShapeIllegal;
    if (count < plen) return window.bytes[count-1].btb_taken ? ShapeCut : ShapeWait;
    return ShapeReady;
  endfunction

  task automatic check_window();
    bit stop;
    stop = 1'b0;
    for (int i = 0; i < WindowBytes; i++) begin
      iq_byte_t b;
      pc_t a;
      fetch_err_e e;
      b = window.bytes[i];
      a = window.pc + pc_t'(i);
      if (!b.valid) begin
        stop = 1'b1;
        continue;
      end
      if (stop) begin
        report_error(errors_bytes, $sformatf("byte %0d valid after the window stopped", i));
      end
      e = expected_err(a, b.user);
      if (b.err != e) begin
        report_error(errors_bytes, $sformatf("pc %06x err %s expected %s", a, b.err.name(), e.name()
                     ));
      end else if (e == FetchOk && b.data != mem_byte(a)) begin
        report_error(errors_bytes, $sformatf(
                     "pc %06x byte %02x expected %02x", a, b.data, mem_byte(a)));
      end
      if (b.user != d_user) begin
        report_error(errors_bytes, $sformatf(
                     "pc %06x fetched in mode %0d, D runs in %0d", a, b.user, d_user));
      end
      if (b.btb_taken) stop = 1'b1;
    end
  endtask

  task automatic measure();
    int plen;
    int latency;
    if (!measure_active) return;
    if (!(window.pc == measure_target && packet_shape(plen) == ShapeReady)) return;
    latency = int'(cyc - measure_start);
    measure_active = 1'b0;
    if (debug_on) begin
      $display("[%0d] redirect kind %0d to %06x ready after %0d", cyc, measure_kind,
               measure_target, latency);
    end
    if (measure_kind == RedirMispred && measure_alt) begin
      alt_penalty_hist[latency>7?7 : latency]++;
      if (latency > alt_penalty_max) alt_penalty_max = latency;
    end else if (measure_kind == RedirLoop) begin
      loop_latency_hist[latency>7?7 : latency]++;
    end else if (latency > restart_penalty_max) begin
      restart_penalty_max = latency;
    end
  endtask

  function automatic bit branch_outcome(int s);
    bit taken;
    unique case (branch_mode[s])
      ModeTaken: taken = 1'b1;
      ModeNotTaken: taken = 1'b0;
      ModeRandom: taken = 1'($urandom_range(1));
      default: taken = (branch_runs[s] % (branch_limit[s] + 1)) != branch_limit[s];
    endcase
    branch_runs[s]++;
    return taken;
  endfunction

  // Returns 1 when the resolution redirected
  task automatic resolve(output bit redirected);
    branch_t b;
    pc_t correct;
    b = branches.pop_front();
    btb_update = '{valid: 1'b1, pc: b.pc, target: b.target, taken: b.actual, len: 3'(b.len)};
    if (debug_on) begin
      $display("[%0d] resolve %06x len %0d target %06x pred %0d actual %0d", cyc, b.pc, b.len,
               b.target, b.pred, b.actual);
    end
    redirected = 1'b0;
    if (b.pred == b.actual) begin
      alt_release[b.tag] = 1'b1;
      owned[b.tag] = 1'b0;
      return;
    end
    correct = b.actual ? b.target : b.pc + pc_t'(b.len);
    foreach (branches[i]) begin
      alt_release[branches[i].tag] = 1'b1;
      owned[branches[i].tag] = 1'b0;
    end
    branches.delete();
    owned[b.tag] = 1'b0;
    if (fault_pending && fault_seq > b.seq) begin
      fault_pending = 1'b0;
      halted = 1'b0;
    end
    levels = b.levels;
    mispredicts++;
    do_redirect(RedirMispred, correct, b.user, 1'b1, b.tag);
    redirected = 1'b1;
  endtask

  task automatic dispatch();
    int plen;
    shape_e shape;
    int s;
    kind_e kind;
    bit marked;
    bit bad;
    bit redirected;
    pc_t pc;
    pc_t next;

    if (!window.bytes[0].valid) return;
    pc = window.pc;
    if (pc != expect_pc) begin
      if (after_mark) begin
        corrections++;
        do_redirect(RedirDecode, expect_pc, d_user, 1'b0, 1'b0);
      end else begin
        report_error(errors_flow, $sformatf("window at %06x, D expects %06x", pc, expect_pc));
        do_redirect(RedirFlush, expect_pc, d_user, 1'b0, 1'b0);
      end
      return;
    end

    shape = packet_shape(plen);
    if (shape == ShapeWait) return;

    // A tagged first byte faults whatever its length decodes to
    if (window.bytes[0].err != FetchOk) begin
      consume = 1'b1;
      consume_len = 4'd1;
      seq++;
      dispatched++;
      last_dispatch = cyc;
      faults_taken++;
      fault_pending = 1'b1;
      fault_due = cyc + longint'(FaultDelay);
      fault_seq = seq;
      halted = 1'b1;
      after_mark = 1'b0;
      return;
    end

    if (shape == ShapeCut) begin
      corrections++;
      do_redirect(RedirDecode, pc, d_user, 1'b0, 1'b0);
      return;
    end

    s = slot_of(pc);
    kind = (s >= 0 && insn_len[s] != 0 && window.bytes[0].err == FetchOk) ? insn_kind[s] :
        KindNormal;
    if (s >= 0 && window.bytes[0].err == FetchOk && !packet_start[s]) begin
      report_error(errors_flow, $sformatf("packet at %06x is not a packet start", pc));
    end

    // A mark ending a short non-branch hides whether the next instruction pairs with it,
    // so the packet is fetched again from its start
    if (shape == ShapeReady && kind != KindBranch && plen < MaxPacketBytes &&
        window.bytes[plen-1].btb_taken) begin
      int len1;
      len1 = int'(insn_length(window.bytes[0].data));
      if (plen == len1) begin
        corrections++;
        do_redirect(RedirDecode, pc, d_user, 1'b0, 1'b0);
        return;
      end
    end

    // A conditional branch needs a free buffer and an idle fill port
    if (kind == KindBranch) begin
      if ((alt_free & ~owned) == 2'b00) return;
      if (|(~alt_free & ~alt_done)) return;
    end

    consume = 1'b1;
    consume_len = 4'(plen);
    seq++;
    dispatched++;
    last_dispatch = cyc;

    marked = 1'b0;
    bad = shape == ShapeIllegal;
    if (shape == ShapeReady) begin
      marked = window.bytes[plen-1].btb_taken;
      for (int i = 0; i < plen; i++) begin
        if (window.bytes[i].err != FetchOk) bad = 1'b1;
      end
    end
    if (bad) begin
      if (debug_on) begin
        $display("[%0d] fault at %06x shape %s plen %0d err0 %s", cyc, pc, shape.name(), plen,
                 window.bytes[0].err.name());
      end
      faults_taken++;
      fault_pending = 1'b1;
      fault_due = cyc + longint'(FaultDelay);
      fault_seq = seq;
      halted = 1'b1;
      after_mark = 1'b0;
      return;
    end

    next = pc + pc_t'(plen);
    redirected = 1'b0;
    unique case (kind)
      KindBranch: begin
        branch_t b;
        bit tag;
        tag = ((alt_free & ~owned) & 2'b01) != 0 ? 1'b0 : 1'b1;
        b.due = cyc + longint'(ResolveDelay) + longint'($urandom_range(k.hold_max));
        b.seq = seq;
        b.pc = pc;
        b.len = plen;
        b.target = branch_target[s];
        b.pred = marked || branch_target[s] <= pc;
        b.actual = branch_outcome(s);
        b.tag = tag;
        b.levels = levels;
        b.user = d_user;
        branches.push_back(b);
        owned[tag] = 1'b1;
        alt_fill   = '{
            valid: 1'b1,
            tag: tag,
            target: b.pred ? next : b.target,
            user: d_user,
            spare: alt_fill.spare
        };
        if (b.actual && b.pc > b.target && branch_runs[s] > 3) begin
          btb_taken_runs++;
          if (marked) btb_marked_runs++;
        end
        if (b.pred) begin
          next = b.target;
          if (!marked && loop_back) begin
            // the queue has returned its head to the kept loop with this consume
            queue_branch_backs++;
            expect_pc  = next;
            after_mark = 1'b0;
            load_next  = 1'b1;
            redirected = 1'b1;
          end else if (!marked) begin
            do_redirect(RedirPredict, next, d_user, 1'b0, 1'b0);
            redirected = 1'b1;
          end
        end
      end
      KindRptb: begin
        for (int l = 0; l < 2; l++) begin
          if (!levels[l].active) begin
            levels[l] = '{
                active: 1'b1,
                start: next,
                last: rptb_last[s],
                count: word_t'(rptb_count[s])
            };
            level_pass[l] = 0;
            level_grants[l] = itcm_grants;
            load_next = 1'b1;
            break;
          end
        end
      end
      default: begin
        if (chance(k.p_jump)) begin
          redir_kind_e jump_kind;
          jump_kind = redir_kind_e'(1 + $urandom_range(3));
          next = chance(k.p_near) ? near_start(pc) : random_start(1'b0);
          do_redirect(jump_kind, next, d_user, 1'b0, 1'b0);
          redirected = 1'b1;
        end
      end
    endcase

    // Loop-back decision, inner level first
    if (kind == KindNormal && !redirected) begin
      for (int l = 1; l >= 0; l--) begin
        if (levels[l].active && levels[l].last == pc) begin
          if (levels[l].count != 0) begin
            levels[l].count--;
            level_pass[l]++;
            check_short_loop(l);
            next = levels[l].start;
            if (loop_back) begin
              // the queue has moved its head to the kept start with this consume
              queue_loop_backs++;
              expect_pc  = next;
              after_mark = 1'b0;
              load_next  = 1'b1;
            end else begin
              do_redirect(RedirLoop, next, d_user, 1'b0, 1'b0);
            end
            redirected = 1'b1;
            break;
          end
          levels[l].active = 1'b0;
        end
      end
    end

    // A taken mark on anything but a predicted-taken branch is a wrong guess
    if (marked && !redirected && kind != KindBranch) begin
      corrections++;
      do_redirect(RedirDecode, next, d_user, 1'b0, 1'b0);
      redirected = 1'b1;
    end

    expect_pc  = next;
    after_mark = marked && !redirected;
  endtask

  // Retained bodies run from the queue with no ITCM request once it has filled up
  task automatic check_short_loop(int l);
    if (levels[l].last - levels[l].start > 50) return;
    if (level_pass[l] > SteadyPass) begin
      short_loop_backs++;
      if (itcm_grants != level_grants[l]) begin
        report_error(errors_short_loop, $sformatf(
                     "%0d ITCM requests in pass %0d of the body at %06x",
                     itcm_grants - level_grants[l],
                     level_pass[l],
                     levels[l].start
                     ));
      end
    end
    level_grants[l] = itcm_grants;
  endtask

  task automatic d_reset();
    expect_pc = '0;
    d_user = 1'b0;
    after_mark = 1'b0;
    halted = 1'b0;
    started = 1'b0;
    start_wait = $urandom_range(4);
    levels = '0;
    level_pass = '{0, 0};
    load_next = 1'b0;
    branches.delete();
    owned = '0;
    fault_pending = 1'b0;
    measure_active = 1'b0;
    last_dispatch = cyc;
  endtask

  task automatic d_cycle();
    bit redirected;

    redirect = '0;
    alt_fill = '0;
    // the D hold is not modelled, so a spare request is offered at random
    alt_fill.spare = $urandom_range(3) == 0;
    alt_release = '0;
    consume = 1'b0;
    consume_len = 4'd1;
    btb_update = '0;
    loop_load = load_next;
    load_next = 1'b0;
    itcm_deny = chance(k.p_deny);
    icache_deny = chance(k.p_deny);

    if (!rst_n) return;

    check_window();
    measure();

    if (!started && start_wait > 0) begin
      start_wait--;
      return;
    end

    if (!started) begin
      started = 1'b1;
      do_redirect(RedirFlush, random_start(k.regions), 1'b0, 1'b0, 1'b0);
      return;
    end

    if (cyc - last_dispatch > longint'(Watchdog)) begin
      report_error(errors_deadlock, $sformatf(
                   "no packet dispatched for %0d cycles at %06x", Watchdog, expect_pc));
      exception_redirect();
      last_dispatch = cyc;
      return;
    end

    if (fault_pending && cyc >= fault_due) begin
      exception_redirect();
      return;
    end

    if (branches.size() != 0 && cyc >= branches[0].due) begin
      resolve(redirected);
      if (redirected) return;
    end

    if (chance(k.p_exception)) begin
      exception_redirect();
      return;
    end

    if (halted || chance(k.p_stall)) return;
    dispatch();
  endtask

  always @(negedge clk) begin
    d_cycle();
  end

  // D's repeat state reaches fetch at the clock edge after the dispatch that changed it
  always @(posedge clk) begin
    loop_levels <= levels;
  end

  // Statistics only
  always @(posedge clk) begin
    if (rst_n && redirect.valid && dut.iq_hit) queue_hits++;
    if (rst_n && dut.u_iq.overrun_now) overruns++;
  end


  // Debug trace
  always @(posedge clk) begin
    if (debug_on && rst_n) begin
      $write("[%0d] f0 %06x want %0d iss %0d alt %0d rst %0d | ", cyc, dut.f0_pc, dut.want,
             dut.issue, dut.to_alt, dut.restart);
      $write("free %0d qinf %0d cnt %0d | ", dut.iq_free, dut.queue_in_flight, dut.flight_count);
      $write("wr %0d rd %0d base %0d off %0d pc %06x pend %0d ret %0d | ", dut.u_iq.wr_q,
             dut.u_iq.rd_q, dut.u_iq.base_q, dut.u_iq.offset_q, dut.u_iq.pc_q, dut.u_iq.pending_q,
             dut.u_iq.retain_q);
      $write("redir %0d %06x k%0d hit %0d | cons %0d len %0d | ", redirect.valid, redirect.target,
             redirect.kind, dut.iq_hit, consume, consume_len);
      $display("win %06x v %b", window.pc, {window.bytes[7].valid, window.bytes[6].valid,
                                            window.bytes[5].valid, window.bytes[4].valid,
                                            window.bytes[3].valid, window.bytes[2].valid,
                                            window.bytes[1].valid, window.bytes[0].valid});
    end
  end

  // ---------------------------------------------------------------------------
  // PHASES
  // ---------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
      $display("PASS %s: %s", k.name, what);
    end else begin
      failed++;
      $display("FAIL %s: %s", k.name, what);
    end
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    d_reset();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_phase(knobs_t knobs);
    // Hold the DUT in reset while the next program is built
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    d_reset();
    k = knobs;
    errors_bytes = 0;
    errors_flow = 0;
    errors_deadlock = 0;
    errors_short_loop = 0;
    dispatched = 0;
    foreach (redirects[i]) redirects[i] = 0;
    queue_branch_backs = 0;
    mispredicts = 0;
    corrections = 0;
    queue_hits = 0;
    btb_taken_runs = 0;
    btb_marked_runs = 0;
    short_loop_backs = 0;
    faults_taken = 0;
    overruns = 0;
    resets_done = 0;
    alt_penalty_max = 0;
    restart_penalty_max = 0;
    foreach (alt_penalty_hist[i]) alt_penalty_hist[i] = 0;
    foreach (loop_latency_hist[i]) loop_latency_hist[i] = 0;
    itcm_grants   = 0;
    early_fetches = 0;

    gen_program();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < k.cycles; c++) begin
      @(negedge clk);
      if (chance(k.p_reset)) begin
        resets_done++;
        apply_reset(1 + $urandom_range(3));
      end
    end

    $write("---- %s: %0d packets in %0d cycles, ", k.name, dispatched, k.cycles);
    $write("redirects decode %0d predict %0d loop %0d mispredict %0d flush %0d, ",
           redirects[RedirDecode], redirects[RedirPredict], redirects[RedirLoop],
           redirects[RedirMispred], redirects[RedirFlush]);
    $write("branch loop-backs %0d, ", queue_branch_backs);
    $display("queue hits %0d, corrections %0d, faults %0d, overruns %0d, resets %0d", queue_hits,
             corrections, faults_taken, overruns, resets_done);
    check(errors_bytes == 0, "window bytes match memory, error tags and mode");
    check(errors_flow == 0, "no byte skipped or duplicated across redirects");
    check(errors_deadlock == 0, "no dispatch stall longer than the watchdog");
    check(early_fetches == 0, $sformatf(
          "no fetch request before the first redirect after reset (%0d)", early_fetches));
    check(dispatched > longint'(k.cycles) / 10, $sformatf("progress (%0d packets)", dispatched));
  endtask

  initial begin
    string  test;
    knobs_t n;
    redirect = '0;
    alt_fill = '0;
    alt_release = '0;
    consume = 1'b0;
    consume_len = 4'd1;
    btb_update = '0;
    loop_load = 1'b0;
    itcm_deny = 1'b0;
    icache_deny = 1'b0;
    k = base_knobs("init");
    d_reset();
    if (!$value$plusargs("test=%s", test)) test = "all";

    if (test == "stream" || test == "all") begin
      n = base_knobs("sequential");
      n.p_exception = 3;
      run_phase(n);

      n = base_knobs("redirect");
      n.p_jump = 150;
      n.p_exception = 5;
      n.modes = 1'b1;
      run_phase(n);
      check(queue_hits > 50, $sformatf("redirects served from the queue (%0d)", queue_hits));

      n = base_knobs("regions");
      n.p_jump = 50;
      n.p_exception = 10;
      n.regions = 1'b1;
      n.faults = 1'b1;
      n.modes = 1'b1;
      n.p_illegal = 100;
      n.cache_latency = 6;
      run_phase(n);
      check(faults_taken > 20, $sformatf("fetch faults consumed (%0d)", faults_taken));
    end

    if (test == "branch" || test == "all") begin
      n = base_knobs("branch");
      n.p_branch = 120;
      n.p_stall = 150;
      n.p_exception = 1;
      n.p_deny = 0;
      run_phase(n);
      $write("---- mispredict penalty, use_alt redirect to target packet in D: max %0d, ",
             alt_penalty_max);
      $display("histogram 1:%0d 2:%0d 3:%0d 4:%0d 5:%0d >5:%0d", alt_penalty_hist[1],
               alt_penalty_hist[2], alt_penalty_hist[3], alt_penalty_hist[4], alt_penalty_hist[5],
               alt_penalty_hist[6] + alt_penalty_hist[7]);
      $display("---- restart (queue miss, no buffer) latency max %0d", restart_penalty_max);
      check(mispredicts > 100, $sformatf("mispredicts exercised (%0d)", mispredicts));
      check(alt_penalty_max <= 5 && alt_penalty_max > 0, $sformatf(
            "mispredict penalty at most 5 cycles (max %0d)", alt_penalty_max));

      n = base_knobs("branch_holds");
      n.p_branch = 150;
      n.hold_max = 3;
      n.p_exception = 2;
      n.p_jump = 30;
      run_phase(n);

      n = base_knobs("branch_cache");
      n.p_branch = 150;
      n.regions = 1'b1;
      n.p_ext = 900;
      n.cache_latency = 8;
      n.p_exception = 5;
      n.hold_max = 2;
      run_phase(n);

      n = base_knobs("btb");
      n.p_branch = 60;
      n.backward_only = 1'b1;
      n.loop_min = 10;
      n.loop_max = 40;
      n.p_exception = 0;
      n.p_deny = 0;
      run_phase(n);
      check(btb_taken_runs > 100 && btb_marked_runs * 10 >= btb_taken_runs * 9, $sformatf(
            "trained BTB predicts taken backward branches (%0d of %0d)",
            btb_marked_runs,
            btb_taken_runs
            ));
    end

    if (test == "loop" || test == "all") begin
      n = base_knobs("loop_short");
      n.p_rptb = 25;
      n.body_min = 4;
      n.body_max = 50;
      n.count_min = 40;
      n.count_max = 80;
      n.p_exception = 0;
      n.p_pair = 200;
      run_phase(n);
      check(errors_short_loop == 0 && short_loop_backs > 100, $sformatf(
            "short bodies loop with no ITCM request (%0d loop-backs checked)", short_loop_backs));
      check(queue_loop_backs > 100, $sformatf(
            "short bodies loop back in the queue without a redirect (%0d)", queue_loop_backs));

      n = base_knobs("loop_long");
      n.p_rptb = 15;
      n.body_min = 57;
      n.body_max = 140;
      n.count_min = 3;
      n.count_max = 12;
      n.p_exception = 0;
      n.p_deny = 0;
      run_phase(n);
      $write("---- long-body loop-back latency histogram ");
      $display("1:%0d 2:%0d 3:%0d 4:%0d 5:%0d >5:%0d", loop_latency_hist[1], loop_latency_hist[2],
               loop_latency_hist[3], loop_latency_hist[4], loop_latency_hist[5],
               loop_latency_hist[6] + loop_latency_hist[7]);
      check(loop_latency_hist[1] * 4 >= redirects[RedirLoop] * 3, $sformatf(
            "long-body loop-backs mostly without a bubble (%0d of %0d)",
            loop_latency_hist[1],
            redirects[RedirLoop]
            ));

      n = base_knobs("loop_mixed");
      n.p_rptb = 30;
      n.p_branch = 50;
      n.body_min = 4;
      n.body_max = 100;
      n.p_exception = 3;
      n.hold_max = 2;
      run_phase(n);
    end

    if (test == "random" || test == "all") begin
      n = base_knobs("random");
      n.cycles = 40000;
      n.p_branch = 80;
      n.p_rptb = 20;
      n.body_max = 90;
      n.p_jump = 30;
      n.p_exception = 4;
      n.p_illegal = 50;
      n.regions = 1'b1;
      n.faults = 1'b1;
      n.modes = 1'b1;
      n.hold_max = 3;
      n.p_reset = 1;
      run_phase(n);
      check(resets_done > 10, $sformatf("resets in mid-traffic (%0d)", resets_done));
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "fetch unit test failed");
    $finish;
  end

endmodule
