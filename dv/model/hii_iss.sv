package hii_iss_pkg;

  import hii_pkg::*;

  // ---------------------------------------------------------------------------
  // REGISTER TABLE
  // ---------------------------------------------------------------------------
  function automatic bit reg_exists(logic [5:0] idx);
    /*verilator no_inline_task*/
    return (idx <= 6'h2A) || (idx >= 6'h30 && idx <= 6'h38);
  endfunction

  function automatic int reg_width(logic [5:0] idx);
    /*verilator no_inline_task*/
    if (idx <= 6'h03) return 40;
    if (idx == RegReta || (idx >= RegRsa0 && idx <= RegRea1) || idx == RegVbr) return 24;
    if (idx == RegRptc) return 8;
    if (reg_exists(idx)) return 16;
    return 0;
  endfunction

  // Bits that hold state
  function automatic logic [39:0] reg_mask(logic [5:0] idx);
    /*verilator no_inline_task*/
    case (idx)
      RegSt0: return 40'(St0WriteMask);
      RegSt1: return 40'(St1WriteMask);
      RegSt2: return 40'(St2WriteMask);
      RegVbr: return 40'hFF_FFF8;
      default: begin
        int w = reg_width(idx);
        if (w == 0) return '0;
        if (w == 40) return '1;
        return (40'd1 << w) - 40'd1;
      end
    endcase
  endfunction

  function automatic string reg_name(logic [5:0] idx);
    /*verilator no_inline_task*/
    case (idx) inside
      [6'h00 : 6'h03]: return $sformatf("a%0d", idx);
      [6'h04 : 6'h07]: return $sformatf("t%0d", idx - 6'h04);
      [6'h08 : 6'h0F]: return $sformatf("r%0d", idx - 6'h08);
      6'h10: return "c";
      6'h11: return "sp";
      6'h12: return "ssp";
      6'h13: return "trn0";
      6'h14: return "trn1";
      6'h15: return "st0";
      6'h16: return "st1";
      6'h17: return "st2";
      6'h18: return "reta";
      6'h19: return "cfct";
      6'h1A: return "brc0";
      6'h1B: return "brc1";
      6'h1C: return "rsa0";
      6'h1D: return "rea0";
      6'h1E: return "rsa1";
      6'h1F: return "rea1";
      [6'h20 : 6'h27]: return $sformatf("bk%0d", idx - 6'h20);
      6'h28: return "bkc";
      6'h29: return "vbr";
      6'h2A: return "rptc";
      [6'h30 : 6'h37]: return $sformatf("bsa%0d", idx - 6'h30);
      6'h38: return "bsac";
      default: return $sformatf("reg%02h", idx);
    endcase
  endfunction

  // Wide registers move as 32 bits through push and pop
  function automatic bit reg_wide(logic [5:0] idx);
    return reg_width(idx) > 16;
  endfunction

  // AU register number to register index
  function automatic logic [5:0] au_reg(logic [3:0] number);
    if (number <= 4'd7) return 6'h08 + 6'(number);
    if (number <= 4'd11) return 6'h04 + 6'(number - 4'd8);
    if (number == AuC) return RegC;
    return RegSp;
  endfunction

  // ---------------------------------------------------------------------------
  // EXPECTED RECORD OF ONE PACKET
  // ---------------------------------------------------------------------------
  class hii_iss_rec;
    logic        [23:0] pc;
    int unsigned        len;
    bit                 entry;
    bit                 user;
    fault_e             fault;
    bit                 halt;  // unconditional branch to itself
    bit                 release_nmi;   // a committed reti whose cfct names an NMI entry
    bit                 release_line;  // a committed reti whose cfct names a line entry
    logic        [ 5:0] reg_idx                                 [$];
    logic        [39:0] reg_val                                 [$];
    logic        [15:0] mem_addr                                [$];
    logic        [15:0] mem_data                                [$];

    function string sprint();
      string text;
      text = $sformatf("pc=%06h len=%0d entry=%0b user=%0b fault=%0d", pc, len, entry, user, fault);
      foreach (reg_idx[i]) text = {text, $sformatf(" %s=%010h", reg_name(reg_idx[i]), reg_val[i])};
      foreach (mem_addr[i]) text = {text, $sformatf(" [%04h]=%04h", mem_addr[i], mem_data[i])};
      return text;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // STATIC INFORMATION OF ONE INSTRUCTION (pairing and legality)
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          legal;
    bit          priv;       // supervisor-only in the current mode
    int          len;
    bit          pbit;
    logic [6:0]  op;
    bit          pairable;
    bit flow;                // never second in a packet
    bit          no_repeat;  // branch, call, return, repeat, idle, trap, isync
    int          mac;
    int          alu;
    int          sh;
    int          au;
    int          ad;
    int          mv;         // memory-move path: mov Xmem, Ymem and the memory bit operations
    int          rd;
    int          coef;
    int          wr;
    logic [63:0] wregs;
    logic [7:0]  wflags;
  } info_t;

  localparam int unsigned FlagTc1 = 0;
  localparam int unsigned FlagC = 2;

  // Entry kind in cfct, written only by an entry
  localparam int unsigned CfctNmiEntry = 11;
  localparam int unsigned CfctLineEntry = 12;

  // MPU_ATTR fields
  localparam int unsigned MpuAttrEnable = 15;
  localparam int unsigned MpuAttrData = 14;
  localparam int unsigned MpuAttrSr = 5;
  localparam int unsigned MpuAttrSw = 4;
  localparam int unsigned MpuAttrSx = 3;
  localparam int unsigned MpuAttrUr = 2;
  localparam int unsigned MpuAttrUw = 1;
  localparam int unsigned MpuAttrUx = 0;
  localparam logic [15:0] MpuAttrMask = 16'hC03F;
  localparam logic [15:0] MpuBlockLast = 16'h81FF;

  // Outcome of an MPU check
  typedef enum int {
    MpuAllow,
    MpuDeny,
    MpuBadParity  // a region the check read has bad parity
  } mpu_outcome_e;

  // Ranks of the faults of one packet: decode faults above every data fault, and among the
  // data faults an address outside every region, a window store to ssp or vbr, an MPU region
  // with bad parity, the MPU with reads before writes, a load bus error or a load while XPAGE
  // has bad parity, and last a store posted while XPAGE has bad parity
  localparam int RankDecode = 7;
  localparam int RankMpuParity = 4;
  localparam int RankXpageLoad = 1;
  localparam int RankXpageStore = 0;

  // ---------------------------------------------------------------------------
  // INSTRUCTION-SET MODEL
  // ---------------------------------------------------------------------------
  // ---------------------------------------------------------------------------
  // EXTERNAL DATA BEHIND THE WINDOW
  // ---------------------------------------------------------------------------
  localparam logic [31:0] ExtAxiBase = 32'h4000_0000;
  localparam logic [15:0] XpageAddr = 16'h8300;

  // One load or posted store through the window
  typedef struct {
    logic [31:0] addr;   // AXI byte address
    bit          wide;
    logic [31:0] data;   // store data, or the data the load returns
    bit          user;
    bit          error;  // answered with an error response
  } ext_access_t;

  // Plain word memory by AXI address; the testbench installs a subclass with its devices
  class hii_ext_data;
    logic [15:0] words[int unsigned];  // by AXI byte address / 2
    logic [31:0] error_first[$];
    logic [31:0] error_last[$];

    function void add_error_range(logic [31:0] first, logic [31:0] last);
      error_first.push_back(first);
      error_last.push_back(last);
    endfunction

    function bit error_at(logic [31:0] addr, int unsigned bytes);
      foreach (error_first[i])
      if (addr <= error_last[i] && addr + bytes - 1 >= error_first[i]) return 1;
      return 0;
    endfunction

    virtual function logic [15:0] initial_word(logic [31:0] addr);
      return 16'h0000;
    endfunction

    function logic [15:0] peek_word(logic [31:0] addr);
      if (words.exists(int'(addr >> 1))) return words[int'(addr>>1)];
      return initial_word(addr & ~32'd1);
    endfunction

    // A load that reached the device, bits 15:0 from addr and bits 31:16 from addr + 2
    virtual function logic [31:0] load(logic [31:0] addr, bit wide);
      return {wide ? peek_word(addr + 32'd2) : 16'h0000, peek_word(addr)};
    endfunction

    virtual function void store(logic [31:0] addr, bit wide, logic [31:0] data);
      words[int'(addr>>1)] = data[15:0];
      if (wide) words[int'(addr>>1)+1] = data[31:16];
    endfunction

    // Device state around a packet that can still fault
    virtual function void checkpoint();
    endfunction

    virtual function void rollback();
    endfunction
  endclass

  // Reads and cluster registers shared with another core, installed by a cluster testbench.
  // Without one the model reads its own DTCM array and unit registers.
  class hii_share_port;
    virtual function logic [15:0] dtcm_read(logic [15:0] addr, int part, logic [15:0] stored);
      return stored;
    endfunction

    virtual function bit claims(logic [15:0] addr);
      return 0;
    endfunction

    virtual function logic [15:0] unit_read(logic [15:0] addr);
      return 16'h0000;
    endfunction

    virtual function void unit_write(logic [15:0] addr, logic [15:0] data);
    endfunction

    // the packet posts an external store, after its unit writes
    virtual function void ext_posted();
    endfunction
  endclass

  class hii_iss;

    int unsigned itcm_bytes;
    int unsigned dtcm_words;

    logic [7:0] prog[];
    logic [7:0] ext_prog[int unsigned];  // external program bytes, 0 where not loaded
    bit ext_error[int unsigned];  // external bytes whose refill answers with an error
    bit itcm_bad[int unsigned];  // ITCM words that hold an uncorrectable code
    logic [15:0] dmem[];

    // ARCHITECTURAL STATE
    logic [39:0] regs[64];
    logic [23:0] pc;
    bit rpt_active;
    bit level_active[2];
    logic [15:0] mpu_words[MpuRegions*4];  // MPU_LO, MPU_HI, MPU_EXT, MPU_ATTR of each region
    bit mpu_bad[MpuRegions*4];  // the register's stored bits and parity disagree
    bit xpage_bad;

    // pending entry after a faulting packet or trap
    bit entry_pending;
    int unsigned entry_slot;
    logic [23:0] entry_return;

    // fault of an upset that the model cannot see, taken by the next packet
    fault_e forced_fault;

    // EXTERNAL WINDOW
    hii_ext_data ext;
    hii_share_port share;
    int pair_part;  // 1 and 2 while the low and high word of a 32-bit operand are read
    logic [15:0] xpage;
    ext_access_t ext_loads[$];  // accesses of the last packet, in execution order
    ext_access_t ext_stores[$];
    // error unit registers that bus errors of the window and ITCM fetch faults reach
    logic [15:0] fe_status;
    logic [15:0] fe_addr_lo;
    logic [15:0] fe_addr_hi;
    logic [15:0] cnt_axi;
    logic [15:0] cnt_itcm_u;
    logic [15:0] nmi_status;

    // PACKET SCRATCH
    fault_e pf;
    int pf_rank;
    bit pkt_user;
    logic [23:0] pkt_pc;
    int unsigned pkt_len;
    int fetch_ecc_word;  // ITCM word of the packet's fetch fault, -1 without one
    logic [5:0] wr_idx[$];
    logic [39:0] wr_val[$];
    logic [5:0] step_idx[$];  // pointer steps, committed after the other register writes
    logic [39:0] step_val[$];
    logic [15:0] mw_addr[$];
    logic [15:0] mw_data[$];
    // registers as the packet's window stores see them: the state before the packet
    logic [39:0] window_regs[64];
    logic [7:0] flag_mask;
    logic [7:0] flag_val;
    bit flow_taken;
    logic [23:0] flow_target;
    bit new_rpt;
    bit new_level[2];
    bit restore_repeat;
    logic [15:0] restore_cfct;
    bit clear_repeat;
    bit trap_taken;
    bit halt;
    logic [63:0] dst_regs;
    logic [7:0] dst_flags;

    function new(int unsigned itcm_bytes_i = 32768, int unsigned dtcm_words_i = 32768);
      itcm_bytes = itcm_bytes_i;
      dtcm_words = dtcm_words_i;
      prog = new[itcm_bytes];
      dmem = new[dtcm_words];
      ext = new();
      reset();
    endfunction

    function void reset();
      foreach (prog[i]) prog[i] = 8'h00;
      foreach (dmem[i]) dmem[i] = 16'h0000;
      foreach (regs[i]) regs[i] = '0;
      regs[RegSt1] = 40'(St1ResetValue);
      pc = '0;
      rpt_active = 0;
      level_active[0] = 0;
      level_active[1] = 0;
      foreach (mpu_words[i]) mpu_words[i] = 16'h0000;
      foreach (mpu_bad[i]) mpu_bad[i] = 0;
      xpage_bad = 0;
      entry_pending = 0;
      forced_fault = FaultNone;
      pair_part = 0;
      xpage = 16'h0000;
      ext_loads.delete();
      ext_stores.delete();
      fe_status = 16'h0000;
      fe_addr_lo = 16'h0000;
      fe_addr_hi = 16'h0000;
      cnt_axi = 16'h0000;
      cnt_itcm_u = 16'h0000;
      nmi_status = 16'h0000;
    endfunction

    // The next packet (not an entry) faults with this slot unless an earlier check faults it
    function void force_fault(fault_e slot);
      forced_fault = slot;
    endfunction

    function void set_pc(logic [23:0] value);
      pc = value;
    endfunction

    function void load_byte(int unsigned addr, logic [7:0] value);
      if (addr < itcm_bytes) prog[addr] = value;
      else if (addr >= ExtProgBase) ext_prog[addr] = value;
    endfunction

    // A packet that uses this external byte faults with a fetch bus error
    function void mark_fetch_error(int unsigned addr);
      if (addr >= ExtProgBase) ext_error[addr] = 1;
    endfunction

    // A packet that uses a byte of this ITCM word faults with slot 9
    function void mark_itcm_uncorrectable(int unsigned word);
      itcm_bad[word] = 1;
    endfunction

    function void load_word(int unsigned addr, logic [15:0] value);
      if (addr < dtcm_words) dmem[addr] = value;
    endfunction

    function logic [39:0] get_reg(logic [5:0] idx);
      return regs[idx];
    endfunction

    function logic [15:0] get_mem(int unsigned addr);
      return (addr < dtcm_words) ? dmem[addr] : 16'h0000;
    endfunction

    // -------------------------------------------------------------------------
    // MODES AND SMALL HELPERS
    // -------------------------------------------------------------------------
    function bit st1_bit(int unsigned pos);
      return regs[RegSt1][pos];
    endfunction

    function bit user_mode();
      return regs[RegSt1][St1Um];
    endfunction

    static function longint sx40(logic [39:0] v);
      return longint'($signed(v));
    endfunction

    static function longint sx16(logic [15:0] v);
      return longint'($signed(v));
    endfunction

    // 16-bit operand into the DU
    function logic [39:0] ext16(logic [15:0] v);
      if (st1_bit(St1Sxmd)) return 40'($signed(v));
      return 40'(v);
    endfunction

    // Value written into register idx, from a source of the given width
    function logic [39:0] extend_for(logic [5:0] idx, logic [39:0] v, int width);
      logic [39:0] low_mask;
      if (width < 40) begin
        low_mask = (40'd1 << width) - 40'd1;
        v = v & low_mask;
        if (idx <= 6'h03 && st1_bit(St1Sxmd) && v[width-1]) v = v | ~low_mask;
      end
      return v;
    endfunction

    // -------------------------------------------------------------------------
    // MPU
    // -------------------------------------------------------------------------
    // The highest-numbered enabled region of the space that holds the address decides, and
    // an address outside every region is allowed for supervisor and denied for user
    function bit mpu_permits(logic [23:0] addr, bit data_space, bit user, mpu_access_e access);
      return mpu_check(addr, data_space, user, access) == MpuAllow;
    endfunction

    function bit mpu_region_bad(int r);
      return mpu_bad[4*r] || mpu_bad[4*r+1] || mpu_bad[4*r+2] || mpu_bad[4*r+3];
    endfunction

    // Every region the check reads counts for parity, whether or not it decides
    function mpu_outcome_e mpu_check(logic [23:0] addr, bit data_space, bit user,
                                     mpu_access_e access);
      logic [15:0] attr;
      logic [23:0] first, last, at;
      bit permit;
      bit bad;
      permit = !user;
      bad = 0;
      at = data_space ? {8'h00, addr[15:0]} : addr;
      for (int r = 0; r < int'(MpuRegions); r++) begin
        attr = mpu_words[4*r+3];
        if (!attr[MpuAttrEnable] || attr[MpuAttrData] != data_space) continue;
        first = {mpu_words[4*r+2][7:0], mpu_words[4*r]};
        last  = {mpu_words[4*r+2][15:8], mpu_words[4*r+1]};
        if (data_space) begin
          first[23:16] = 8'h00;
          last[23:16]  = 8'h00;
        end
        if (at < first || at > last) continue;
        // supervisor checks pass over a region with bad parity as if it were disabled
        if (mpu_region_bad(r)) begin
          if (!user) continue;
          bad = 1;
        end
        case (access)
          MpuRead:  permit = user ? attr[MpuAttrUr] : attr[MpuAttrSr];
          MpuWrite: permit = user ? attr[MpuAttrUw] : attr[MpuAttrSw];
          default:  permit = user ? attr[MpuAttrUx] : attr[MpuAttrSx];
        endcase
      end
      if (bad) return MpuBadParity;
      return permit ? MpuAllow : MpuDeny;
    endfunction

    static function bit mpu_window(logic [15:0] addr);
      return addr >= MmrMpuBase && addr < MmrMpuBase + 16'(4 * MpuRegions);
    endfunction

    // The MPU block, which no region covers
    static function bit mpu_block(logic [15:0] addr);
      return addr >= MmrMpuBase && addr <= MpuBlockLast;
    endfunction

    function logic [15:0] mpu_read(logic [15:0] addr);
      logic [15:0] value;
      value = mpu_words[5'(addr-MmrMpuBase)];
      if (addr[1:0] == 2'd3) value = value & MpuAttrMask;
      return value;
    endfunction

    // MPU register write by the AXI slave or debug, which have supervisor rights. Every write
    // stores fresh parity.
    function void port_write(logic [15:0] addr, logic [15:0] data);
      if (!mpu_window(addr)) return;
      mpu_words[5'(addr-MmrMpuBase)] = data;
      mpu_bad[5'(addr-MmrMpuBase)] = 0;
    endfunction

    // Upset of a configuration register (an MPU register or XPAGE): bit 16 is the parity bit,
    // and a bit that the register does not hold is ignored. Returns whether the register was
    // changed. Every later packet is checked against the upset register, so the testbench
    // calls this where the first packet whose check follows the upset is stepped next.
    function bit config_upset(logic [15:0] addr, int unsigned position);
      logic [15:0] held;
      if (mpu_window(addr)) held = (addr[1:0] == 2'd3) ? MpuAttrMask : 16'hFFFF;
      else if (addr == XpageAddr) held = 16'h7FFF;
      else return 0;
      if (position > 16 || (position < 16 && !held[position])) return 0;
      if (addr == XpageAddr) begin
        if (position < 16) xpage[position] = ~xpage[position];
        xpage_bad = !xpage_bad;
      end else begin
        if (position < 16) mpu_words[5'(addr-MmrMpuBase)][position] =
            ~mpu_words[5'(addr-MmrMpuBase)][position];
        mpu_bad[5'(addr-MmrMpuBase)] = !mpu_bad[5'(addr-MmrMpuBase)];
      end
      return 1;
    endfunction

    // Data check of one word under the packet's mode
    function bit mpu_data_ok(logic [15:0] addr, bit write);
      mpu_outcome_e outcome;
      if (mpu_block(addr)) outcome = pkt_user ? MpuDeny : MpuAllow;
      else outcome = mpu_check(24'(addr), 1, pkt_user, write ? MpuWrite : MpuRead);
      if (outcome == MpuAllow) return 1;
      if (outcome == MpuBadParity) set_fault_ranked(FaultParity, RankMpuParity);
      else set_fault(write ? FaultMpuWrite : FaultMpuRead);
      return 0;
    endfunction

    function fault_e map_fault(logic [23:0] addr);
      if (int'(addr) < int'(itcm_bytes)) return itcm_bad.exists(int'(addr) / 4) ? FaultEcc : FaultNone;
      if (addr < ExtProgBase) return FaultFetchAccess;
      if (ext_error.exists(int'(addr))) return FaultFetchBus;
      return FaultNone;
    endfunction

    // Fetch faults of one byte. The MPU checks the aligned 4-byte fetch word at its lowest
    // byte, under the packet's mode, below a fetch outside every program region and above a
    // bus error.
    function fault_e fetch_fault(logic [23:0] addr);
      fault_e map;
      map = map_fault(addr);
      if (map == FaultFetchAccess) return map;
      case (mpu_check({addr[23:2], 2'b00}, 0, pkt_user, MpuExec))
        MpuBadParity: return FaultParity;
        MpuDeny: return FaultMpuFetch;
        default: return map;
      endcase
    endfunction

    function bit byte_ok(logic [23:0] addr);
      return fetch_fault(addr) == FaultNone;
    endfunction

    // The lowest byte in error gives the packet's fetch fault
    function void fetch_byte_fault(logic [23:0] addr);
      if (pf == FaultNone && fetch_fault(addr) == FaultEcc) fetch_ecc_word = int'(addr) / 4;
      set_fault(fetch_fault(addr));
    endfunction

    function logic [7:0] pbyte(logic [23:0] addr);
      if (map_fault(addr) != FaultNone) return 8'h00;
      if (int'(addr) < int'(itcm_bytes)) return prog[addr];
      return ext_prog.exists(int'(addr)) ? ext_prog[int'(addr)] : 8'h00;
    endfunction

    // -------------------------------------------------------------------------
    // PACKET EFFECTS
    // -------------------------------------------------------------------------
    // Faults found in decode keep their order
    static function int data_rank(fault_e f);
      case (f)
        FaultDataAccess: return 6;
        FaultPrivilege: return 5;
        FaultMpuRead: return 3;
        FaultMpuWrite: return 2;
        FaultLoadBus: return 1;
        default: return RankDecode;
      endcase
    endfunction

    function void set_fault_ranked(fault_e f, int rank);
      if (pf == FaultNone || rank > pf_rank) begin
        pf = f;
        pf_rank = rank;
      end
    endfunction

    function void set_fault(fault_e f);
      set_fault_ranked(f, data_rank(f));
    endfunction

    function void wr(logic [5:0] idx, logic [39:0] value);
      wr_idx.push_back(idx);
      wr_val.push_back(value);
    endfunction

    // A load or pop into the pointer that its own operand steps leaves the stepped pointer
    function void wr_step(logic [5:0] idx, logic [39:0] value);
      step_idx.push_back(idx);
      step_val.push_back(value);
    endfunction

    function void set_flag(int unsigned pos, bit value);
      flag_mask[pos] = 1'b1;
      flag_val[pos]  = value;
    endfunction

    function void set_ov(int unsigned acc);
      set_flag(St0Ov0 + acc, 1'b1);
    endfunction

    // Register write with the width, mask and user-mode rules
    function void commit_reg(logic [5:0] idx, logic [39:0] value);
      logic [39:0] mask;
      if (!reg_exists(idx)) return;
      mask = reg_mask(idx);
      if (idx == RegSt1 && pkt_user) begin
        value[St1Intm] = regs[RegSt1][St1Intm];
        value[St1Um]   = regs[RegSt1][St1Um];
      end
      regs[idx] = value & mask;
    endfunction

    // Region check of a data access
    function bit access_ok(logic [15:0] addr, bit write);
      if (int'(addr) < int'(dtcm_words)) return 1;
      if (addr >= MmrBase && addr <= MmrLast) return 1;
      if (addr >= ExtDataBase) return 1;
      set_fault(FaultDataAccess);
      return 0;
    endfunction

    function logic [15:0] rd_word(logic [15:0] addr);
      logic [5:0] idx;
      if (!access_ok(addr, 0)) return 16'h0000;
      if (!mpu_data_ok(addr, 0)) return 16'h0000;
      if (int'(addr) < int'(dtcm_words))
        return share == null ? dmem[addr] : share.dtcm_read(addr, pair_part, dmem[addr]);
      if (addr >= ExtDataBase) return 16'(ext_load(addr, 0));
      if (addr < MmrCoreBase + 16'h0080) begin
        idx = addr[6:1];
        if (!reg_exists(idx)) return 16'h0000;
        return addr[0] ? regs[idx][31:16] : regs[idx][15:0];
      end
      if (mpu_window(addr)) return mpu_read(addr);
      return unit_read(addr);
    endfunction

    function void st_word(logic [15:0] addr, logic [15:0] data);
      logic [5:0] idx;
      if (!access_ok(addr, 1)) return;
      if (addr >= MmrCoreBase && addr < MmrCoreBase + 16'h0080) begin
        idx = addr[6:1];
        if ((idx == RegSsp || idx == RegVbr) && pkt_user) set_fault(FaultPrivilege);
      end
      if (!mpu_data_ok(addr, 1)) return;
      if (addr >= ExtDataBase) begin
        ext_post(addr, 0, 32'(data));
        return;
      end
      mw_addr.push_back(addr);
      mw_data.push_back(data);
    endfunction

    function void commit_mem(logic [15:0] addr, logic [15:0] data);
      logic [ 5:0] idx;
      logic [39:0] value;
      if (int'(addr) < int'(dtcm_words)) begin
        dmem[addr] = data;
        return;
      end
      unit_write(addr, data);
      if (mpu_window(addr) && !pkt_user) begin
        mpu_words[5'(addr-MmrMpuBase)] = data;
        mpu_bad[5'(addr-MmrMpuBase)] = 0;
      end
      if (addr >= MmrCoreBase && addr < MmrCoreBase + 16'h0080) begin
        idx = addr[6:1];
        if (!reg_exists(idx) || idx == RegRptc) return;
        value = window_regs[idx];
        if (addr[0]) value[31:16] = data;
        else value[15:0] = data;
        commit_reg(idx, value);
        window_regs[idx] = regs[idx];
      end
    endfunction

    // -------------------------------------------------------------------------
    // EXTERNAL WINDOW
    // -------------------------------------------------------------------------
    function logic [31:0] ext_axi_addr(logic [15:0] addr);
      return ExtAxiBase + 32'd2 * (32'(xpage) * 32'h4000 + 32'(addr - ExtDataBase));
    endfunction

    // Load of one word, or of the even-aligned pair for a wide operand. A packet that has
    // already faulted issues no load.
    function logic [31:0] ext_load(logic [15:0] addr, bit wide);
      ext_access_t access;
      if (pf != FaultNone) return 32'h0000_0000;
      // refused without a bus access
      if (xpage_bad) begin
        set_fault_ranked(FaultParity, RankXpageLoad);
        return 32'h0000_0000;
      end
      access.addr  = ext_axi_addr(wide ? addr & 16'hFFFE : addr);
      access.wide  = wide;
      access.user  = pkt_user;
      access.data  = 32'h0000_0000;
      access.error = ext.error_at(access.addr, wide ? 4 : 2);
      if (access.error) set_fault(FaultLoadBus);
      else access.data = ext.load(access.addr, wide);
      ext_loads.push_back(access);
      return access.data;
    endfunction

    // Store posted at W; the external memory takes it when the packet commits
    function void ext_post(logic [15:0] addr, bit wide, logic [31:0] data);
      ext_access_t access;
      access.addr  = ext_axi_addr(wide ? addr & 16'hFFFE : addr);
      access.wide  = wide;
      access.user  = pkt_user;
      access.data  = wide ? data : {16'h0000, data[15:0]};
      access.error = ext.error_at(access.addr, wide ? 4 : 2);
      ext_stores.push_back(access);
    endfunction

    // 32-bit operand: one access through the window, two words elsewhere
    function void rd_pair(logic [15:0] addr, output logic [15:0] low, output logic [15:0] high);
      logic [31:0] value;
      if (addr >= ExtDataBase) begin
        low  = 16'h0000;
        high = 16'h0000;
        if (!mpu_data_ok(addr, 0) || !mpu_data_ok(addr | 16'd1, 0)) return;
        value = ext_load(addr, 1);
        low   = value[15:0];
        high  = value[31:16];
      end else begin
        pair_part = 1;
        low = rd_word(addr);
        pair_part = 2;
        high = rd_word(addr + 16'd1);
        pair_part = 0;
      end
    endfunction

    function void st_pair(logic [15:0] addr, logic [15:0] low, logic [15:0] high);
      if (addr >= ExtDataBase) begin
        if (!mpu_data_ok(addr, 1) || !mpu_data_ok(addr | 16'd1, 1)) return;
        ext_post(addr, 1, {high, low});
      end else begin
        st_word(addr, low);
        st_word(addr + 16'd1, high);
      end
    endfunction

    // XPAGE and the error unit registers that bus errors of the window and ITCM fetch faults
    // change; the model reads the other unit registers as zero
    function logic [15:0] unit_read(logic [15:0] addr);
      if (share != null && share.claims(addr)) return share.unit_read(addr);
      case (addr)
        XpageAddr: return xpage;
        16'h8200:  return fe_status;
        16'h8201:  return fe_addr_lo;
        16'h8202:  return fe_addr_hi;
        16'h8211:  return cnt_itcm_u;
        16'h8215:  return cnt_axi;
        16'h8243:  return nmi_status;
        default:   return 16'h0000;
      endcase
    endfunction

    function void unit_write(logic [15:0] addr, logic [15:0] data);
      if (share != null && share.claims(addr)) begin
        share.unit_write(addr, data);
        return;
      end
      case (addr)
        XpageAddr: begin
          xpage = data & 16'h7FFF;  // bit 15 is not kept
          xpage_bad = 0;
        end
        16'h8204:  if (data[0]) fe_status[15:14] = 2'b00;
        16'h8211:  cnt_itcm_u = 16'h0000;
        16'h8215:  cnt_axi = 16'h0000;
        16'h8243:  nmi_status = nmi_status & ~data;
        default:   ;
      endcase
    endfunction

    // Bus error of the window: kind 4 load, 5 store, source 7 (AXI master). FE_ADDR takes
    // bits 24:1 of the AXI address.
    function void ext_error_event(int unsigned kind, logic [31:0] axi_addr);
      if (cnt_axi != 16'hFFFF) cnt_axi = cnt_axi + 16'd1;
      if (fe_status[15]) begin
        fe_status[14] = 1'b1;
        return;
      end
      fe_status  = 16'h8007 | 16'(kind << 8);
      fe_addr_lo = axi_addr[16:1];
      fe_addr_hi = {8'h00, axi_addr[24:17]};
    endfunction

    // Uncorrectable ITCM word of a faulting packet: kind 1, source 0, FE_ADDR the word index
    function void itcm_fetch_event(int unsigned word);
      if (cnt_itcm_u != 16'hFFFF) cnt_itcm_u = cnt_itcm_u + 16'd1;
      if (fe_status[15]) begin
        fe_status[14] = 1'b1;
        return;
      end
      fe_status  = 16'h8100;
      fe_addr_lo = word[15:0];
      fe_addr_hi = {8'h00, word[23:16]};
    endfunction

    // Error response on a posted store, seen by the testbench on the bus
    function void ext_store_error(logic [31:0] axi_addr);
      ext_error_event(5, axi_addr);
      nmi_status[2] = 1'b1;
    endfunction

    // -------------------------------------------------------------------------
    // ADDRESS GENERATION
    // -------------------------------------------------------------------------
    function logic [15:0] ptr_value(int ptr);
      if (ptr < 8) return regs[int'(RegR0)+ptr][15:0];
      if (ptr == 8) return regs[RegC][15:0];
      if (ptr == 9) return regs[RegSp][15:0];
      return regs[RegSsp][15:0];
    endfunction

    function logic [5:0] ptr_idx(int ptr);
      if (ptr < 8) return 6'(RegR0 + ptr);
      if (ptr == 8) return RegC;
      if (ptr == 9) return RegSp;
      return RegSsp;
    endfunction

    // Pointer update by step, circular when asked
    function logic [15:0] step_ptr(int ptr, logic [15:0] p, longint step, bit pct);
      bit circular;
      longint sum, bsa, bk;
      circular = pct || (ptr < 8 && regs[RegSt2][ptr]) || (ptr == 8 && regs[RegSt2][8]);
      sum = longint'(p) + step;
      if (circular && ptr <= 8) begin
        bsa = longint'(regs[(ptr==8)?int'(RegBsac) : (int'(RegBsa0)+ptr)][15:0]);
        bk  = longint'(regs[(ptr==8)?int'(RegBkc) : (int'(RegBk0)+ptr)][15:0]);
        if (bk != 0) begin
          if (sum >= bsa + bk) sum = sum - bk;
          else if (sum < bsa) sum = sum + bk;
        end
      end
      return sum[15:0];
    endfunction

    static function logic [15:0] bitrev16(logic [15:0] v);
      logic [15:0] r;
      for (int i = 0; i < 16; i++) r[i] = v[15-i];
      return r;
    endfunction

    // Address of an operand and its pointer write. mode follows the Smem table.
    function logic [15:0] agen(int ptr, int mode, bit pct, logic [15:0] k, bit wide);
      logic [15:0] p, addr, np;
      longint step;
      bit update;
      p = ptr_value(ptr);
      update = 0;
      step = 0;
      addr = p;
      case (mode)
        0: addr = p;
        1: begin
          step   = wide ? 2 : 1;
          update = 1;
        end
        2: begin
          step   = wide ? -2 : -1;
          update = 1;
        end
        3: begin
          step   = sx16(regs[RegT0][15:0]);
          update = 1;
        end
        4: begin
          step   = -sx16(regs[RegT0][15:0]);
          update = 1;
        end
        5: begin
          step   = sx16(regs[RegT1][15:0]);
          update = 1;
        end
        6: begin
          step   = -sx16(regs[RegT1][15:0]);
          update = 1;
        end
        7: begin
          np = bitrev16(bitrev16(p) + bitrev16(regs[RegT0][15:0]));
          wr_step(ptr_idx(ptr), 40'(np));
        end
        8: addr = p + k;
        9: begin
          np   = step_ptr(ptr, p, sx16(k), pct);
          addr = np;
          wr_step(ptr_idx(ptr), 40'(np));
        end
        10: begin
          step   = sx16(k);
          update = 1;
        end
        11: addr = k;
        12: addr = regs[RegSp][15:0] + k;
        default: addr = p;
      endcase
      if (update) begin
        np = step_ptr(ptr, p, step, pct);
        wr_step(ptr_idx(ptr), 40'(np));
      end
      if (wide) addr[0] = 1'b0;
      return addr;
    endfunction

    // Smem or Lmem byte
    function logic [15:0] agen_smem(logic [7:0] s, logic [15:0] k, bit wide);
      return agen(int'(s[3:1]), int'(s[7:4]), s[0], k, wide);
    endfunction

    // Xmem or Ymem byte: mode[2:0] ptr[2:0] pct 0
    function logic [15:0] agen_xmem(logic [7:0] x);
      return agen(int'(x[4:2]), int'(x[7:5]), x[1], 16'h0000, 0);
    endfunction

    // Cmem: pct mode[1:0]
    function logic [15:0] agen_cmem(logic [2:0] cm);
      return agen(8, int'(cm[1:0]), cm[2], 16'h0000, 0);
    endfunction

    // -------------------------------------------------------------------------
    // ARITHMETIC
    // -------------------------------------------------------------------------
    function longint round40(longint x);
      longint r;
      r = (x + 64'sh8000) & ~64'shFFFF;
      if (st1_bit(St1Rdm) && x[15:0] == 16'h8000) r = r & ~64'sh1_0000;
      return r;
    endfunction

    // Overflow check of a 40-bit destination; acc < 0 means no flag
    function logic [39:0] ovchk(longint exact, int acc);
      longint hi, lo;
      hi = st1_bit(St1M40) ? ((64'sd1 <<< 39) - 1) : ((64'sd1 <<< 31) - 1);
      lo = -hi - 1;
      if (exact > hi || exact < lo) begin
        if (acc >= 0) set_ov(acc);
        if (st1_bit(St1Satd)) return (exact > hi) ? hi[39:0] : lo[39:0];
      end
      return exact[39:0];
    endfunction

    // Same for a value that can exceed 64 bits (left shifts)
    function logic [39:0] ovchk96(logic signed [95:0] exact, int acc);
      logic signed [95:0] hi, lo;
      hi = st1_bit(St1M40) ? ((96'sd1 <<< 39) - 1) : ((96'sd1 <<< 31) - 1);
      lo = -hi - 1;
      if (exact > hi || exact < lo) begin
        if (acc >= 0) set_ov(acc);
        if (st1_bit(St1Satd)) return (exact > hi) ? hi[39:0] : lo[39:0];
      end
      return exact[39:0];
    endfunction

    // One 16-bit lane of the dual operations
    function logic [15:0] lane16(longint exact, ref bit ov);
      if (exact > 32767 || exact < -32768) begin
        ov = 1;
        if (st1_bit(St1Satd)) return (exact > 32767) ? 16'h7FFF : 16'h8000;
      end
      return exact[15:0];
    endfunction

    // 40-bit ALU
    function void alu_exec(int fn, int d, logic [39:0] src);
      logic [39:0] dv, res;
      logic [40:0] usum;
      logic [32:0] usum32;
      longint exact;
      bit write;
      dv = regs[d];
      write = 1;
      res = dv;
      case (fn)
        0, 1: begin
          if (fn == 0) begin
            exact  = sx40(dv) + sx40(src);
            usum   = {1'b0, dv} + {1'b0, src};
            usum32 = {1'b0, dv[31:0]} + {1'b0, src[31:0]};
          end else begin
            exact  = sx40(dv) - sx40(src);
            usum   = {1'b0, dv} + {1'b0, ~src} + 41'd1;
            usum32 = {1'b0, dv[31:0]} + {1'b0, ~src[31:0]} + 33'd1;
          end
          set_flag(FlagC, st1_bit(St1M40) ? usum[40] : usum32[32]);
          res = ovchk(exact, d);
        end
        2:  res = dv & src;
        3:  res = dv | src;
        4:  res = dv ^ src;
        5:  res = (sx40(dv) < sx40(src)) ? dv : src;
        6:  res = (sx40(dv) > sx40(src)) ? dv : src;
        7:  res = ovchk(-sx40(src), d);
        8:  res = ovchk((sx40(src) < 0) ? -sx40(src) : sx40(src), d);
        9:  res = ~src;
        10: res = ovchk(round40(sx40(src)), d);
        11: begin
          exact = sx40(src);
          if (exact > 64'sh7FFF_FFFF) begin
            res = 40'h00_7FFF_FFFF;
            set_ov(d);
          end else if (exact < -64'sh8000_0000) begin
            res = 40'hFF_8000_0000;
            set_ov(d);
          end else begin
            res = src;
          end
        end
        12: res = src;
        13: begin
          set_flag(FlagTc1, dv == src);
          write = 0;
        end
        14: begin
          set_flag(FlagTc1, sx40(dv) < sx40(src));
          write = 0;
        end
        default: begin
          set_flag(FlagTc1, sx40(dv) <= sx40(src));
          write = 0;
        end
      endcase
      if (write) wr(6'(d), res);
    endfunction

    // Dual 16-bit operations
    function void dual_exec(int fn, int d, logic [31:0] s);
      logic [39:0] dv;
      logic [15:0] hi, lo;
      bit ov;
      longint ehi, elo;
      dv = regs[d];
      ov = 0;
      ehi = (fn == 0 || fn == 2) ? sx16(dv[31:16]) + sx16(s[31:16]) :
          sx16(dv[31:16]) - sx16(s[31:16]);
      elo = (fn == 0 || fn == 3) ? sx16(dv[15:0]) + sx16(s[15:0]) : sx16(dv[15:0]) - sx16(s[15:0]);
      hi = lane16(ehi, ov);
      lo = lane16(elo, ov);
      if (ov) set_ov(d);
      wr(6'(d), {{8{hi[15]}}, hi, lo});
    endfunction

    // Add-compare-select
    function void cmpsel_exec(int s, int d, int t, int trn);
      logic [15:0] m0, m1, b, u, v, w, z, hi, lo;
      logic [15:0] tv;
      bit ov, d1, d0;
      ov = 0;
      m0 = regs[s][31:16];
      m1 = regs[s][15:0];
      b  = regs[int'(RegT0)+t][15:0];
      u  = lane16(sx16(m0) + sx16(b), ov);
      v  = lane16(sx16(m1) - sx16(b), ov);
      w  = lane16(sx16(m0) - sx16(b), ov);
      z  = lane16(sx16(m1) + sx16(b), ov);
      d1 = $signed(v) > $signed(u);
      d0 = $signed(z) > $signed(w);
      hi = d1 ? v : u;
      lo = d0 ? z : w;
      if (ov) set_ov(d);
      wr(6'(d), {{8{hi[15]}}, hi, lo});
      tv = regs[int'(RegTrn0)+trn][15:0];
      wr(6'(RegTrn0 + trn), 40'({tv[13:0], d1, d0}));
    endfunction

    function void shift_exec(int kind, int s, int d, logic [5:0] count);
      logic [39:0] sv, res;
      logic [31:0] v32;
      logic signed [95:0] wide;
      int c, n;
      sv = regs[s];
      c  = int'($signed(count));
      case (kind)
        0: begin
          if (c > 0) begin
            wide = {{56{sv[39]}}, sv};
            wide = wide <<< c;
            res  = ovchk96(wide, d);
          end else begin
            res = 40'($signed(sv) >>> (-c));
          end
        end
        1: res = (c >= 0) ? (sv << c) : (sv >> (-c));
        default: begin
          n   = c & 31;
          v32 = sv[31:0];
          if (n != 0) v32 = (v32 << n) | (v32 >> (32 - n));
          res = {8'h00, v32};
        end
      endcase
      wr(6'(d), res);
    endfunction

    static function int exp_count(logic [39:0] v);
      int n;
      if (v == '0) return 0;
      n = 0;
      for (int i = 38; i >= 0; i--) begin
        if (v[i] != v[39]) break;
        n++;
      end
      return n - 8;
    endfunction

    // MAC lane
    function void mac_exec(int kind, bit rnd, int d, logic [15:0] x, logic [15:0] y);
      longint p, e;
      p = sx16(x) * sx16(y);
      if (st1_bit(St1Frct)) p = p <<< 1;
      if (kind == 0) e = p;
      else if (kind == 1) e = sx40(regs[d]) + p;
      else e = sx40(regs[d]) - p;
      if (rnd) e = round40(e);
      wr(6'(d), ovchk(e, d));
    endfunction

    // 16-bit AU
    function logic [15:0] au_calc(int fn, logic [15:0] dv, logic [15:0] sv);
      longint e;
      int n;
      bit sata;
      sata = st1_bit(St1Sata);
      n = int'($signed(sv[4:0]));
      case (fn)
        0: e = sx16(dv) + sx16(sv);
        1: e = sx16(dv) - sx16(sv);
        2: return dv & sv;
        3: return dv | sv;
        4: return dv ^ sv;
        5: return sv;
        6: begin
          if (n >= 0) e = sx16(dv) <<< n;
          else return 16'($signed(dv) >>> (-n));
        end
        7: return (n >= 0) ? (dv << n) : (dv >> (-n));
        default: e = -sx16(sv);
      endcase
      if (sata) begin
        if (e > 32767) return 16'h7FFF;
        if (e < -32768) return 16'h8000;
      end
      return e[15:0];
    endfunction

    // -------------------------------------------------------------------------
    // CONDITIONS
    // -------------------------------------------------------------------------
    static function bit cond_legal(logic [7:0] cond);
      int opnd, test;
      opnd = int'(cond[7:3]);
      test = int'(cond[2:0]);
      if (opnd < 4) return 1;
      if (opnd < 16) return test < 6;
      if (opnd == 16) return test != 7;
      return 0;
    endfunction

    function bit cond_true(logic [7:0] cond);
      int opnd, test;
      longint v;
      bit ov;
      logic [39:0] st0;
      opnd = int'(cond[7:3]);
      test = int'(cond[2:0]);
      st0  = regs[RegSt0];
      if (opnd == 16) begin
        case (test)
          0: return st0[St0Tc1];
          1: return !st0[St0Tc1];
          2: return st0[St0Tc2];
          3: return !st0[St0Tc2];
          4: return st0[St0Carry];
          5: return !st0[St0Carry];
          default: return 1;
        endcase
      end
      ov = 0;
      if (opnd < 4) begin
        v  = sx40(regs[opnd]);
        ov = st0[St0Ov0+opnd];
      end else if (opnd < 8) begin
        v = sx16(regs[int'(RegT0)+opnd-4][15:0]);
      end else begin
        v = sx16(regs[int'(RegR0)+opnd-8][15:0]);
      end
      case (test)
        0: return v == 0;
        1: return v != 0;
        2: return v < 0;
        3: return v <= 0;
        4: return v > 0;
        5: return v >= 0;
        6: return ov;
        default: return !ov;
      endcase
    endfunction

    // -------------------------------------------------------------------------
    // DECODE (legality, units, ports, written registers)
    // -------------------------------------------------------------------------
    static function bit smem_ok(logic [7:0] s, bit long_form);
      int mode;
      mode = int'(s[7:4]);
      if (!long_form) return mode <= 7;
      if (mode < 8 || mode > 12) return 0;
      if (mode >= 11) return s[3:0] == 4'h0;
      return 1;
    endfunction

    static function logic [63:0] smem_steps(logic [7:0] s);
      int mode;
      mode = int'(s[7:4]);
      if ((mode >= 1 && mode <= 7) || mode == 9 || mode == 10) return 64'd1 << (8 + s[3:1]);
      return '0;
    endfunction

    static function bit xmem_ok(logic [7:0] x);
      return x[0] == 1'b0 && x[7:5] != 3'd7;
    endfunction

    static function logic [63:0] xmem_steps(logic [7:0] x);
      if (x[7:5] >= 3'd1 && x[7:5] <= 3'd6) return 64'd1 << (8 + x[4:2]);
      return '0;
    endfunction

    static function logic [63:0] cmem_steps(logic [2:0] cm);
      if (cm[1:0] != 2'd0) return 64'd1 << RegC;
      return '0;
    endfunction

    // Register written by an instruction, with its flags when it is st0
    function void add_dst(logic [5:0] idx);
      dst_regs[idx] = 1'b1;
      if (idx == RegSt0) dst_flags = dst_flags | 8'hF7;
    endfunction

    function bit dst_ok(logic [5:0] idx);
      return reg_exists(idx) && idx != RegRptc;
    endfunction

    function bit dst_priv(logic [5:0] idx);
      return user_mode() && (idx == RegSsp || idx == RegVbr);
    endfunction

    // ALU function flags
    static function logic [7:0] alu_flags(int fn, int d);
      logic [7:0] f;
      f = '0;
      if (fn <= 1) f[FlagC] = 1'b1;
      if (fn <= 1 || fn == 7 || fn == 8 || fn == 10 || fn == 11) f[St0Ov0+d] = 1'b1;
      if (fn >= 13) f[FlagTc1] = 1'b1;
      return f;
    endfunction

    function info_t decode(logic [23:0] addr);
      info_t i;
      logic [7:0] b[6];
      logic [6:0] op;
      int ld, kind, fn;
      logic [5:0] x, y;
      for (int n = 0; n < 6; n++) b[n] = pbyte(addr + 24'(n));
      op = b[0][6:0];
      i = '{default: 0};
      i.op = op;
      i.pbit = b[0][7];
      i.len = int'(insn_length(b[0]));
      i.legal = 1;
      i.pairable = 1;
      dst_regs = '0;
      dst_flags = '0;
      // long forms share the field checks of their short form
      case (op)
        7'h00:   ;
        7'h01, 7'h02, 7'h03, 7'h04, 7'h05: begin
          i.pairable = 0;
          i.flow = 1;
          i.no_repeat = 1;
          if (op != 7'h01 && op != 7'h04) i.priv = user_mode();
        end
        7'h06, 7'h07: begin
          i.pairable = 0;
          i.flow = 1;
          i.priv = user_mode();
          add_dst(RegSt1);
        end
        7'h08: begin
          fn = int'(b[1][7:4]);
          i.alu = 1;
          if (fn < 13) add_dst(6'(b[1][1:0]));
          i.wflags |= alu_flags(fn, int'(b[1][1:0]));
        end
        7'h09: begin
          i.legal = b[1][1:0] == 2'b00;
          i.alu   = 1;
          add_dst(6'(b[1][3:2]));
          i.wflags[St0Ov0+int'(b[1][3:2])] = 1'b1;
        end
        7'h0A: begin
          i.legal = b[1][0] == 1'b0;
          i.alu   = 1;
          add_dst(6'(b[1][5:4]));
          add_dst(6'(RegTrn0 + b[1][1]));
          i.wflags[St0Ov0+int'(b[1][5:4])] = 1'b1;
        end
        7'h0B, 7'h1B: begin
          kind = int'(b[1][7:6]);
          i.legal = kind != 3 && (op == 7'h0B || (b[1][1:0] == 2'b00 && b[2][1:0] == 2'b00));
          i.sh = 1;
          add_dst(6'(op == 7'h0B ? b[1][3:2] : b[1][3:2]));
          if (kind == 0) i.wflags[St0Ov0+int'(b[1][3:2])] = 1'b1;
        end
        7'h0C: begin
          i.legal = b[1][0] == 1'b0;
          i.sh = 1;
          add_dst(6'(RegT0 + b[1][2:1]));
          if (b[1][7]) add_dst(6'(b[1][4:3]));
        end
        7'h0D: begin
          x = b[1][5:0];
          i.legal = b[1][7:6] == 2'b00 && reg_exists(x);
          i.pairable = 0;
          add_dst(RegSp);
          i.wr = 1;
        end
        7'h0E: begin
          x = b[1][5:0];
          i.legal = b[1][7:6] == 2'b00 && dst_ok(x);
          i.priv = dst_priv(x);
          i.pairable = 0;
          add_dst(RegSp);
          add_dst(x);
          i.rd = 1;
        end
        7'h0F: begin
          i.flow = 1;
          i.no_repeat = 1;
          add_dst(RegRptc);
        end
        7'h10, 7'h40: begin
          x = b[1][5:0];
          i.legal = b[1][6] == 1'b0 && dst_ok(x) && (!b[1][7] || x <= 6'h03) &&
              smem_ok(b[2], op == 7'h40);
          i.priv = dst_priv(x);
          i.rd = 1;
          add_dst(x);
          i.wregs |= smem_steps(b[2]);
        end
        7'h11, 7'h41: begin
          i.legal = b[1][7:6] == 2'b00 && reg_exists(b[1][5:0]) && smem_ok(b[2], op == 7'h41);
          i.wr = 1;
          i.wregs |= smem_steps(b[2]);
        end
        7'h12, 7'h42: begin
          i.legal = smem_ok(b[2], op == 7'h42);
          i.sh = 1;
          i.wr = 1;
          i.wregs |= smem_steps(b[2]);
        end
        7'h13, 7'h43: begin
          x = b[1][5:0];
          i.legal = b[1][7:6] == 2'b00 && dst_ok(x) && smem_ok(b[2], op == 7'h43);
          i.priv = dst_priv(x);
          i.rd = 1;
          add_dst(x);
          i.wregs |= smem_steps(b[2]);
        end
        7'h14, 7'h44: begin
          i.legal = b[1][7:6] == 2'b00 && reg_exists(b[1][5:0]) && smem_ok(b[2], op == 7'h44);
          i.wr = 1;
          i.wregs |= smem_steps(b[2]);
        end
        7'h15, 7'h45, 7'h31: begin
          fn = int'(b[1][7:4]);
          i.legal = b[1][0] == 1'b0 && (op == 7'h31 || smem_ok(b[2], op == 7'h45));
          i.alu = 1;
          i.rd = (op == 7'h31) ? 0 : 1;
          if (fn < 13) add_dst(6'(b[1][3:2]));
          i.wflags |= alu_flags(fn, int'(b[1][3:2]));
          if (op != 7'h31) i.wregs |= smem_steps(b[2]);
        end
        7'h16, 7'h46: begin
          i.legal = b[1][3:0] == 4'h0 && smem_ok(b[2], op == 7'h46);
          i.alu = 1;
          i.rd = 1;
          add_dst(6'(b[1][5:4]));
          i.wflags[St0Ov0+int'(b[1][5:4])] = 1'b1;
          i.wregs |= smem_steps(b[2]);
        end
        7'h17, 7'h47: begin
          i.legal = b[1][7:6] != 2'd3 && b[1][0] == 1'b0 && smem_ok(b[2], op == 7'h47);
          i.mac = 1;
          i.rd = 1;
          add_dst(6'(b[1][2:1]));
          i.wflags[St0Ov0+int'(b[1][2:1])] = 1'b1;
          i.wregs |= smem_steps(b[2]);
        end
        7'h18: begin
          i.legal = b[1][7:6] != 2'd3 && b[1][0] == 1'b0 && b[2][5:0] == 6'h00;
          i.mac   = 1;
          add_dst(6'(b[1][2:1]));
          i.wflags[St0Ov0+int'(b[1][2:1])] = 1'b1;
        end
        7'h19: begin
          i.legal = b[1][7:6] != 2'd3 && xmem_ok(b[2]);
          i.mac = 1;
          i.rd = 1;
          i.coef = 1;
          add_dst(6'(b[1][4:3]));
          i.wflags[St0Ov0+int'(b[1][4:3])] = 1'b1;
          i.wregs |= xmem_steps(b[2]) | cmem_steps(b[1][2:0]);
        end
        7'h1A, 7'h48: begin
          i.legal = b[1][4] == 1'b0 && smem_ok(b[2], op == 7'h48);
          i.au = 1;
          i.mv = 1;
          i.rd = 1;
          i.wr = (b[1][7:6] != 2'd0) ? 1 : 0;
          i.wflags[{2'b00, b[1][5]}] = 1'b1;
          i.wregs |= smem_steps(b[2]);
        end
        7'h1C: begin
          x = b[1][5:0];
          y = b[2][5:0];
          i.legal = b[1][7:6] == 2'b00 && b[2][7:6] == 2'b00 && reg_exists(x) && dst_ok(y);
          i.priv = dst_priv(y);
          add_dst(y);
        end
        7'h1D: begin
          i.legal = xmem_ok(b[1]) && xmem_ok(b[2]) && (xmem_steps(b[1]) & xmem_steps(b[2])) == '0;
          i.mv = 1;
          i.rd = 1;
          i.wr = 1;
          i.wregs |= xmem_steps(b[1]) | xmem_steps(b[2]);
        end
        7'h1E, 7'h1F, 7'h32, 7'h33: begin
          i.legal = b[1][7:4] <= 4'd8 && b[1][3:0] <= 4'd13;
          if (op == 7'h1E || op == 7'h1F) i.legal &= b[2][3:0] == 4'h0 && b[2][7:4] <= 4'd13;
          if (op == 7'h1F || op == 7'h33) begin
            i.legal &= b[1][3:0] <= 4'd7 || b[1][3:0] >= 4'd12;
            // the address stage reads only the pointer file, t0 and t1
            if (op == 7'h1F) i.legal &= b[2][7:4] <= 4'd9 || b[2][7:4] >= 4'd12;
            i.ad = 1;
          end else begin
            i.au = 1;
          end
          add_dst(au_reg(b[1][3:0]));
        end
        7'h20, 7'h21, 7'h3A, 7'h3B, 7'h49: begin
          i.pairable = 0;
          i.flow = 1;
          i.no_repeat = 1;
        end
        7'h34, 7'h35: begin
          i.legal = cond_legal(b[1]);
          i.pairable = 0;
          i.flow = 1;
          i.no_repeat = 1;
        end
        7'h22: begin
          i.flow = 1;
          i.no_repeat = 1;
          i.legal = !(level_active[0] && level_active[1]);
          ld = (level_active[0] && !level_active[1]) ? 1 : 0;
          add_dst(6'(RegBrc0 + ld));
          add_dst(6'(RegRsa0 + 2 * ld));
          add_dst(6'(RegRea0 + 2 * ld));
        end
        7'h23: begin
          i.legal = b[1][4:0] == 5'h00 && b[2][1:0] == 2'b00 && b[2][7:2] <= 6'd39;
          i.alu = 1;
          i.wflags[{2'b00, b[1][5]}] = 1'b1;
        end
        7'h28, 7'h29, 7'h2A, 7'h2B, 7'h2C, 7'h2D, 7'h2E, 7'h2F: begin
          i.ad = 1;
          add_dst(6'(RegR0 + op[2:0]));
        end
        7'h30, 7'h50: begin
          x = b[1][5:0];
          i.legal = b[1][7:6] == 2'b00 && dst_ok(x);
          i.priv = dst_priv(x);
          i.pairable = op == 7'h30;
          add_dst(x);
        end
        7'h36, 7'h37, 7'h38: begin
          i.legal = b[1][6:5] != b[1][4:3] && xmem_ok(b[2]) && xmem_ok(b[3]) &&
              (xmem_steps(b[2]) & xmem_steps(b[3])) == '0;
          i.mac = 2;
          i.rd = 2;
          i.coef = 1;
          add_dst(6'(b[1][6:5]));
          add_dst(6'(b[1][4:3]));
          i.wflags[St0Ov0+int'(b[1][6:5])] = 1'b1;
          i.wflags[St0Ov0+int'(b[1][4:3])] = 1'b1;
          i.wregs |= xmem_steps(b[2]) | xmem_steps(b[3]) | cmem_steps(b[1][2:0]);
        end
        7'h3C, 7'h51: begin
          i.legal = smem_ok(b[1], op == 7'h51);
          i.pairable = op == 7'h3C;
          i.wr = 1;
          i.wregs |= smem_steps(b[1]);
        end
        // a reserved opcode ends its packet, so the byte after it is not read
        default: begin
          i.legal = 0;
          i.pairable = 0;
        end
      endcase
      i.wregs |= dst_regs;
      i.wflags |= dst_flags;
      return i;
    endfunction

    // -------------------------------------------------------------------------
    // EXECUTION OF ONE INSTRUCTION (reads see the state prior the packet)
    // -------------------------------------------------------------------------
    function void exec(logic [23:0] addr);
      logic [7:0] b  [6];
      logic [6:0] op;
      logic [15:0] k16, a, a2, w, w2, cw, frame_st1;
      logic [39:0] v;
      logic [5:0] x, y;
      int fn, kind, s, lvl;
      bit long_form;
      logic [23:0] next;
      logic signed [95:0] wide;
      for (int n = 0; n < 6; n++) b[n] = pbyte(addr + 24'(n));
      op = b[0][6:0];
      long_form = op >= 7'h40 && op <= 7'h48;
      if (long_form) k16 = {b[4], b[3]};
      else if (op >= 7'h30) k16 = {b[3], b[2]};
      else k16 = {b[2], b[1]};
      next = pkt_pc + 24'(pkt_len);
      case (op)
        7'h00, 7'h03, 7'h05: ;
        7'h01, 7'h02: begin
          int ptr;
          ptr = (op == 7'h01) ? 9 : 10;
          a   = ptr_value(ptr) & 16'hFFFE;
          if (op == 7'h01) begin
            // a frame pair in the external window is one 32-bit load
            rd_pair(a, w, w2);
            if (a + 16'd2 >= ExtDataBase) rd_pair(a + 16'd2, cw, frame_st1);
            else cw = rd_word(a + 16'd2);
          end else begin
            w  = rd_word(a);
            w2 = rd_word(a + 16'd1);
            cw = rd_word(a + 16'd2);
            v  = 40'(rd_word(a + 16'd3));
          end
          flow_taken = 1;
          flow_target = regs[RegReta][23:0];
          restore_repeat = 1;
          restore_cfct = regs[RegCfct][15:0];
          wr(ptr_idx(ptr), 40'(ptr_value(ptr) + 16'd4));
          wr(RegReta, 40'({w2[7:0], w}));
          wr(RegCfct, 40'(cw));
          if (op == 7'h02) wr(RegSt1, v);
        end
        7'h04: trap_taken = 1;
        7'h06, 7'h07: begin
          v = regs[RegSt1];
          v[St1Intm] = op[0];
          wr(RegSt1, v);
        end
        7'h08: alu_exec(int'(b[1][7:4]), int'(b[1][1:0]), regs[int'(b[1][3:2])]);
        7'h09: dual_exec(int'(b[1][7:6]), int'(b[1][3:2]), regs[int'(b[1][5:4])][31:0]);
        7'h0A: cmpsel_exec(int'(b[1][7:6]), int'(b[1][5:4]), int'(b[1][3:2]), int'(b[1][1]));
        7'h0B:
        shift_exec(int'(b[1][7:6]), int'(b[1][5:4]), int'(b[1][3:2]),
                   regs[int'(RegT0)+int'(b[1][1:0])][5:0]);
        7'h1B: shift_exec(int'(b[1][7:6]), int'(b[1][5:4]), int'(b[1][3:2]), b[2][7:2]);
        7'h0C: begin
          int e;
          s = int'(b[1][6:5]);
          e = exp_count(regs[s]);
          wr(6'(RegT0 + b[1][2:1]), 40'(16'(e)));
          if (b[1][7]) begin
            if (e >= 0) v = regs[s] << e;
            else v = 40'($signed(regs[s]) >>> (-e));
            wr(6'(b[1][4:3]), v);
          end
        end
        7'h0D: begin
          x = b[1][5:0];
          v = regs[x];
          if (reg_wide(x)) begin
            a = (regs[RegSp][15:0] & 16'hFFFE) - 16'd2;
            wr(RegSp, 40'(a));
            st_word(a, v[15:0]);
            st_word(a + 16'd1, v[31:16]);
          end else begin
            a = regs[RegSp][15:0] - 16'd1;
            wr(RegSp, 40'(a));
            st_word(a, v[15:0]);
          end
        end
        7'h0E: begin
          x = b[1][5:0];
          if (reg_wide(x)) begin
            a  = regs[RegSp][15:0] & 16'hFFFE;
            w  = rd_word(a);
            w2 = rd_word(a + 16'd1);
            wr_step(RegSp, 40'(a + 16'd2));
            wr(x, extend_for(x, 40'({w2, w}), 32));
          end else begin
            a = regs[RegSp][15:0];
            w = rd_word(a);
            wr_step(RegSp, 40'(a + 16'd1));
            wr(x, extend_for(x, 40'(w), 16));
          end
        end
        7'h0F: begin
          new_rpt = 1;
          wr(RegRptc, 40'(b[1]));
        end
        7'h10, 7'h40: begin
          x = b[1][5:0];
          a = agen_smem(b[2], k16, 0);
          w = rd_word(a);
          if (b[1][7]) wr(x, ext16(w) << 16);
          else wr(x, extend_for(x, 40'(w), 16));
        end
        7'h11, 7'h41: begin
          a = agen_smem(b[2], k16, 0);
          st_word(a, regs[int'(b[1][5:0])][15:0]);
        end
        7'h12, 7'h42: begin
          int sh;
          a = agen_smem(b[2], k16, 0);
          v = regs[int'(b[1][7:6])];
          sh = int'($signed(b[1][4:0]));
          wide = {{56{v[39]}}, v};
          if (sh >= 0) wide = wide <<< sh;
          else wide = wide >>> (-sh);
          if (b[1][5]) begin
            logic signed [95:0] r;
            r = (wide + 96'sh8000) & ~96'shFFFF;
            if (st1_bit(St1Rdm) && wide[15:0] == 16'h8000) r = r & ~96'sh1_0000;
            wide = r;
          end
          if (st1_bit(St1Satd)) begin
            if (wide > 96'sh7FFF_FFFF) wide = 96'sh7FFF_FFFF;
            else if (wide < -96'sh8000_0000) wide = -96'sh8000_0000;
          end
          st_word(a, wide[31:16]);
        end
        7'h13, 7'h43: begin
          x = b[1][5:0];
          a = agen_smem(b[2], k16, 1);
          rd_pair(a, w, w2);
          wr(x, extend_for(x, 40'({w2, w}), 32));
        end
        7'h14, 7'h44: begin
          a = agen_smem(b[2], k16, 1);
          v = regs[int'(b[1][5:0])];
          st_pair(a, v[15:0], v[31:16]);
        end
        7'h15, 7'h45, 7'h31: begin
          fn = int'(b[1][7:4]);
          if (op == 7'h31) begin
            w = k16;
          end else begin
            a = agen_smem(b[2], k16, 0);
            w = rd_word(a);
          end
          // logical functions zero-extend
          if (fn >= 2 && fn <= 4) v = 40'(w);
          else v = ext16(w);
          if (b[1][1]) v = (fn >= 2 && fn <= 4) ? (40'(w) << 16) : (ext16(w) << 16);
          alu_exec(fn, int'(b[1][3:2]), v);
        end
        7'h16, 7'h46: begin
          a = agen_smem(b[2], k16, 1);
          rd_pair(a, w, w2);
          dual_exec(int'(b[1][7:6]), int'(b[1][5:4]), {w2, w});
        end
        7'h17, 7'h47: begin
          a = agen_smem(b[2], k16, 0);
          w = rd_word(a);
          mac_exec(int'(b[1][7:6]), b[1][5], int'(b[1][2:1]), w,
                   regs[int'(RegT0)+int'(b[1][4:3])][15:0]);
        end
        7'h18: begin
          mac_exec(int'(b[1][7:6]), b[1][5], int'(b[1][2:1]),
                   regs[int'(RegT0)+int'(b[1][4:3])][15:0],
                   regs[int'(RegT0)+int'(b[2][7:6])][15:0]);
        end
        7'h19: begin
          a  = agen_xmem(b[2]);
          a2 = agen_cmem(b[1][2:0]);
          cw = rd_word(a2);  // port B reads first
          w  = rd_word(a);
          mac_exec(int'(b[1][7:6]), b[1][5], int'(b[1][4:3]), w, cw);
        end
        7'h1A, 7'h48: begin
          int bitk;
          a = agen_smem(b[2], k16, 0);
          w = rd_word(a);
          bitk = int'(b[1][3:0]);
          set_flag(int'(b[1][5]), w[bitk]);
          kind = int'(b[1][7:6]);
          if (kind == 1) w[bitk] = 1'b1;
          if (kind == 2) w[bitk] = 1'b0;
          if (kind == 3) w[bitk] = !w[bitk];
          if (kind != 0) st_word(a, w);
        end
        7'h1C: begin
          x = b[1][5:0];
          y = b[2][5:0];
          wr(y, extend_for(y, regs[x], reg_width(x)));
        end
        7'h1D: begin
          a  = agen_xmem(b[1]);
          a2 = agen_xmem(b[2]);
          w  = rd_word(a);
          st_word(a2, w);
        end
        7'h1E, 7'h1F, 7'h32, 7'h33: begin
          logic [15:0] sv;
          y  = au_reg(b[1][3:0]);
          sv = (op == 7'h32 || op == 7'h33) ? k16 : regs[au_reg(b[2][7:4])][15:0];
          wr(y, 40'(au_calc(int'(b[1][7:4]), regs[y][15:0], sv)));
        end
        7'h20: begin
          flow_taken  = 1;
          flow_target = pkt_pc + 24'($signed(k16));
        end
        7'h3A: begin
          flow_taken  = 1;
          flow_target = {b[3], b[2], b[1]};
        end
        7'h34: begin
          if (cond_true(b[1])) begin
            flow_taken  = 1;
            flow_target = pkt_pc + 24'($signed({b[3], b[2]}));
          end
        end
        7'h21, 7'h3B, 7'h35: begin
          bit taken;
          logic [23:0] target;
          taken = 1;
          if (op == 7'h21) target = pkt_pc + 24'($signed(k16));
          else if (op == 7'h3B) target = {b[3], b[2], b[1]};
          else begin
            taken  = cond_true(b[1]);
            target = pkt_pc + 24'($signed({b[3], b[2]}));
          end
          if (taken) begin
            a = (regs[RegSp][15:0] & 16'hFFFE) - 16'd4;
            wr(RegSp, 40'(a));
            st_pair(a, regs[RegReta][15:0], {8'h00, regs[RegReta][23:16]});
            st_pair(a + 16'd2, regs[RegCfct][15:0], regs[RegSt1][15:0]);
            wr(RegReta, 40'(next));
            wr(RegCfct, 40'(cfct_now()));
            clear_repeat = 1;
            flow_taken   = 1;
            flow_target  = target;
          end
        end
        7'h22, 7'h49: begin
          logic [15:0] count, e;
          logic [23:0] start;
          lvl = (level_active[0] && !level_active[1]) ? 1 : 0;
          if (op == 7'h22) begin
            count = 16'(b[1]);
            e = 16'(b[2]);
          end else begin
            count = {b[2], b[1]};
            e = {b[4], b[3]};
          end
          start = next;
          new_level[lvl] = 1;
          wr(6'(RegBrc0 + lvl), 40'(count));
          wr(6'(RegRsa0 + 2 * lvl), 40'(start));
          wr(6'(RegRea0 + 2 * lvl), 40'(start + 24'(e)));
        end
        7'h23: set_flag(int'(b[1][5]), regs[int'(b[1][7:6])][b[2][7:2]]);
        7'h28, 7'h29, 7'h2A, 7'h2B, 7'h2C, 7'h2D, 7'h2E, 7'h2F: wr(6'(RegR0 + op[2:0]), 40'(k16));
        7'h30: begin
          x = b[1][5:0];
          wr(x, extend_for(x, 40'({b[3], b[2]}), 16));
        end
        7'h50: begin
          x = b[1][5:0];
          wr(x, extend_for(x, 40'({b[5], b[4], b[3], b[2]}), 32));
        end
        7'h36, 7'h37, 7'h38: begin
          logic [15:0] xw, yw;
          a = agen_xmem(b[2]);
          a2 = agen_xmem(b[3]);
          cw = rd_word(agen_cmem(b[1][2:0]));
          xw = rd_word(a);
          yw = rd_word(a2);
          kind = (op == 7'h36) ? 1 : ((op == 7'h37) ? 2 : 0);
          mac_exec(kind, b[1][7], int'(b[1][6:5]), xw, cw);
          mac_exec(kind, b[1][7], int'(b[1][4:3]), yw, cw);
        end
        7'h3C: begin
          a = agen_smem(b[1], 16'h0000, 0);
          st_word(a, {b[3], b[2]});
        end
        7'h51: begin
          a = agen_smem(b[1], {b[3], b[2]}, 0);
          st_word(a, {b[5], b[4]});
        end
        default: set_fault(FaultIllegal);
      endcase
      if ((op == 7'h20 && k16 == 16'h0000) || (op == 7'h3A && {b[3], b[2], b[1]} == pkt_pc))
        halt = 1;
    endfunction

    function logic [15:0] cfct_now();
      logic [15:0] c;
      c = '0;
      c[7:0] = regs[RegRptc][7:0];
      c[CfctRptAct] = rpt_active;
      c[CfctRptb0Act] = level_active[0];
      c[CfctRptb1Act] = level_active[1];
      return c;
    endfunction

    // -------------------------------------------------------------------------
    // STEP: one packet or one entry pseudo-packet
    // -------------------------------------------------------------------------
    function hii_iss_rec step();
      hii_iss_rec rec;
      info_t i1, i2;
      bit paired;
      logic [39:0] prior[64];
      logic [15:0] before_mem[$];
      logic [23:0] next;
      logic [7:0] second;

      rec = new();
      rec.fault = FaultNone;
      foreach (regs[n]) prior[n] = regs[n];
      wr_idx.delete();
      wr_val.delete();
      step_idx.delete();
      step_val.delete();
      mw_addr.delete();
      mw_data.delete();
      flag_mask = '0;
      flag_val  = '0;

      if (entry_pending) begin
        ext_loads.delete();
        ext_stores.delete();
        do_entry(rec);
        finish_rec(rec, prior);
        return rec;
      end

      pf = FaultNone;
      pkt_pc = pc;
      pkt_user = user_mode();
      ext_loads.delete();
      ext_stores.delete();
      ext.checkpoint();
      flow_taken = 0;
      new_rpt = 0;
      new_level[0] = 0;
      new_level[1] = 0;
      restore_repeat = 0;
      clear_repeat = 0;
      trap_taken = 0;
      halt = 0;
      rec.pc = pc;
      rec.user = pkt_user;

      // packet formation
      i1 = decode(pc);
      paired = 0;
      pkt_len = i1.len;
      second = pbyte(pc + 24'(i1.len));
      if (!i1.pbit && i1.pairable && byte_ok(pc + 24'(i1.len)) && second[7]) begin
        paired = 1;
        i2 = decode(pc + 24'(i1.len));
        pkt_len = i1.len + i2.len;
      end
      rec.len = pkt_len;

      // fetch, legality, privilege
      fetch_ecc_word = -1;
      for (int n = 0; n < int'(pkt_len); n++)
      if (!byte_ok(pc + 24'(n))) fetch_byte_fault(pc + 24'(n));
      // decode reads the byte after a pairable first instruction for its P bit
      if (!i1.pbit && i1.pairable && !byte_ok(pc + 24'(i1.len)))
        fetch_byte_fault(pc + 24'(i1.len));
      if (i1.pbit || !i1.legal) set_fault(FaultIllegal);
      if (paired && !pair_ok(i1, i2)) set_fault(FaultIllegal);
      if (repeat_forbidden(i1, i2, paired)) set_fault(FaultIllegal);
      if (i1.priv || (paired && i2.priv)) set_fault(FaultPrivilege);
      if (forced_fault != FaultNone) begin
        set_fault(forced_fault);
        forced_fault = FaultNone;
      end

      if (pf == FaultNone) begin
        exec(pc);
        if (paired) exec(pc + 24'(i1.len));
      end
      // a store posted while XPAGE has bad parity, unless the packet writes XPAGE too
      if (pf == FaultNone && xpage_bad && ext_stores.size() != 0 && !writes_xpage())
        set_fault_ranked(FaultParity, RankXpageStore);
      if (trap_taken && pf == FaultNone) pf = FaultTrap;

      if (pf != FaultNone) begin
        ext.rollback();
        ext_stores.delete();
        if (pf == FaultEcc && fetch_ecc_word >= 0) itcm_fetch_event(fetch_ecc_word);
        if (pf == FaultLoadBus) begin
          foreach (ext_loads[n]) if (ext_loads[n].error) ext_error_event(4, ext_loads[n].addr);
        end else begin
          ext_loads.delete();
        end
        rec.fault = pf;
        entry_pending = 1;
        entry_slot = int'(pf);
        entry_return = (pf == FaultTrap) ? pc + 24'(pkt_len) : pc;
        wr_idx.delete();
        wr_val.delete();
        step_idx.delete();
        step_val.delete();
        mw_addr.delete();
        mw_data.delete();
        return rec;
      end

      // commit; a reti releases what the cfct it ends names
      if (i1.op == 7'(OpReti)) begin
        rec.release_nmi  = regs[RegCfct][CfctNmiEntry];
        rec.release_line = regs[RegCfct][CfctLineEntry];
      end
      foreach (regs[n]) window_regs[n] = regs[n];
      foreach (wr_idx[n]) commit_reg(wr_idx[n], wr_val[n]);
      foreach (step_idx[n]) commit_reg(step_idx[n], step_val[n]);
      if (flag_mask != '0) begin
        regs[RegSt0][7:0] = (regs[RegSt0][7:0] & ~flag_mask) | (flag_val & flag_mask);
        regs[RegSt0] = regs[RegSt0] & 40'(St0WriteMask);
      end
      foreach (mw_addr[n]) commit_mem(mw_addr[n], mw_data[n]);
      foreach (ext_stores[n])
      if (!ext_stores[n].error) begin
        ext.store(ext_stores[n].addr, ext_stores[n].wide, ext_stores[n].data);
        if (share != null) share.ext_posted();
      end
      rec.halt = halt;

      // next packet, repeat state
      next = flow_taken ? flow_target : pc + 24'(pkt_len);
      if (restore_repeat) begin
        rpt_active = restore_cfct[CfctRptAct];
        level_active[0] = restore_cfct[CfctRptb0Act];
        level_active[1] = restore_cfct[CfctRptb1Act];
        regs[RegRptc] = 40'(restore_cfct[7:0]);
      end else if (clear_repeat) begin
        rpt_active = 0;
        level_active[0] = 0;
        level_active[1] = 0;
      end else begin
        bit repeat_again;
        repeat_again = 0;
        if (rpt_active) begin
          if (regs[RegRptc][7:0] != 8'h00) begin
            regs[RegRptc] = regs[RegRptc] - 40'd1;
            repeat_again = 1;
            next = pc;
          end else begin
            rpt_active = 0;
          end
        end
        if (!repeat_again && !flow_taken) next = loop_back(pc, next);
        if (new_rpt) rpt_active = 1;
        if (new_level[0]) level_active[0] = 1;
        if (new_level[1]) level_active[1] = 1;
      end
      pc = next;
      finish_rec(rec, prior);
      return rec;
    endfunction

    function bit writes_xpage();
      foreach (mw_addr[n]) if (mw_addr[n] == XpageAddr) return 1;
      return 0;
    endfunction

    // Block-repeat loop-back at the packet at address pc
    function logic [23:0] loop_back(logic [23:0] at, logic [23:0] next);
      if (level_active[1] && at == regs[RegRea1][23:0]) begin
        if (regs[RegBrc1][15:0] != 16'h0000) begin
          regs[RegBrc1] = regs[RegBrc1] - 40'd1;
          return regs[RegRsa1][23:0];
        end
        level_active[1] = 0;
      end
      if (level_active[0] && at == regs[RegRea0][23:0]) begin
        if (regs[RegBrc0][15:0] != 16'h0000) begin
          regs[RegBrc0] = regs[RegBrc0] - 40'd1;
          return regs[RegRsa0][23:0];
        end
        level_active[0] = 0;
      end
      return next;
    endfunction

    function bit pair_ok(info_t a, info_t b);
      if (!b.legal || !b.pairable || b.flow) return 0;
      if (a.len + b.len > MaxPacketBytes) return 0;
      if (a.mac + b.mac > 2 || a.alu + b.alu > 1 || a.sh + b.sh > 1) return 0;
      if (a.au + b.au > 1 || a.ad + b.ad > 1 || a.mv + b.mv > 1) return 0;
      if (a.rd + b.rd > 2 || a.coef + b.coef > 1 || a.wr + b.wr > 2) return 0;
      if ((a.wregs & b.wregs) != '0 || (a.wflags & b.wflags) != '0) return 0;
      return 1;
    endfunction

    // Repeated packet and last packet of an active block
    function bit repeat_forbidden(info_t a, info_t b, bit paired);
      bit has_flow;
      bit at_end;
      has_flow = a.no_repeat || (paired && b.no_repeat);
      at_end = (level_active[0] && pc == regs[RegRea0][23:0]) ||
          (level_active[1] && pc == regs[RegRea1][23:0]);
      return has_flow && (rpt_active || at_end);
    endfunction

    // The MPU checks an entry's frame push as supervisor writes, and a region with bad parity
    // denies it as well
    function bit frame_allowed(logic [15:0] base);
      for (int n = 0; n < 4; n++) if (!mpu_permits(24'(base + 16'(n)), 1, 0, MpuWrite)) return 0;
      return 1;
    endfunction

    // Entry pseudo-packet
    function void do_entry(hii_iss_rec rec);
      logic [15:0] base;
      logic [39:0] st1;
      int unsigned slot;
      entry_pending = 0;
      slot = entry_slot;
      pkt_user = 0;
      base = (regs[RegSsp][15:0] & 16'hFFFE) - 16'd4;
      rec.entry = 1;
      rec.len = 0;
      rec.user = user_mode();
      if (int'(base) + 4 > int'(dtcm_words) || !frame_allowed(base)) begin
        slot = int'(FaultEntry);
        regs[RegReta] = '0;
        regs[RegCfct] = '0;
        regs[RegSsp] = 40'(16'(dtcm_words));
        regs[RegSt1] = 40'(St1ResetValue);
        regs[RegRptc] = '0;
        regs[RegBrc0] = '0;
        regs[RegBrc1] = '0;
        regs[RegRsa0] = '0;
        regs[RegRsa1] = '0;
        regs[RegRea0] = '0;
        regs[RegRea1] = '0;
      end else begin
        dmem[base]   = regs[RegReta][15:0];
        dmem[base+1] = {8'h00, regs[RegReta][23:16]};
        dmem[base+2] = regs[RegCfct][15:0];
        dmem[base+3] = regs[RegSt1][15:0];
        for (int n = 0; n < 4; n++) begin
          mw_addr.push_back(base + 16'(n));
          mw_data.push_back(dmem[base+n]);
        end
        regs[RegSsp] = 40'(base);
        regs[RegReta] = 40'(entry_return);
        regs[RegCfct] = 40'(cfct_now());
        if (slot == int'(FaultNmi)) regs[RegCfct][CfctNmiEntry] = 1'b1;
        if (slot >= FirstIrqSlot) regs[RegCfct][CfctLineEntry] = 1'b1;
        st1 = regs[RegSt1];
        st1[St1Intm] = 1'b1;
        st1[St1Um] = 1'b0;
        regs[RegSt1] = st1;
      end
      rpt_active = 0;
      level_active[0] = 0;
      level_active[1] = 0;
      pc = regs[RegVbr][23:0] + 24'(VectorSlotBytes * slot);
      rec.pc = pc;
      rec.fault = FaultNone;
    endfunction

    function void finish_rec(hii_iss_rec rec, logic [39:0] prior[64]);
      for (int n = 0; n < 64; n++) begin
        if (regs[n] != prior[n]) begin
          rec.reg_idx.push_back(6'(n));
          rec.reg_val.push_back(regs[n]);
        end
      end
      foreach (mw_addr[n]) begin
        rec.mem_addr.push_back(mw_addr[n]);
        rec.mem_data.push_back(mw_data[n]);
      end
    endfunction

  endclass

endpackage
