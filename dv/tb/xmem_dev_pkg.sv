// Devices behind the external data window: memory, a START and RESULT pair and two FIFOs.
package xmem_dev_pkg;

  import hii_iss_pkg::*;
  import axi_mem_hook_pkg::*;
  import tb_share_pkg::*;
  import xmem_fifo_pkg::*;

  // ---------------------------------------------------------------------------
  // ADDRESSES (AXI byte addresses)
  // ---------------------------------------------------------------------------
  // The window reaches 0x4000_0000 to 0xBFFF_FFFE. The devices serve the lower half (XPAGE
  // below 0x8000); the upper half is the program memory of the memory model.
  localparam logic [31:0] WindowFirst = 32'h4000_0000;
  localparam logic [31:0] WindowLast = 32'h7FFF_FFFF;

  // Registers at XPAGE 0x0100: START at window word 0xC000, RESULT at 0xC004, FIFO A at
  // 0xC008 and FIFO B at 0xC00C. Each is 32 bits wide, and its upper four bytes read zero.
  localparam logic [15:0] DevPage = 16'h0100;
  localparam logic [31:0] DevBase = 32'h4080_0000;
  localparam logic [31:0] DevLast = DevBase + 32'd31;
  localparam int unsigned RegStart = 0;
  localparam int unsigned RegResult = 1;
  localparam int unsigned RegFifoA = 2;
  localparam int unsigned RegFifoB = 3;

  // ---------------------------------------------------------------------------
  // DEVICE BEHAVIOUR
  // ---------------------------------------------------------------------------
  // One instance answers the bus and another serves the reference model; each sees the
  // accesses that reach it and nothing else.
  class xmem_dev extends hii_ext_data;
    logic [31:0] start_value;
    int unsigned pops[2];
    int unsigned result_reads;
    int unsigned start_writes;
    xmem_fifo fifo_dev;  // FIFO words of a program's own, if it names any

    logic [31:0] saved_start;
    int unsigned saved_pops[2];
    int unsigned saved_result_reads;
    int unsigned saved_start_writes;

    function new();
      start_value = 32'h0000_0000;
      pops = '{0, 0};
      result_reads = 0;
      start_writes = 0;
    endfunction

    static function bit is_device(logic [31:0] addr);
      return addr >= DevBase && addr <= DevLast;
    endfunction

    static function logic [31:0] result_of(logic [31:0] start);
      return {start[15:0], start[31:16]} ^ 32'h5A5A_C3C3;
    endfunction

    static function logic [31:0] fifo_element(int unsigned fifo, int unsigned index);
      if (fifo == 0) return 32'hA000_0000 + 32'(index) * 32'h0001_0003;
      return 32'hB000_0000 + 32'(index) * 32'h0001_0005;
    endfunction

    // Words never written read a hash of their address
    virtual function logic [15:0] initial_word(logic [31:0] addr);
      longint unsigned value;
      value = (64'(addr) + 64'h1234_5678) * 64'h9E37_79B9_7F4A_7C15;
      value ^= value >> 31;
      return value[15:0];
    endfunction

    // A register access reads or writes the halves of the 32-bit register under its bytes
    virtual function logic [31:0] load(logic [31:0] addr, bit wide);
      logic [31:0] value;
      int unsigned index;
      if (fifo_dev != null && fifo_dev.claims(addr)) return fifo_dev.load(addr, wide);
      if (!is_device(addr)) return super.load(addr, wide);
      index = int'((addr - DevBase) >> 3);
      if (addr[2]) return 32'h0000_0000;
      case (index)
        RegStart: value = start_value;
        RegResult: begin
          value = result_of(start_value);
          result_reads++;
        end
        default: begin
          value = fifo_element(index - RegFifoA, pops[index-RegFifoA]);
          pops[index-RegFifoA]++;
        end
      endcase
      if (wide) return value;
      return addr[1] ? {16'h0000, value[31:16]} : {16'h0000, value[15:0]};
    endfunction

    virtual function void store(logic [31:0] addr, bit wide, logic [31:0] data);
      if (fifo_dev != null && fifo_dev.claims(addr)) return;
      if (!is_device(addr)) begin
        super.store(addr, wide, data);
        return;
      end
      if (addr[2] || ((addr - DevBase) >> 3) != RegStart) return;
      start_writes++;
      if (wide) start_value = data;
      else if (addr[1]) start_value[31:16] = data[15:0];
      else start_value[15:0] = data[15:0];
    endfunction

    virtual function void checkpoint();
      saved_start = start_value;
      saved_pops = pops;
      saved_result_reads = result_reads;
      saved_start_writes = start_writes;
      if (fifo_dev != null) fifo_dev.checkpoint();
    endfunction

    virtual function void rollback();
      start_value = saved_start;
      pops = saved_pops;
      result_reads = saved_result_reads;
      start_writes = saved_start_writes;
      if (fifo_dev != null) fifo_dev.rollback();
    endfunction

    // The state of another instance, after a reset cut off accesses in flight
    function void copy_state(xmem_dev other);
      start_value = other.start_value;
      pops = other.pops;
      result_reads = other.result_reads;
      start_writes = other.start_writes;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // LOADS ON THE BUS
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [31:0]     addr;
    logic [2:0]      size;
    logic [2:0]      prot;
    logic [3:0]      cache;
    longint unsigned valid_cycle;  // first cycle of ARVALID
    int unsigned     element;      // FIFO element the device returned
    bit              has_element;  // the device answered the read address
    bit              kept;         // its packet was flushed by an entry
    int unsigned     level;        // entries in progress when it was kept
  } bus_load_t;

  // Read addresses of loads that no retired packet has taken yet. The read in flight of a
  // packet that an entry flushed is kept for the replay of that packet after the matching reti,
  // so the replay is paired with the read the device saw first, and the handler's loads with
  // later reads. The first packet of the entry's depth to retire after that reti ends the kept
  // reads: they are the replay's, or the device read them for nothing.
  class xmem_load_log;
    bus_load_t loads[$];
    bus_load_t claimed[$];  // taken by the model in the packet it steps
    int unsigned depth;  // entries not yet returned
    int unsigned kept_count;
    bit armed;  // a reti returned to depth and no packet there has retired since
    bit replay_taken;  // the packet being stepped took a kept read
    int unsigned dropped_count;
    int unsigned dropped_pops[2];
    int unsigned dropped_results;

    function new();
      depth = 0;
      kept_count = 0;
      armed = 0;
      replay_taken = 0;
      dropped_count = 0;
      dropped_pops = '{0, 0};
      dropped_results = 0;
    endfunction

    function bit take(logic [31:0] addr, output bus_load_t load);
      foreach (loads[i]) begin
        if (armed && loads[i].kept && loads[i].level == depth && loads[i].addr == addr) begin
          load = loads[i];
          loads.delete(i);
          replay_taken = 1;
          return 1;
        end
      end
      foreach (loads[i]) begin
        if (!loads[i].kept && loads[i].addr == addr) begin
          load = loads[i];
          loads.delete(i);
          return 1;
        end
      end
      return 0;
    endfunction

    // Only the read in flight is kept. An older read of the flushed packet was answered, and
    // its replay reads that word again.
    function void entry();
      int newest;
      newest = -1;
      foreach (loads[i]) if (!loads[i].kept) newest = i;
      for (int i = loads.size() - 1; i >= 0; i--) begin
        if (loads[i].kept) continue;
        if (i == newest) begin
          loads[i].kept  = 1;
          loads[i].level = depth;
          kept_count++;
        end else begin
          drop(loads[i].addr);
          loads.delete(i);
        end
      end
      depth++;
    endfunction

    function void reti();
      if (depth != 0) depth--;
      armed = 1;
    endfunction

    // A packet retired: an armed kept read of its depth is no longer anyone's
    function void retired(bit committed);
      if (armed && (committed || replay_taken)) begin
        for (int i = loads.size() - 1; i >= 0; i--) begin
          if (loads[i].kept && loads[i].level == depth) begin
            drop(loads[i].addr);
            loads.delete(i);
          end
        end
        armed = 0;
      end
      replay_taken = 0;
    endfunction

    function void drop(logic [31:0] addr);
      int unsigned index;
      dropped_count++;
      if (!xmem_dev::is_device(addr) || addr[2]) return;
      index = int'((addr - DevBase) >> 3);
      if (index == RegResult) dropped_results++;
      else if (index >= RegFifoA) dropped_pops[index-RegFifoA]++;
    endfunction
  endclass

  // The reference model's devices: a FIFO load returns the element of the bus read it is
  // paired with, so a double pop or a response given to the wrong load shows as a value
  class xmem_model_dev extends xmem_dev;
    xmem_load_log log;

    function new(xmem_load_log log_i);
      super.new();
      log = log_i;
    endfunction

    virtual function logic [31:0] load(logic [31:0] addr, bit wide);
      bus_load_t bus_load;
      int unsigned fifo;
      logic [31:0] value;
      if (!is_device(addr) || addr[2] || ((addr - DevBase) >> 3) < RegFifoA)
        return super.load(addr, wide);
      fifo = int'((addr - DevBase) >> 3) - RegFifoA;
      if (log.take(addr, bus_load)) begin
        log.claimed.push_back(bus_load);
        value = fifo_element(fifo, bus_load.element);
      end else begin
        value = fifo_element(fifo, pops[fifo]);
      end
      pops[fifo]++;
      if (wide) return value;
      return addr[1] ? {16'h0000, value[31:16]} : {16'h0000, value[15:0]};
    endfunction

    virtual function void checkpoint();
      super.checkpoint();
      log.claimed.delete();
      log.replay_taken = 0;
    endfunction

    virtual function void rollback();
      super.rollback();
      while (log.claimed.size() != 0) log.loads.push_front(log.claimed.pop_back());
      log.replay_taken = 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // BUS SIDE
  // ---------------------------------------------------------------------------
  // Serves the window range of the memory model on 64-bit beats
  class xmem_bus_dev extends axi_mem_hook;
    xmem_dev dev;
    int unsigned elements[$];  // FIFO element of each device read, in order
    int unsigned last_fifo[$];  // FIFO of each of those reads, 2 for the other registers

    function new();
      dev = new();
    endfunction

    virtual function bit claims(logic [31:0] addr);
      return addr >= WindowFirst && addr <= WindowLast;
    endfunction

    // Sizes other than 1 and 2 are the monitor's error; they are served as 16-bit reads
    virtual function logic [63:0] read(logic [31:0] addr, logic [2:0] size);
      logic [31:0] value;
      if (xmem_dev::is_device(addr)) begin
        int unsigned index;
        index = int'((addr - DevBase) >> 3);
        elements.push_back(index >= RegFifoA && !addr[2] ? dev.pops[index-RegFifoA] : 0);
        last_fifo.push_back(index >= RegFifoA && !addr[2] ? index - RegFifoA : 2);
      end
      if (size == 3'd2) begin
        value = dev.load(addr & ~32'd3, 1);
        return 64'(value) << (32 * int'(addr[2]));
      end
      value = dev.load(addr & ~32'd1, 0);
      return 64'(value[15:0]) << (16 * int'(addr[2:1]));
    endfunction

    // Full 32-bit lanes are one wide store, full 16-bit lanes one narrow store each
    virtual function void write(logic [31:0] addr, logic [63:0] data, logic [7:0] strb);
      logic [31:0] base;
      base = addr & ~32'd7;
      for (int j = 0; j < 2; j++) begin
        if (strb[4*j+:4] == 4'hF) begin
          dev.store(base + 32'(4 * j), 1, data[32*j+:32]);
          continue;
        end
        for (int h = 2 * j; h < 2 * j + 2; h++)
        if (strb[2*h+:2] == 2'b11) dev.store(base + 32'(2 * h), 0, {16'h0000, data[16*h+:16]});
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // ANOTHER CORE OF THE CLUSTER
  // ---------------------------------------------------------------------------
  // Core 1's model shares core 0's memory and START and RESULT pair. Its FIFO loads take the
  // elements that the bus gave core 1's reads. A kept answer makes the replay take an older
  // element than a handler's load, so any element not yet taken may be the load's, and the
  // shared reference tries each in turn.
  class xmem_peer_dev extends hii_ext_data;
    xmem_dev shared;
    tb_share env;
    int unsigned elements[2][$];  // FIFO elements read on the bus for this core, not taken
    int unsigned taken_fifo[$];
    int unsigned taken_element[$];
    int unsigned taken_slot[$];
    int unsigned missing;  // FIFO loads of this core with no read on the bus

    function new(xmem_dev shared_i, tb_share env_i);
      shared = shared_i;
      env = env_i;
      missing = 0;
    endfunction

    virtual function logic [15:0] initial_word(logic [31:0] addr);
      return shared.initial_word(addr);
    endfunction

    virtual function logic [31:0] load(logic [31:0] addr, bit wide);
      int unsigned fifo;
      int slot;
      logic [31:0] value;
      if (!xmem_dev::is_device(addr) || addr[2] || ((addr - DevBase) >> 3) < RegFifoA)
        return shared.load(addr, wide);
      fifo = int'((addr - DevBase) >> 3) - RegFifoA;
      if (elements[fifo].size() == 0) begin
        missing++;
        return 32'hDEAD_DEAD;
      end
      slot = env.pick(elements[fifo].size(), "FIFO element read on the bus for this core");
      taken_fifo.push_back(fifo);
      taken_element.push_back(elements[fifo][slot]);
      taken_slot.push_back(slot);
      value = xmem_dev::fifo_element(fifo, elements[fifo][slot]);
      elements[fifo].delete(slot);
      shared.pops[fifo]++;
      if (wide) return value;
      return addr[1] ? {16'h0000, value[31:16]} : {16'h0000, value[15:0]};
    endfunction

    virtual function void store(logic [31:0] addr, bit wide, logic [31:0] data);
      shared.store(addr, wide, data);
    endfunction

    // A program's FIFO words are served by core 0's model instance to whichever core loads them
    virtual function void checkpoint();
      taken_fifo.delete();
      taken_element.delete();
      taken_slot.delete();
      if (shared.fifo_dev != null) shared.fifo_dev.checkpoint();
    endfunction

    virtual function void rollback();
      if (shared.fifo_dev != null) shared.fifo_dev.rollback();
      while (taken_fifo.size() != 0) begin
        int unsigned fifo;
        fifo = taken_fifo.pop_back();
        elements[fifo].insert(taken_slot.pop_back(), taken_element.pop_back());
        shared.pops[fifo]--;
      end
    endfunction
  endclass

endpackage
