// Checks one more core of the cluster build against an instruction-set model of its own.
module tb_core_check #(
    parameter int unsigned CORE = 1,
    parameter int unsigned ITCM_BYTES = 32768,
    parameter int unsigned DTCM_WORDS = 32768,
    parameter int unsigned LINES = 32
);

  import hii_pkg::*;
  import hii_iss_pkg::*;
  import tb_share_pkg::*;
  import xmem_dev_pkg::*;

  // A core waiting for the other core in idle can sleep for a long time
  localparam longint unsigned IdleLimit = 20000;

  typedef struct {
    logic [39:0] regs[64];
    logic [23:0] pc;
    bit rpt_active;
    bit level_active[2];
    bit entry_pending;
    int unsigned entry_slot;
    logic [23:0] entry_return;
    logic [15:0] mpu_words[MpuRegions*4];
  } model_state_t;

  hii_iss iss;
  xmem_peer_dev ext;
  tb_share_port port;
  logic [39:0] shadow_regs[64];
  logic [15:0] shadow_mem[int unsigned];
  int unsigned packets = 0;
  longint unsigned last_retire = 0;
  bit started = 0;
  bit done = 0;

  tb_irq_check #(
      .LINES     (LINES),
      .ITCM_BYTES(ITCM_BYTES),
      .DTCM_WORDS(DTCM_WORDS),
      .CORE      (CORE)
  ) u_irq_check (
      .irq_i    (tb_top.irq_lines),
      .err_nmi_i(tb_top.core_err_nmi[CORE])
  );

  // ---------------------------------------------------------------------------
  // SET-UP
  // ---------------------------------------------------------------------------
  initial begin
    wait (tb_top.running);
    if (!tb_top.core_held[CORE]) begin
      iss = new(ITCM_BYTES, DTCM_WORDS);
      iss.set_pc(tb_top.peer_boot_addr);
      foreach (tb_top.image.prog[a]) iss.load_byte(a, tb_top.image.prog[a]);
      foreach (tb_top.image.data[a]) iss.load_word(a, tb_top.image.data[a]);
      ext = new(tb_top.u_xmem.model_dev, share_env);
      iss.ext = ext;
      tb_top.u_xmem.peer_dev = ext;
      port = new(share_env, int'(CORE), iss);
      iss.share = port;
      foreach (shadow_regs[n]) shadow_regs[n] = iss.get_reg(6'(n));
      started = 1;
      last_retire = tb_top.cycle;
      forever begin
        @(tb_top.peer_tick);
        cycle_check();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // EVERY CYCLE
  // ---------------------------------------------------------------------------
  task automatic cycle_check();
    trace_t tr;
    tr = tb_top.peer_trace[CORE];
    u_irq_check.sample(tb_top.cycle);
    take_peer_writes();
    if (done || tb_top.finished) return;
    if (tr.valid) begin
      last_retire = tb_top.cycle;
      check_packet(tr);
    end else if (tb_top.cycle - last_retire > IdleLimit &&
                 tb_top.core_idle_all[CORE] !== 1'b1) begin
      fail($sformatf("watchdog: core %0d retired no packet for %0d cycles, model pc %06h", CORE,
                     IdleLimit, iss.pc));
    end
    if (!done && !tb_top.finished && u_irq_check.failure != "")
      fail($sformatf("core %0d: %s", CORE, u_irq_check.failure));
  endtask

  task automatic fail(string why);
    if (tb_top.finished) return;
    done = 1;
    tb_top.finish_test(0, why);
  endtask

  function automatic void take_peer_writes();
    while (share_env.peer_addr[CORE].size() != 0) begin
      int unsigned addr;
      logic [15:0] value;
      addr  = share_env.peer_addr[CORE].pop_front();
      value = share_env.peer_value[CORE].pop_front();
      iss.load_word(addr, value);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // ONE PACKET
  // ---------------------------------------------------------------------------
  function automatic void save_model(output model_state_t state);
    state.regs = iss.regs;
    state.pc = iss.pc;
    state.rpt_active = iss.rpt_active;
    state.level_active = iss.level_active;
    state.entry_pending = iss.entry_pending;
    state.entry_slot = iss.entry_slot;
    state.entry_return = iss.entry_return;
    state.mpu_words = iss.mpu_words;
  endfunction

  function automatic void restore_model(model_state_t state, hii_iss_rec tried);
    iss.regs = state.regs;
    iss.pc = state.pc;
    iss.rpt_active = state.rpt_active;
    iss.level_active = state.level_active;
    iss.entry_pending = state.entry_pending;
    iss.entry_slot = state.entry_slot;
    iss.entry_return = state.entry_return;
    iss.mpu_words = state.mpu_words;
    foreach (tried.mem_addr[i])
    if (int'(tried.mem_addr[i]) < int'(DTCM_WORDS))
      iss.load_word(int'(tried.mem_addr[i]), share_env.latest(int'(tried.mem_addr[i])));
    if (!tried.entry) iss.ext.rollback();
  endfunction

  function automatic logic [15:0] shadow_word(int unsigned addr);
    if (shadow_mem.exists(addr)) return shadow_mem[addr];
    return share_env.latest(addr);
  endfunction

  function automatic string packet_diffs(trace_t tr, hii_iss_rec rec);
    string diffs;
    int unsigned addrs[$];
    diffs = "";
    for (int i = 0; i < TraceMemWrites; i++)
    if (tr.mems[i].valid) addrs.push_back(int'(tr.mems[i].addr));
    foreach (rec.mem_addr[i]) addrs.push_back(int'(rec.mem_addr[i]));
    if (tr.pc !== rec.pc) diffs = {diffs, " pc;"};
    if (tr.entry !== rec.entry) diffs = {diffs, " entry;"};
    if (tr.fault !== rec.fault) diffs = {diffs, " fault;"};
    if ((rec.fault == FaultNone || rec.fault == FaultTrap) && tr.len !== 4'(rec.len))
      diffs = {diffs, " len;"};
    if (!rec.entry && tr.user !== rec.user) diffs = {diffs, " user;"};
    for (int n = 0; n < 64; n++) begin
      if (reg_exists(6'(n)) && shadow_regs[n] !== iss.get_reg(6'(n)))
        diffs = {
          diffs,
          $sformatf(
              " %s expected %010h seen %010h;", reg_name(6'(n)), iss.get_reg(6'(n)), shadow_regs[n]
          )
        };
    end
    foreach (addrs[i]) begin
      if (addrs[i] < DTCM_WORDS && shadow_word(addrs[i]) !== iss.get_mem(addrs[i]))
        diffs = {
          diffs,
          $sformatf(
              " [%04h] expected %04h seen %04h;", addrs[i], iss.get_mem(addrs[i]), shadow_word(
                  addrs[i]
              )
          )
        };
    end
    return diffs;
  endfunction

  function automatic string trace_text(trace_t tr);
    string text;
    text = $sformatf("pc=%06h len=%0d entry=%0b user=%0b fault=%0d", tr.pc, tr.len, tr.entry,
                     tr.user, tr.fault);
    for (int i = 0; i < TraceRegWrites; i++)
    if (tr.regs[i].valid)
      text = {text, $sformatf(" %s=%010h", reg_name(tr.regs[i].idx), tr.regs[i].value)};
    for (int i = 0; i < TraceMemWrites; i++)
    if (tr.mems[i].valid)
      text = {text, $sformatf(" [%04h]=%04h", tr.mems[i].addr, tr.mems[i].data)};
    return text;
  endfunction

  task automatic check_packet(trace_t tr);
    hii_iss_rec rec;
    model_state_t state;
    string diffs;
    string reserved;

    packets++;
    if (tb_top.show_trace) $display("%0d: core %0d %s", tb_top.cycle, CORE, trace_text(tr));
    reserved = "";
    for (int i = 0; i < TraceRegWrites; i++) begin
      if (!tr.regs[i].valid) continue;
      for (int j = 0; j < i; j++)
      if (tr.regs[j].valid && tr.regs[j].idx == tr.regs[i].idx)
        reserved = {reserved, $sformatf(" %s named twice in the trace;", reg_name(tr.regs[i].idx))};
      if (!reg_exists(tr.regs[i].idx))
        reserved = {reserved, $sformatf(" write to reserved index %02h;", tr.regs[i].idx)};
      else shadow_regs[tr.regs[i].idx] = tr.regs[i].value & reg_mask(tr.regs[i].idx);
    end
    for (int i = 0; i < TraceMemWrites; i++)
    if (tr.mems[i].valid && int'(tr.mems[i].addr) < int'(DTCM_WORDS))
      shadow_mem[int'(tr.mems[i].addr)] = tr.mems[i].data;

    reserved = {reserved, u_irq_check.take_entry(tr, iss, tb_top.cycle)};
    share_env.begin_packet(int'(CORE), tb_top.bus_cycle);
    share_env.begin_try();
    save_model(state);
    rec   = iss.step();
    diffs = packet_diffs(tr, rec);
    while (diffs != "" && share_env.next_choice()) begin
      restore_model(state, rec);
      share_env.begin_try();
      rec   = iss.step();
      diffs = packet_diffs(tr, rec);
    end
    if (diffs == "") share_env.accept(rec);
    share_env.retired(int'(CORE), tb_top.bus_cycle, tr.entry);
    u_irq_check.retired(rec, iss, tb_top.cycle);
    diffs = {reserved, diffs};

    if (diffs != "") begin
      $display("MISMATCH program %s core %0d cycle %0d packet %0d pc %06h:%s", tb_top.prog_path,
               CORE, tb_top.cycle, packets, rec.pc, diffs);
      $display("  expected: %s", rec.sprint());
      $display("  seen:     %s", trace_text(tr));
      fail($sformatf("core %0d: mismatch with the reference model", CORE));
    end else if (rec.halt) begin
      done = 1;
      share_env.halted[CORE] = 1;
      $display("core %0d halted at pc %06h after %0d packets", CORE, iss.pc, packets);
    end
  endtask

endmodule
