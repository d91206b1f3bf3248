// Reference of the DTCM and the cluster registers that the cores of the cluster build share.
package tb_share_pkg;
  import hii_pkg::*;
  import hii_iss_pkg::*;

  localparam int WriterDma = 8;
  localparam int WriterImage = 9;
  localparam int WriterNone = -1;
  localparam int unsigned DoorbellKey = 32'h1_0000;  // history key of DBELL[k]
  localparam int unsigned HistoryDepth = 32;
  localparam int unsigned WindowPackets = 6;
  localparam longint unsigned ReadLead = 4;
  localparam int unsigned MaxTries = 512;
  localparam longint unsigned DoorbellEarly = 6;
  localparam longint unsigned DoorbellLate = 40;
  localparam longint unsigned ContendSpan = 16;  // a free semaphore's 0 to the other core's acquire
  localparam string BesideAcquire = "free semaphore read 0 beside an acquire of the other core";

  // Read kinds
  localparam int ReadWord = 0;
  localparam int ReadPair = 1;
  localparam int ReadFixed = 2;
  localparam int ReadSemaphore = 3;

  // One write of a word, seen by reads from cycle first on and by every read after cycle last
  typedef struct {
    logic [15:0]     value;
    longint unsigned first;
    longint unsigned last;
    int              writer;
    int unsigned     group;  // writes of one packet or one DMA beat, made in one cycle (0: alone)
  } share_write_t;

  // One read of a packet with the values the rules allow, the first being the model's own
  class share_read;
    int kind;
    logic [15:0] addr;
    int unsigned index;  // semaphore number
    logic [15:0] low[$];
    logic [15:0] high[$];
    string rule[$];
    longint unsigned earliest[$];  // first cycle in which the read can have returned the value
    bit timed[$];  // earliest is known

    function void add(logic [15:0] low_value, logic [15:0] high_value, string why,
                      bit at_known = 0, longint unsigned at = 0);
      foreach (low[i]) begin
        if (low[i] == low_value && high[i] == high_value) begin
          if (at_known && (!timed[i] || at < earliest[i])) begin
            earliest[i] = at;
            timed[i] = 1;
          end
          return;
        end
      end
      low.push_back(low_value);
      high.push_back(high_value);
      rule.push_back(why);
      earliest.push_back(at);
      timed.push_back(at_known);
    endfunction
  endclass

  class tb_share;
    int unsigned cores;
    int unsigned dtcm_words;
    bit show;

    // WRITES OF EVERY WORD, OLDEST FIRST
    share_write_t history[int unsigned][$];
    share_write_t floor_write[int unsigned];  // last write dropped from the history
    logic [15:0] image_word[int unsigned];

    // words another writer changed, for each core's own model
    int unsigned peer_addr[MaxCores][$];
    logic [15:0] peer_value[MaxCores][$];

    // READ WINDOW OF EACH CORE: trace cycles of its last packets
    longint unsigned ring[MaxCores][WindowPackets];
    int unsigned ring_count[MaxCores];
    longint unsigned read_floor[MaxCores];  // a core reads in program order, not before this

    // PACKET UNDER TEST
    int core;
    longint unsigned now;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned reg_lo;
    share_read reads[$];
    int choice[$];
    int unsigned tries;
    logic [15:0] unit_addr[$];
    logic [15:0] unit_data[$];
    bit posted;  // the packet posts an external store

    // CLUSTER REGISTERS
    int sem_owner[Semaphores];
    longint unsigned sem_since[Semaphores];
    int unsigned sem_acquires[Semaphores];
    longint unsigned sem_freed[Semaphores];  // cycle of the last free
    longint unsigned sem_taken[Semaphores][MaxCores];  // cycle of each core's last acquire
    // A release in a packet that posts an external store is made after the store's response,
    // at the latest before the next packet of its core retires. Until then a 0 is no error.
    bit sem_late[Semaphores];
    int sem_late_core[Semaphores];
    longint unsigned sem_late_end[Semaphores];
    longint unsigned entry_at[MaxCores];  // each core's last entry, may have flushed an acquire
    // reads of 0 from a free semaphore, waiting for an acquire of the other core
    int unsigned zero_sem[$];
    int zero_core[$];
    longint unsigned zero_at[$];
    logic [15:0] dbcfg[MaxCores];
    longint unsigned dbell_rise[MaxCores];
    longint unsigned dbell_entry[MaxCores];
    int unsigned dbell_entries[MaxCores];

    int unsigned groups = 0;

    // OUTCOME
    bit halted[MaxCores];  // the core's model reached its branch to itself
    int unsigned rule_count[string];
    string errors[$];

    function new(int unsigned cores_i, int unsigned dtcm_words_i);
      cores = cores_i;
      dtcm_words = dtcm_words_i;
      show = 0;
      foreach (sem_owner[s]) begin
        sem_owner[s] = WriterNone;
        sem_since[s] = 0;
        sem_acquires[s] = 0;
        sem_freed[s] = 0;
        sem_late[s] = 0;
        sem_late_core[s] = 0;
        sem_late_end[s] = 0;
        foreach (sem_taken[s][k]) sem_taken[s][k] = 0;
      end
      foreach (dbcfg[k]) begin
        dbcfg[k] = 16'h0000;
        dbell_rise[k] = 0;
        dbell_entry[k] = 0;
        dbell_entries[k] = 0;
        ring_count[k] = 0;
        entry_at[k] = 0;
        read_floor[k] = 0;
        halted[k] = 0;
      end
    endfunction

    function void error(string text);
      errors.push_back(text);
      $display("SHARE-ERROR cycle %0d core %0d: %s", now, core, text);
    endfunction

    function void count_rule(string why);
      if (rule_count.exists(why)) rule_count[why]++;
      else rule_count[why] = 1;
    endfunction

    // -------------------------------------------------------------------------
    // WRITES
    // -------------------------------------------------------------------------
    function share_write_t base_write(int unsigned key);
      share_write_t base;
      if (floor_write.exists(key)) return floor_write[key];
      base.value = image_word.exists(key) ? image_word[key] : 16'h0000;
      base.first = 0;
      base.last = 0;
      base.writer = WriterImage;
      base.group = 0;
      return base;
    endfunction

    function void add_write(int unsigned key, logic [15:0] value, longint unsigned first,
                            longint unsigned last, int writer, int unsigned group = 0);
      share_write_t entry;
      entry.value = value;
      entry.first = first;
      entry.last = last;
      entry.writer = writer;
      entry.group = group;
      if (history.exists(key) && history[key].size() == HistoryDepth)
        floor_write[key] = history[key].pop_front();
      history[key].push_back(entry);
    endfunction

    function logic [15:0] latest(int unsigned key);
      if (history.exists(key) && history[key].size() != 0)
        return history[key][history[key].size()-1].value;
      return base_write(key).value;
    endfunction

    // A store of core k committed in the cycle before its trace record
    function void core_store(int k, int unsigned addr, logic [15:0] value, longint unsigned at,
                             int unsigned group);
      add_write(addr, value, at - 2, at - 1, k, group);
      for (int j = 0; j < int'(cores); j++) begin
        if (j == k) continue;
        peer_addr[j].push_back(addr);
        peer_value[j].push_back(value);
      end
    endfunction

    // A DMA write of the slave, written somewhere from its W beat to its response
    function void dma_write(int unsigned addr, logic [15:0] value, longint unsigned first,
                            longint unsigned last, bit to_core0, int unsigned beat);
      add_write(addr, value, first, last, WriterDma, beat == 0 ? 0 : beat + 32'h8000_0000);
      for (int j = to_core0 ? 0 : 1; j < int'(cores); j++) begin
        peer_addr[j].push_back(addr);
        peer_value[j].push_back(value);
      end
    endfunction

    // The write may be what a read in cycle t returns: it can have been written, and no write
    // that surely came after it was surely written before t
    function bit possible(share_write_t list[$], int i, longint unsigned t);
      if (list[i].first > t) return 0;
      foreach (list[j]) if (j != i && list[j].last < t && list[j].first > list[i].last) return 0;
      return 1;
    endfunction

    function void writes_of(int unsigned key, output share_write_t list[$]);
      list.delete();
      list.push_back(base_write(key));
      if (history.exists(key)) foreach (history[key][i]) list.push_back(history[key][i]);
    endfunction

    // Values the word may hold after every write, for the final comparison
    function void standing(int unsigned key, output logic [15:0] values[$]);
      share_write_t list[$];
      writes_of(key, list);
      values.delete();
      foreach (list[i]) begin
        bit overwritten;
        overwritten = 0;
        foreach (list[j]) if (j != i && list[j].first > list[i].last) overwritten = 1;
        if (!overwritten) values.push_back(list[i].value);
      end
    endfunction

    function string writer_rule(share_write_t write, longint unsigned from);
      if (write.writer == WriterImage) return "value before the read window";
      if (write.writer == WriterDma) return "DMA write in flight or done";
      if (write.writer == core) return "own store";
      if (write.last < from) return $sformatf("store of core %0d before the read", write.writer);
      return $sformatf("store of core %0d in the read window: old or new word", write.writer);
    endfunction

    // The write a chosen w of one word came with wrote the other word too, and the other word's
    // chosen value is older than that write: half of one store
    function bit split(share_write_t list[$], int w, share_write_t other[$], int o);
      if (list[w].group == 0) return 0;
      foreach (other[m]) if (other[m].group == list[w].group && o < m) return 1;
      return 0;
    endfunction

    // Cycles at which the writes a read may see change
    function void add_times(ref longint unsigned times[$], input share_write_t write,
                           input longint unsigned from, input longint unsigned to);
      if (write.first > from && write.first <= to) times.push_back(write.first);
      if (write.last + 1 > from && write.last + 1 <= to) times.push_back(write.last + 1);
    endfunction

    // Every value (pair of values) a read of key (and key + 1) made in one cycle from `from`
    // to `to` may return
    function void window_values(share_read item, int unsigned key, bit pair, longint unsigned from,
                                longint unsigned to);
      share_write_t low_list[$];
      share_write_t high_list[$];
      longint unsigned times[$];
      writes_of(key, low_list);
      if (pair) writes_of(key + 1, high_list);
      // the own core's stores are surely seen (memory RAW stall)
      foreach (low_list[i])
      if (low_list[i].writer == core && low_list[i].last >= from) from = low_list[i].last + 1;
      foreach (high_list[i])
      if (high_list[i].writer == core && high_list[i].last >= from) from = high_list[i].last + 1;
      if (to < from) to = from;
      times.push_back(from);
      foreach (low_list[i]) add_times(times, low_list[i], from, to);
      foreach (high_list[i]) add_times(times, high_list[i], from, to);
      times.sort();
      foreach (times[n]) begin
        foreach (low_list[i]) begin
          if (!possible(low_list, i, times[n])) continue;
          if (!pair) begin
            item.add(low_list[i].value, 16'h0000, writer_rule(low_list[i], from), 1, times[n]);
            continue;
          end
          foreach (high_list[j]) begin
            string why;
            if (!possible(high_list, j, times[n])) continue;
            if (split(low_list, i, high_list, j) || split(high_list, j, low_list, i)) continue;
            why = writer_rule(low_list[i], from);
            if (high_list[j].writer != low_list[i].writer)
              why = {why, " / ", writer_rule(high_list[j], from), ", both words in one cycle"};
            item.add(low_list[i].value, high_list[j].value, why, 1, times[n]);
          end
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // ONE PACKET
    // -------------------------------------------------------------------------
    function void begin_packet(int k, longint unsigned at);
      int unsigned oldest;
      core = k;
      now = at;
      hi = at > ReadLead ? at - ReadLead : 0;
      if (ring_count[k] >= WindowPackets) begin
        oldest = ring_count[k] % WindowPackets;
        lo = ring[k][oldest] > 0 ? ring[k][oldest] - 1 : 0;
      end else begin
        lo = 0;
      end
      if (read_floor[k] > lo) lo = read_floor[k];
      if (lo > hi) hi = lo;
      if (ring_count[k] != 0) begin
        reg_lo = ring[k][(ring_count[k] - 1) % WindowPackets];
        reg_lo = reg_lo > 0 ? reg_lo - 1 : 0;
      end else begin
        reg_lo = 0;
      end
      choice.delete();
      tries = 0;
    endfunction

    function void begin_try();
      reads.delete();
      unit_addr.delete();
      unit_data.delete();
      posted = 0;
      tries++;
    endfunction

    function int chosen(int i);
      return i < choice.size() ? choice[i] : 0;
    endfunction

    // Next combination of the reads' values; 0 when every one was tried
    function bit next_choice();
      if (tries >= MaxTries) return 0;
      while (choice.size() < reads.size()) choice.push_back(0);
      foreach (reads[i]) begin
        if (choice[i] + 1 < reads[i].low.size()) begin
          choice[i]++;
          return 1;
        end
        choice[i] = 0;
      end
      return 0;
    endfunction

    function logic [15:0] dtcm_read(logic [15:0] addr, int part, logic [15:0] stored,
                                    logic [15:0] stored_high);
      share_read item;
      int taken;
      if (part == 2 && reads.size() != 0 && reads[reads.size()-1].kind == ReadPair)
        return reads[reads.size()-1].high[chosen(reads.size() - 1)];
      item = new();
      item.kind = part == 1 ? ReadPair : ReadWord;
      item.addr = addr;
      item.add(stored, part == 1 ? stored_high : 16'h0000, "current value");
      window_values(item, int'(addr), part == 1, lo, hi);
      reads.push_back(item);
      taken = chosen(reads.size() - 1);
      if (taken >= item.low.size()) taken = 0;
      return item.low[taken];
    endfunction

    // One of count outcomes of a read outside the DTCM, the first being the model's own
    function int pick(int count, string what);
      share_read item;
      int choice_now;
      item = new();
      item.kind = ReadFixed;
      item.addr = 16'h0000;
      for (int i = 0; i < count; i++)
        item.add(16'(i), 16'h0000, i == 0 ? what : {what, ", a younger one"});
      reads.push_back(item);
      choice_now = chosen(reads.size() - 1);
      return choice_now < count ? choice_now : 0;
    endfunction

    function bit claims(logic [15:0] addr);
      return (addr >= MmrCoreId && addr <= MmrCoreId + 16'h000F) || addr == MmrDbCfg ||
          addr == MmrDbPend;
    endfunction

    function logic [15:0] unit_read(logic [15:0] addr);
      share_read item;
      int taken;
      item = new();
      item.kind = ReadFixed;
      item.addr = addr;
      if (addr == MmrCoreId) begin
        item.add(16'(core), 16'h0000, "CORE_ID");
      end else if (addr >= MmrDoorbell && addr < MmrDoorbell + 16'(cores)) begin
        item.add(latest(DoorbellKey + int'(addr) - int'(MmrDoorbell)), 16'h0000, "current value");
        window_values(item, DoorbellKey + int'(addr) - int'(MmrDoorbell), 0, reg_lo, hi);
      end else if (addr >= MmrSemaphore && addr < MmrSemaphore + 16'(Semaphores)) begin
        item.kind = ReadSemaphore;
        item.index = int'(addr) - int'(MmrSemaphore);
        if (sem_owner[item.index] == WriterNone) begin
          item.add(16'h0001, 16'h0000, "free semaphore acquired");
          if (sem_freed[item.index] >= reg_lo)
            item.add(16'h0000, 16'h0000, "semaphore freed in the read window");
          else item.add(16'h0000, 16'h0000, BesideAcquire);
        end else begin
          item.add(16'h0000, 16'h0000, "owned semaphore");
          if (sem_owner[item.index] != core && sem_since[item.index] >= reg_lo)
            item.add(16'h0001, 16'h0000, "acquired before the other core's acquire");
        end
      end else if (addr == MmrDbCfg) begin
        item.add(dbcfg[core], 16'h0000, "DBCFG");
      end else if (addr == MmrDbPend) begin
        item.add(16'h0000, 16'h0000, "doorbell not pending");
        item.add(16'h0001, 16'h0000, "doorbell pending");
      end else begin
        item.add(16'h0000, 16'h0000, "unlisted register");
      end
      reads.push_back(item);
      taken = chosen(reads.size() - 1);
      if (taken >= item.low.size()) taken = 0;
      return item.low[taken];
    endfunction

    function void unit_write(logic [15:0] addr, logic [15:0] data);
      unit_addr.push_back(addr);
      unit_data.push_back(data);
    endfunction

    function void ext_posted();
      posted = 1;
    endfunction

    // The packet matched with the current choices: its reads are judged, and its writes taken
    function void accept(hii_iss_rec rec);
      foreach (reads[i]) begin
        int taken;
        taken = chosen(i);
        if (taken != 0 || reads[i].kind == ReadSemaphore) begin
          count_rule(reads[i].rule[taken]);
          if (show && taken != 0)
            $display("share %0d: core %0d read [%04h] = %04h by rule: %s", now, core,
                     reads[i].addr, reads[i].low[taken], reads[i].rule[taken]);
        end
        if (reads[i].kind == ReadWord || reads[i].kind == ReadPair)
          if (reads[i].earliest[taken] > read_floor[core])
            read_floor[core] = reads[i].earliest[taken];
        if (reads[i].kind == ReadSemaphore && rec.fault == FaultNone) begin
          int unsigned s;
          s = reads[i].index;
          if (reads[i].low[taken] == 16'h0001) begin
            if (sem_owner[s] != WriterNone)
              error($sformatf("SEM[%0d] acquired by core %0d while owned by core %0d since %0d",
                              s, core, sem_owner[s], sem_since[s]));
            sem_owner[s] = core;
            sem_since[s] = now;
            sem_acquires[s]++;
            sem_taken[s][core] = now;
          end else if (reads[i].rule[taken] == BesideAcquire &&
                       (sem_late[s] || sem_late_end[s] + ContendSpan >= now)) begin
            count_rule("semaphore read 0 while its release waits for a write response");
          end else if (reads[i].rule[taken] == BesideAcquire) begin
            zero_sem.push_back(s);
            zero_core.push_back(core);
            zero_at.push_back(now);
          end
        end
      end
      if (rec.fault != FaultNone) return;
      foreach (unit_addr[i]) begin
        logic [15:0] addr;
        logic [15:0] data;
        addr = unit_addr[i];
        data = unit_data[i];
        if (addr >= MmrDoorbell && addr < MmrDoorbell + 16'(cores)) begin
          int k;
          k = int'(addr) - int'(MmrDoorbell);
          if (data[0] && !latest(DoorbellKey + k) [0]) dbell_rise[k] = now - 1;
          add_write(DoorbellKey + k, {15'h0000, data[0]}, now - 2, now - 1, core);
        end else if (addr >= MmrSemaphore && addr < MmrSemaphore + 16'(Semaphores)) begin
          int unsigned s;
          s = int'(addr) - int'(MmrSemaphore);
          if (sem_owner[s] == core) begin
            sem_owner[s] = WriterNone;
            sem_freed[s] = now;
            count_rule("semaphore freed by its owner");
            if (posted) begin
              sem_late[s] = 1;
              sem_late_core[s] = core;
              sem_late_end[s] = now;
            end
          end else begin
            count_rule("semaphore write by a core not owning it ignored");
          end
        end else if (addr == MmrDbCfg) begin
          dbcfg[core] = data;
        end
      end
      groups++;
      foreach (rec.mem_addr[i])
      if (int'(rec.mem_addr[i]) < int'(dtcm_words))
        core_store(core, int'(rec.mem_addr[i]), rec.mem_data[i], now, groups);
    endfunction

    // Every retired packet of core k, also a faulted one or an entry
    function void retired(int k, longint unsigned at, bit entry);
      ring[k][ring_count[k]%WindowPackets] = at;
      ring_count[k]++;
      if (entry) entry_at[k] = at;
      foreach (sem_late[s]) begin
        if (sem_late[s] && sem_late_core[s] == k && at > sem_late_end[s]) begin
          sem_late[s] = 0;
          sem_late_end[s] = at;
        end
      end
      settle_zero_reads(at);
    endfunction

    // A free semaphore that read 0 was taken by the other core, or the other core took an entry
    // that may have flushed its acquire, within ContendSpan cycles of the read
    function void settle_zero_reads(longint unsigned at);
      for (int i = 0; i < zero_sem.size();) begin
        bit near;
        near = 0;
        for (int k = 0; k < int'(cores); k++) begin
          if (k == zero_core[i]) continue;
          if (sem_taken[zero_sem[i]][k] + ContendSpan >= zero_at[i] &&
              sem_taken[zero_sem[i]][k] != 0)
            near = 1;
          if (entry_at[k] + ContendSpan >= zero_at[i] && entry_at[k] != 0) near = 1;
        end
        if (near) begin
          zero_sem.delete(i);
          zero_core.delete(i);
          zero_at.delete(i);
        end else if (at > zero_at[i] + ContendSpan) begin
          core = zero_core[i];
          error($sformatf("SEM[%0d] read 0 by core %0d in cycle %0d while free, %s", zero_sem[i],
                          zero_core[i], zero_at[i],
                          "with no acquire or entry of the other core near"));
          zero_sem.delete(i);
          zero_core.delete(i);
          zero_at.delete(i);
        end else begin
          i++;
        end
      end
    endfunction

    // An entry of core k through the doorbell slot: the doorbell enabled, and for an edge
    // doorbell a rise written after the last entry and early enough to be seen
    function string doorbell_entry(int k, longint unsigned at);
      share_write_t list[$];
      bit seen;
      core = k;
      now = at;
      if (!dbcfg[k][0])
        return $sformatf(" doorbell entry of core %0d with DBCFG %04h;", k, dbcfg[k]);
      if (dbcfg[k][1]) begin
        if (dbell_rise[k] == 0 || dbell_rise[k] <= dbell_entry[k] ||
            dbell_rise[k] + DoorbellEarly > at)
          return $sformatf(" doorbell entry of core %0d with no rise of DBELL[%0d] since %0d;", k,
                           k, dbell_entry[k]);
      end else begin
        writes_of(DoorbellKey + k, list);
        seen = 0;
        for (longint unsigned t = at > DoorbellLate ? at - DoorbellLate : 0;
             t + DoorbellEarly <= at; t++)
          foreach (list[i]) if (list[i].value[0] && possible(list, i, t)) seen = 1;
        if (!seen) return $sformatf(" doorbell entry of core %0d with DBELL[%0d] low;", k, k);
      end
      dbell_entry[k] = at;
      dbell_entries[k]++;
      return "";
    endfunction

    function void summary();
      foreach (rule_count[why])
        $display("share rule: %0d reads or writes, %s", rule_count[why], why);
      for (int s = 0; s < int'(Semaphores); s++)
        if (sem_acquires[s] != 0) $display("share SEM[%0d]: %0d acquires", s, sem_acquires[s]);
      for (int k = 0; k < int'(cores); k++)
        if (dbell_entries[k] != 0)
          $display("share core %0d: %0d doorbell entries", k, dbell_entries[k]);
    endfunction
  endclass

  // The model's port into the shared state, one per core
  class tb_share_port extends hii_share_port;
    tb_share env;
    int core;
    hii_iss model;

    function new(tb_share env_i, int core_i, hii_iss model_i);
      env = env_i;
      core = core_i;
      model = model_i;
    endfunction

    virtual function logic [15:0] dtcm_read(logic [15:0] addr, int part, logic [15:0] stored);
      logic [15:0] high;
      high = 16'h0000;
      if (part == 1 && int'(addr) + 1 < int'(env.dtcm_words)) high = model.get_mem(int'(addr) + 1);
      return env.dtcm_read(addr, part, stored, high);
    endfunction

    virtual function bit claims(logic [15:0] addr);
      return env.cores > 1 && env.claims(addr);
    endfunction

    virtual function logic [15:0] unit_read(logic [15:0] addr);
      return env.unit_read(addr);
    endfunction

    virtual function void unit_write(logic [15:0] addr, logic [15:0] data);
      env.unit_write(addr, data);
    endfunction

    virtual function void ext_posted();
      env.ext_posted();
    endfunction
  endclass

  // Set by a bench that checks the shared DTCM, null otherwise
  tb_share share_env;

endpackage
