// Two instruction-set models stepped in random order over one memory, a dry run of a program.
module cluster_dry_run;
  import hii_pkg::*;
  import hii_iss_pkg::*;
  import tb_image_pkg::*;
  import xmem_dev_pkg::*;

  class dry_port extends hii_share_port;
    int core;
    static int sem_owner[8] = '{-1, -1, -1, -1, -1, -1, -1, -1};
    static logic [15:0] dbell[2] = '{0, 0};
    static bit dbell_edge[2] = '{0, 0};
    static logic [15:0] dbcfg[2] = '{0, 0};
    static logic [15:0] icfg[2][64];
    static logic [15:0] mem[int unsigned];
    static int unsigned acquires = 0;
    int taking[$];  // semaphores this packet read as free, owned once it commits

    function new(int core_i);
      core = core_i;
    endfunction

    virtual function logic [15:0] dtcm_read(logic [15:0] addr, int part, logic [15:0] stored);
      return mem.exists(int'(addr)) ? mem[int'(addr)] : stored;
    endfunction

    virtual function bit claims(logic [15:0] addr);
      return (addr >= MmrCoreId && addr <= MmrSemaphore + 16'd7) || addr == MmrDbCfg ||
          addr == MmrDbPend || (addr >= MmrIntcBase && addr < MmrIntcBase + 16'h0040);
    endfunction

    virtual function logic [15:0] unit_read(logic [15:0] addr);
      int offset;
      offset = int'(addr) - int'(MmrSemaphore);
      if (addr == MmrCoreId) return 16'(core);
      if (addr == MmrDoorbell || addr == MmrDoorbell + 16'd1)
        return dbell[int'(addr)-int'(MmrDoorbell)];
      if (addr >= MmrSemaphore) begin
        if (sem_owner[offset] < 0) begin
          taking.push_back(offset);
          return 16'h0001;
        end
        return 16'h0000;
      end
      if (addr == MmrDbCfg) return dbcfg[core];
      if (addr >= MmrIntcBase && addr < MmrIntcBase + 16'h0040)
        return icfg[core][int'(addr)-int'(MmrIntcBase)];
      return 16'h0000;
    endfunction

    virtual function void unit_write(logic [15:0] addr, logic [15:0] data);
      int offset;
      offset = int'(addr) - int'(MmrSemaphore);
      if (addr == MmrDoorbell || addr == MmrDoorbell + 16'd1) begin
        int k;
        k = int'(addr) - int'(MmrDoorbell);
        if (data[0] && !dbell[k][0]) dbell_edge[k] = 1;
        dbell[k] = {15'h0, data[0]};
      end else if (addr >= MmrSemaphore) begin
        if (sem_owner[offset] == core) sem_owner[offset] = -1;
      end else if (addr == MmrDbCfg) begin
        dbcfg[core] = data;
      end else if (addr >= MmrIntcBase && addr < MmrIntcBase + 16'h0040) begin
        icfg[core][int'(addr)-int'(MmrIntcBase)] = data;
      end
    endfunction

    // A packet that faults leaves what it read as free
    function void commit(bit faulted);
      foreach (taking[i]) begin
        if (!faulted && sem_owner[taking[i]] < 0) begin
          sem_owner[taking[i]] = core;
          acquires++;
        end
      end
      taking.delete();
    endfunction
  endclass

  hii_iss iss[2];
  dry_port port[2];
  tb_image image;
  xmem_dev dev;
  longint unsigned raise_at[2][$];
  int unsigned raise_line[2][$];
  bit halted[2];
  longint unsigned steps[2];

  // The models take a line entry some steps after the program's store to the bench word that
  // raises it, and a doorbell entry at the next step with INTM clear after a rising write.
  // A missing halt and expected words that differ fail the run; faults are printed.
  initial begin
    string path;
    string checks;
    int unsigned seed;
    longint unsigned total;
    int unsigned entries;
    int unsigned errors;
    void'($value$plusargs("prog=%s", path));
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    image = new();
    if (!image.read(path)) $fatal(1, "image");
    dev = new();
    entries = 0;
    errors = 0;
    for (int k = 0; k < 2; k++) begin
      iss[k] = new(32768, 32768);
      foreach (image.prog[a]) iss[k].load_byte(a, image.prog[a]);
      foreach (image.data[a]) iss[k].load_word(a, image.data[a]);
      port[k] = new(k);
      iss[k].share = port[k];
      iss[k].ext = dev;
      halted[k] = 0;
      steps[k] = 0;
    end
    foreach (image.data[a]) dry_port::mem[a] = image.data[a];
    total = 0;
    while (!(halted[0] && halted[1]) && total < 400000) begin
      int k;
      hii_iss_rec rec;
      k = $urandom_range(1);
      if (halted[k]) k = 1 - k;
      total++;
      steps[k]++;
      // doorbell and line entries
      if (!iss[k].entry_pending && !iss[k].st1_bit(St1Intm)) begin
        if (dry_port::dbell_edge[k] && dry_port::dbcfg[k][0]) begin
          dry_port::dbell_edge[k] = 0;
          iss[k].entry_pending = 1;
          iss[k].entry_slot = DoorbellSlot;
          iss[k].entry_return = iss[k].pc;
          entries++;
        end else if (raise_at[k].size() != 0 && raise_at[k][0] <= steps[k]) begin
          void'(raise_at[k].pop_front());
          iss[k].entry_pending = 1;
          iss[k].entry_slot = FirstIrqSlot + raise_line[k].pop_front();
          iss[k].entry_return = iss[k].pc;
          entries++;
        end
      end
      rec = iss[k].step();
      port[k].commit(rec.fault != FaultNone);
      if (rec.fault != FaultNone)
        $display("core %0d faults with slot %0d at %06h", k, rec.fault, rec.pc);
      foreach (rec.mem_addr[i]) begin
        int unsigned a;
        a = int'(rec.mem_addr[i]);
        if (a >= 32768) continue;
        dry_port::mem[a] = rec.mem_data[i];
        iss[1-k].load_word(a, rec.mem_data[i]);
        if (a == 32'h7FC0 && dry_port::icfg[k][rec.mem_data[i][5:0]][0]) begin
          raise_at[k].push_back(steps[k] + longint'(rec.mem_data[i][15:8]) / 4 + 2);
          raise_line[k].push_back(int'(rec.mem_data[i][5:0]));
        end
      end
      if (rec.halt && !halted[k]) begin
        halted[k] = 1;
        $display("core %0d halted at %06h after %0d steps", k, rec.pc, steps[k]);
      end
    end
    $display("steps %0d, entries %0d, acquires %0d, FIFO pops %0d %0d", total, entries,
             dry_port::acquires, dev.pops[0], dev.pops[1]);
    if (!(halted[0] && halted[1])) begin
      $display("FAIL: no halt, pcs %06h %06h", iss[0].pc, iss[1].pc);
      errors++;
    end
    if ($value$plusargs("check=%s", checks)) begin
      int start;
      start = 0;
      for (int i = 0; i <= checks.len(); i++) begin
        if (i == checks.len() || checks[i] == ",") begin
          int unsigned a;
          int unsigned v;
          void'($sscanf(checks.substr(start, i - 1), "%h:%h", a, v));
          if (dry_port::mem[a] !== 16'(v)) begin
            $display("FAIL: [%04h] = %04h, expected %04h", a, dry_port::mem[a], v);
            errors++;
          end
          start = i + 1;
        end
      end
    end
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end
endmodule
