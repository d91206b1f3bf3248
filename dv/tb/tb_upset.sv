// Soft-error injection into the SRAM models and register files of the top.
module tb_upset #(
    parameter int unsigned ITCM_KB = 32,
    parameter int unsigned DTCM_KB = 64,
    parameter int unsigned DTCM_BANKS = 16,
    parameter int unsigned ICACHE_KB = 8
);

  import hii_pkg::*;

  // ---------------------------------------------------------------------------
  // ARRAYS
  // ---------------------------------------------------------------------------
  localparam int unsigned ItcmWords = ITCM_KB * 256;
  localparam int unsigned ItcmWidth = 32 + ImemCheckWidth;
  localparam int unsigned DtcmBanks = DTCM_BANKS;
  localparam int unsigned BankRows = DTCM_KB * 512 / DTCM_BANKS;
  localparam int unsigned DtcmWidth = 16 + DmemCheckWidth;
  localparam int unsigned DtcmWords = DtcmBanks * BankRows;
  localparam int unsigned AddrBits = $clog2(DtcmWords);
  localparam int unsigned BankBits = $clog2(DtcmBanks);
  localparam int unsigned RowBits = $clog2(BankRows);
  localparam int unsigned CodeBits = 64;

  // Instruction cache: the tag RAM holds both ways of a set in one row, way 0 in the low bits,
  // and each way has its own data RAM of one row per line word. Lines are 16 bytes.
  localparam int unsigned CacheWays = 2;
  localparam int unsigned CacheSets = ICACHE_KB * 1024 / (CacheWays * 16);
  localparam int unsigned CacheLineWords = 4;
  localparam int unsigned CacheTagWidth = PcWidth - 2 - $clog2(CacheSets) - $clog2(CacheLineWords);
  localparam int unsigned CtagWidth = CacheTagWidth + 1 + 6;  // tag, valid and check bits
  localparam int unsigned CtagWords = CacheWays * CacheSets;
  localparam int unsigned CdataRows = CacheSets * CacheLineWords;
  localparam int unsigned CdataWidth = 32 + ImemCheckWidth;
  localparam int unsigned CdataWords = CacheWays * CdataRows;

  typedef logic [CodeBits-1:0] code_t;

  // Reads and writes of one word seen at the SRAM ports
  typedef struct {
    longint unsigned first_read;
    longint unsigned last_read;
    int unsigned     reads;
    longint unsigned first_write;
    longint unsigned last_write;
    int unsigned     writes;
  } access_t;

  tb_reg_upset u_reg ();

  // ---------------------------------------------------------------------------
  // PLAN OF THE RUN
  // ---------------------------------------------------------------------------
  string array_name = "";  // itcm, dtcm, ctag, cdata or reg
  int unsigned target_addr;  // ITCM word, DTCM word address, cache entry or word, register bit
  int unsigned target_way;  // cache way and its row (set of a tag, set and word of data)
  logic [BankBits-1:0] target_bank;
  int unsigned target_row;
  string bit_text = "";
  code_t flip_mask = '0;
  longint unsigned inject_cycle = 0;
  bit armed = 0;
  bit injected = 0;
  string inject_text = "none";

  // state of the upset word after the injection
  code_t word_before;
  code_t word_after;
  code_t word_last;
  string word_state = "none";

  // first ECC or parity fault, first other fault and the NMI, after the injection
  bit fault_seen = 0;
  string fault_text = "none";
  bit other_seen = 0;
  string other_text = "none";
  bit nmi_seen = 0;
  longint unsigned nmi_cycle = 0;

  // fault forced on the model at the packet that consumes the upset (directed runs)
  bit model_armed = 0;
  pc_t model_pc;
  int unsigned model_hit;
  fault_e model_slot;
  int unsigned model_hits = 0;
  int unsigned model_packet = 0;
  longint last_packets = -1;

  // access log of a clean run
  string log_path = "";
  access_t itcm_log[int unsigned];
  access_t dtcm_log[int unsigned];
  access_t ctag_log[int unsigned];
  access_t cdata_log[int unsigned];

  bit verbose = 0;  // upset lines only in runs with an upset plusarg
  bit result_printed = 0;
  string readout_text = "not-run";

  // ---------------------------------------------------------------------------
  // PLUSARGS
  // ---------------------------------------------------------------------------
  function automatic void plan_error(string why);
    $display("UPSET-ERROR %s", why);
    $display("0 passed, 1 failed");
    $fatal(1, "bad upset plusargs");
  endfunction

  function automatic void parse_bits(string text, int unsigned width);
    int unsigned position;
    string item;
    int start;
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        item = text.substr(start, i - 1);
        if ($sscanf(item, "%d", position) != 1 || position >= width)
          plan_error($sformatf("bit '%s' is not a bit of a %0d-bit word", item, width));
        if (flip_mask[position]) plan_error($sformatf("bit %0d named twice", position));
        flip_mask[position] = 1'b1;
        start = i + 1;
      end
    end
  endfunction

  function automatic void read_plan();
    string text;
    logic [BankBits-1:0] bank;
    int unsigned row;
    verbose = $value$plusargs("upset_%s", text);
    void'($value$plusargs("upset_log=%s", log_path));
    if ($value$plusargs("upset_model=%s", text)) begin
      logic [3:0] slot;
      if ($sscanf(text, "%h,%d,%d", model_pc, model_hit, slot) != 3 || model_hit == 0)
        plan_error($sformatf("+upset_model=%s is not PC,HIT,SLOT", text));
      model_slot  = fault_e'(slot);
      model_armed = 1;
    end
    if (!$value$plusargs("upset_array=%s", array_name)) return;
    if (!$value$plusargs("upset_cycle=%d", inject_cycle)) plan_error("no +upset_cycle");
    case (array_name)
      "itcm", "dtcm": begin
        if (!$value$plusargs("upset_addr=%h", target_addr)) plan_error("no +upset_addr");
        if (!$value$plusargs("upset_bits=%s", bit_text)) plan_error("no +upset_bits");
        if (array_name == "itcm") begin
          if (target_addr >= ItcmWords) plan_error("ITCM word outside the array");
          parse_bits(bit_text, ItcmWidth);
        end else begin
          if (target_addr >= DtcmWords) plan_error("DTCM word outside the array");
          parse_bits(bit_text, DtcmWidth);
          tb_top.dtcm_place(AddrBits'(target_addr), bank, row);
          target_bank = bank;
          target_row  = row;
        end
      end
      "ctag", "cdata": begin
        if (!$value$plusargs("upset_addr=%h", target_addr)) plan_error("no +upset_addr");
        if (!$value$plusargs("upset_bits=%s", bit_text)) plan_error("no +upset_bits");
        if (array_name == "ctag") begin
          if (target_addr >= CtagWords) plan_error("cache tag entry outside the array");
          parse_bits(bit_text, CtagWidth);
          target_way = target_addr / CacheSets;
          target_row = target_addr % CacheSets;
        end else begin
          if (target_addr >= CdataWords) plan_error("cache data word outside the array");
          parse_bits(bit_text, CdataWidth);
          target_way = target_addr / CdataRows;
          target_row = target_addr % CdataRows;
        end
      end
      "reg": begin
        // a directed run names the bit as the upset lines print it (+upset_reg=pfu.com brc1 parity)
        if ($value$plusargs("upset_reg=%s", text)) begin
          target_addr = u_reg.find(text);
          if (target_addr >= u_reg.bits()) plan_error($sformatf("no register bit '%s'", text));
        end else if (!$value$plusargs("upset_bit=%d", target_addr)) begin
          plan_error("no +upset_bit or +upset_reg");
        end
        bit_text = $sformatf("%0d", target_addr);
      end
      default: plan_error($sformatf("unknown array '%s'", array_name));
    endcase
    armed = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // INJECTION AND WORD STATE
  // ---------------------------------------------------------------------------
  function automatic bit due();
    return armed && !injected && tb_top.cycle >= inject_cycle;
  endfunction

  function automatic string place_text();
    if (array_name == "dtcm")
      return $sformatf("addr=%04h bank=%0d row=%0d", target_addr, target_bank, target_row);
    if (array_name == "ctag" || array_name == "cdata")
      return $sformatf("addr=%04h way=%0d row=%0d", target_addr, target_way, target_row);
    return $sformatf("addr=%04h", target_addr);
  endfunction

  // The word that this run upset still holds exactly the one flipped bit and nothing else
  // changed it. Every reader corrects such a word, so it is latent until the scrubber visits.
  function automatic bit latent_dtcm(int unsigned addr, logic [63:0] code);
    return array_name == "dtcm" && injected && addr == target_addr && $countones(flip_mask) == 1 &&
        code === 64'(word_after);
  endfunction

  function automatic void note_injection(code_t old_code, code_t new_code);
    injected = 1;
    word_before = old_code;
    word_after = new_code;
    word_last = new_code;
    word_state = "upset";
    inject_text = $sformatf("array=%s %s bits=%s cycle=%0d", array_name, place_text(), bit_text,
                            tb_top.cycle);
    $display("UPSET-INJECT %s old=%0h new=%0h", inject_text, old_code, new_code);
  endfunction

  // A read of the upset word at its SRAM, which may or may not reach a packet
  function automatic void note_read();
    if (word_state != "upset" || tb_top.finished) return;
    $display("UPSET-READ cycle=%0d", tb_top.cycle);
  endfunction

  // A change of the upset word: back to the word before the upset, or rewritten
  function automatic void track_word(code_t now);
    if (now === word_last) return;
    word_last = now;
    if (now === word_after) word_state = "upset";
    else if (now === word_before) word_state = "restored";
    else word_state = "rewritten";
    $display("UPSET-WORD cycle=%0d state=%s code=%0h", tb_top.cycle, word_state, now);
  endfunction

  function automatic void inject_register();
    int unsigned position;
    string name;
    if (u_reg.bits() == 0) begin
      injected = 1;
      inject_text =
          $sformatf("array=reg bit=%s cycle=%0d none=no-register-bits", bit_text, tb_top.cycle);
      $display("UPSET-INJECT %s", inject_text);
      return;
    end
    injected = 1;
    position = target_addr % u_reg.bits();
    name = u_reg.flip(position);
    inject_text = $sformatf("array=reg bit=%0d name=%s cycle=%0d%s", position, name, tb_top.cycle,
                            u_reg.config_text());
    word_state = "register";
    $display("UPSET-INJECT %s", inject_text);
  endfunction

  // ---------------------------------------------------------------------------
  // ACCESS LOG
  // ---------------------------------------------------------------------------
  function automatic void log_access(ref access_t log[int unsigned], input int unsigned word,
                                     input bit write);
    access_t entry;
    if (!log.exists(word)) entry = '{0, 0, 0, 0, 0, 0};
    else entry = log[word];
    if (write) begin
      if (entry.writes == 0) entry.first_write = tb_top.cycle;
      entry.last_write = tb_top.cycle;
      entry.writes++;
    end else begin
      if (entry.reads == 0) entry.first_read = tb_top.cycle;
      entry.last_read = tb_top.cycle;
      entry.reads++;
    end
    log[word] = entry;
  endfunction

  function automatic int unsigned bank_word(logic [BankBits-1:0] bank, logic [RowBits-1:0] row);
    return 32'({bank[BankBits-1:1], row, bank[0]});
  endfunction

  function automatic bit logging();
    return log_path != "" && tb_top.running && !tb_top.finished;
  endfunction

  // One line per word: array, word, then first, last and count of reads and of writes
  function automatic void write_log();
    int fd;
    if (log_path == "") return;
    fd = $fopen(log_path, "w");
    if (fd == 0) begin
      $display("UPSET-ERROR cannot write %s", log_path);
      return;
    end
    foreach (itcm_log[w])
    $fdisplay(
        fd,
        "itcm %04h %0d %0d %0d %0d %0d %0d",
        w,
        itcm_log[w].first_read,
        itcm_log[w].last_read,
        itcm_log[w].reads,
        itcm_log[w].first_write,
        itcm_log[w].last_write,
        itcm_log[w].writes
    );
    foreach (dtcm_log[w])
    $fdisplay(
        fd,
        "dtcm %04h %0d %0d %0d %0d %0d %0d",
        w,
        dtcm_log[w].first_read,
        dtcm_log[w].last_read,
        dtcm_log[w].reads,
        dtcm_log[w].first_write,
        dtcm_log[w].last_write,
        dtcm_log[w].writes
    );
    foreach (ctag_log[w])
    $fdisplay(
        fd,
        "ctag %04h %0d %0d %0d %0d %0d %0d",
        w,
        ctag_log[w].first_read,
        ctag_log[w].last_read,
        ctag_log[w].reads,
        ctag_log[w].first_write,
        ctag_log[w].last_write,
        ctag_log[w].writes
    );
    foreach (cdata_log[w])
    $fdisplay(
        fd,
        "cdata %04h %0d %0d %0d %0d %0d %0d",
        w,
        cdata_log[w].first_read,
        cdata_log[w].last_read,
        cdata_log[w].reads,
        cdata_log[w].first_write,
        cdata_log[w].last_write,
        cdata_log[w].writes
    );
    $fclose(fd);
  endfunction

  // ---------------------------------------------------------------------------
  // ITCM
  // ---------------------------------------------------------------------------
  initial begin
    forever begin
      @(negedge tb_top.clk);
      if (!tb_top.running) continue;
      if (array_name == "itcm" && due()) begin
        code_t old_code;
        old_code = code_t'(tb_top.u_dut.gen_tile[0].u_tile.u_itcm.u_sram.mem_q[target_addr]);
        tb_top.u_dut.gen_tile[0].u_tile.u_itcm.u_sram.mem_q[target_addr] = ItcmWidth'(old_code ^ flip_mask);
        note_injection(old_code, old_code ^ flip_mask);
      end
      if (array_name == "itcm" && injected) begin
        track_word(code_t'(tb_top.u_dut.gen_tile[0].u_tile.u_itcm.u_sram.mem_q[target_addr]));
        if (tb_top.u_dut.gen_tile[0].u_tile.u_itcm.u_sram.req_i && !tb_top.u_dut.gen_tile[0].u_tile.u_itcm.u_sram.we_i &&
            int'(tb_top.u_dut.gen_tile[0].u_tile.u_itcm.u_sram.addr_i) == target_addr)
          note_read();
      end
      if (logging() && tb_top.u_dut.gen_tile[0].u_tile.u_itcm.u_sram.req_i)
        log_access(itcm_log, int'(tb_top.u_dut.gen_tile[0].u_tile.u_itcm.u_sram.addr_i),
                   tb_top.u_dut.gen_tile[0].u_tile.u_itcm.u_sram.we_i);
    end
  end

  // ---------------------------------------------------------------------------
  // DTCM BANKS
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < DtcmBanks; b++) begin : gen_bank
    localparam logic [BankBits-1:0] Bank = BankBits'(b);

    initial begin
      logic [RowBits-1:0] row;
      forever begin
        @(negedge tb_top.clk);
        if (!tb_top.running) continue;
        if (array_name == "dtcm" && target_bank == Bank) begin
          if (due()) begin
            code_t old_code;
            old_code = code_t'(tb_top.u_dut.u_dmem.gen_bank[b].u_sram.mem_q[target_row]);
            tb_top.u_dut.u_dmem.gen_bank[b].u_sram.mem_q[target_row] =
                DtcmWidth'(old_code ^ flip_mask);
            note_injection(old_code, old_code ^ flip_mask);
          end
          if (injected) begin
            track_word(code_t'(tb_top.u_dut.u_dmem.gen_bank[b].u_sram.mem_q[target_row]));
            if (tb_top.u_dut.u_dmem.gen_bank[b].u_sram.req_i &&
                !tb_top.u_dut.u_dmem.gen_bank[b].u_sram.we_i &&
                int'(tb_top.u_dut.u_dmem.gen_bank[b].u_sram.addr_i) == target_row)
              note_read();
          end
        end
        if (logging() && tb_top.u_dut.u_dmem.gen_bank[b].u_sram.req_i) begin
          row = RowBits'(tb_top.u_dut.u_dmem.gen_bank[b].u_sram.addr_i);
          log_access(dtcm_log, bank_word(Bank, row), tb_top.u_dut.u_dmem.gen_bank[b].u_sram.we_i);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // INSTRUCTION CACHE
  // ---------------------------------------------------------------------------
  // A tag row read or written counts for the entries of both ways
  initial begin
    logic [CacheWays*CtagWidth-1:0] row_code;
    int unsigned set;
    forever begin
      @(negedge tb_top.clk);
      if (!tb_top.running) continue;
      if (array_name == "ctag" && due()) begin
        code_t old_code;
        row_code = tb_top.u_dut.gen_tile[0].u_tile.u_icache.u_tag.mem_q[target_row];
        old_code = code_t'(row_code[target_way*CtagWidth+:CtagWidth]);
        row_code[target_way*CtagWidth+:CtagWidth] = CtagWidth'(old_code ^ flip_mask);
        tb_top.u_dut.gen_tile[0].u_tile.u_icache.u_tag.mem_q[target_row] = row_code;
        note_injection(old_code, old_code ^ flip_mask);
      end
      if (array_name == "ctag" && injected) begin
        row_code = tb_top.u_dut.gen_tile[0].u_tile.u_icache.u_tag.mem_q[target_row];
        track_word(code_t'(row_code[target_way*CtagWidth+:CtagWidth]));
        if (tb_top.u_dut.gen_tile[0].u_tile.u_icache.u_tag.req_i && !tb_top.u_dut.gen_tile[0].u_tile.u_icache.u_tag.we_i &&
            int'(tb_top.u_dut.gen_tile[0].u_tile.u_icache.u_tag.addr_i) == target_row)
          note_read();
      end
      if (logging() && tb_top.u_dut.gen_tile[0].u_tile.u_icache.u_tag.req_i) begin
        set = int'(tb_top.u_dut.gen_tile[0].u_tile.u_icache.u_tag.addr_i);
        for (int unsigned way = 0; way < CacheWays; way++) begin
          log_access(ctag_log, way * CacheSets + set, tb_top.u_dut.gen_tile[0].u_tile.u_icache.u_tag.we_i);
        end
      end
    end
  end

  for (genvar w = 0; w < CacheWays; w++) begin : gen_cache_way
    initial begin
      forever begin
        @(negedge tb_top.clk);
        if (!tb_top.running) continue;
        if (array_name == "cdata" && target_way == w) begin
          if (due()) begin
            code_t old_code;
            old_code = code_t'(tb_top.u_dut.gen_tile[0].u_tile.u_icache.gen_way[w].u_data.mem_q[target_row]);
            tb_top.u_dut.gen_tile[0].u_tile.u_icache.gen_way[w].u_data.mem_q[target_row] =
                CdataWidth'(old_code ^ flip_mask);
            note_injection(old_code, old_code ^ flip_mask);
          end
          if (injected) begin
            track_word(code_t'(tb_top.u_dut.gen_tile[0].u_tile.u_icache.gen_way[w].u_data.mem_q[target_row]));
            if (tb_top.u_dut.gen_tile[0].u_tile.u_icache.gen_way[w].u_data.req_i &&
                !tb_top.u_dut.gen_tile[0].u_tile.u_icache.gen_way[w].u_data.we_i &&
                int'(tb_top.u_dut.gen_tile[0].u_tile.u_icache.gen_way[w].u_data.addr_i) == target_row)
              note_read();
          end
        end
        if (logging() && tb_top.u_dut.gen_tile[0].u_tile.u_icache.gen_way[w].u_data.req_i)
          log_access(cdata_log,
                     w * CdataRows + int'(tb_top.u_dut.gen_tile[0].u_tile.u_icache.gen_way[w].u_data.addr_i),
                     tb_top.u_dut.gen_tile[0].u_tile.u_icache.gen_way[w].u_data.we_i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REGISTERS, TRACE AND NMI
  // ---------------------------------------------------------------------------
  // A record seen at a negedge is checked by the bench at the next posedge as packet
  // packets + 1. Records after the bench has stopped checking are marked late.
  function automatic string record_text(pc_t pc, fault_e fault);
    string packet;
    packet = tb_top.finished ? "late" : $sformatf("%0d", tb_top.packets + 1);
    return $sformatf("packet=%s pc=%06h slot=%0d cycle=%0d", packet, pc, fault, tb_top.cycle + 1);
  endfunction

  function automatic void watch_trace();
    fault_e fault;
    bit entry_fault;
    fault = tb_top.trace.fault;
    if (!tb_top.trace.valid || fault == FaultNone) return;
    entry_fault = array_name == "reg" && fault == FaultEntry;
    if ((fault == FaultEcc || fault == FaultParity || entry_fault) && !fault_seen) begin
      fault_seen = 1;
      fault_text = record_text(tb_top.trace.pc, fault);
      $display("UPSET-FAULT %s", fault_text);
    end else if (fault != FaultEcc && fault != FaultParity && !other_seen) begin
      other_seen = 1;
      other_text = record_text(tb_top.trace.pc, fault);
      $display("UPSET-OTHER-FAULT %s", other_text);
    end
  endfunction

  // The model's next step is packet packets + 1 at its pc unless an entry is pending
  function automatic void force_model();
    if (longint'(tb_top.packets) == last_packets) return;
    last_packets = longint'(tb_top.packets);
    if (tb_top.iss.entry_pending || tb_top.iss.pc != model_pc) return;
    model_hits++;
    if (model_hits != model_hit) return;
    model_armed  = 0;
    model_packet = tb_top.packets + 1;
    tb_top.iss.force_fault(model_slot);
    $display("UPSET-MODEL packet=%0d pc=%06h slot=%0d", model_packet, model_pc, model_slot);
  endfunction

  // The model keeps no configuration parity, so it is told of a slot 10 that the design takes
  // at a packet while the upset MPU register or XPAGE holds bad parity. Each such packet is
  // forced once, and the campaign judges whether the entry was one that faults.
  longint followed_packets = -1;
  int unsigned followed = 0;

  function automatic void follow_config_fault();
    if (!tb_top.trace.valid || tb_top.trace.entry || tb_top.trace.fault != FaultParity) return;
    if (longint'(tb_top.packets) == followed_packets || tb_top.iss.entry_pending) return;
    if (!u_reg.slot10_entry_bad()) return;
    followed_packets = longint'(tb_top.packets);
    followed++;
    tb_top.iss.force_fault(FaultParity);
    $display("UPSET-FOLLOW packet=%0d pc=%06h slot=%0d", tb_top.packets + 1, tb_top.trace.pc,
             FaultParity);
  endfunction

  initial begin
    int unsigned itcm_size;
    int unsigned bank_size;
    int unsigned tag_rows;
    int unsigned tag_bits;
    int unsigned data_rows;
    int unsigned data_bits;
    read_plan();
    if (verbose)
      $display(
          "UPSET-INFO itcm_words=%0d itcm_width=%0d dtcm_words=%0d dtcm_width=%0d %s reg_bits=%0d %s",
          ItcmWords,
          ItcmWidth,
          DtcmWords,
          DtcmWidth,
          $sformatf(
              "dtcm_banks=%0d ctag_words=%0d ctag_width=%0d ctag_data=%0d cdata_words=%0d %s",
              DtcmBanks,
              CtagWords,
              CtagWidth,
              CacheTagWidth + 1,
              CdataWords,
              $sformatf(
                  "cdata_width=%0d cache_sets=%0d", CdataWidth, CacheSets
              )
          ),
          u_reg.bits(),
          $sformatf("cfg_bits=%0d", u_reg.config_bits())
      );
    itcm_size = $size(tb_top.u_dut.gen_tile[0].u_tile.u_itcm.u_sram.mem_q);
    bank_size = $size(tb_top.u_dut.u_dmem.gen_bank[0].u_sram.mem_q);
    if (verbose && (itcm_size != ItcmWords || bank_size != BankRows))
      plan_error("the SRAM models do not have the sizes of the top's parameters");
    tag_rows  = $size(tb_top.u_dut.gen_tile[0].u_tile.u_icache.u_tag.mem_q);
    tag_bits  = $bits(tb_top.u_dut.gen_tile[0].u_tile.u_icache.u_tag.mem_q[0]);
    data_rows = $size(tb_top.u_dut.gen_tile[0].u_tile.u_icache.gen_way[0].u_data.mem_q);
    data_bits = $bits(tb_top.u_dut.gen_tile[0].u_tile.u_icache.gen_way[0].u_data.mem_q[0]);
    if (verbose && (tag_rows != CacheSets || tag_bits != CacheWays * CtagWidth ||
                    data_rows != CdataRows || data_bits != CdataWidth))
      plan_error($sformatf(
                 "the cache RAM models do not have the shapes of a %0d KB two-way cache", ICACHE_KB
                 ));
    forever begin
      @(negedge tb_top.clk);
      if (!tb_top.running) continue;
      if (array_name == "reg" && due()) inject_register();
      if (model_armed && !tb_top.finished) force_model();
      if (injected && array_name == "reg" && !tb_top.finished) follow_config_fault();
      if (injected) begin
        watch_trace();
        if (tb_top.err_nmi && !nmi_seen && !tb_top.finished) begin
          nmi_seen  = 1;
          nmi_cycle = tb_top.cycle;
          $display("UPSET-NMI cycle=%0d", nmi_cycle);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ERROR UNIT READOUT AND SCRUBBER
  // ---------------------------------------------------------------------------
  localparam logic [31:0] WindowBase = 32'h0020_0000;
  localparam logic [31:0] DtcmBase = 32'h0010_0000;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam daddr_t FeStatus = 16'h8200;
  localparam daddr_t FeAddrHi = 16'h8202;
  localparam daddr_t CntItcmC = 16'h8210;
  localparam daddr_t CntReg = 16'h8214;
  localparam daddr_t CntDtcmC = 16'h8220;
  localparam daddr_t CntDtcmULast = 16'h823E;
  localparam daddr_t WdtCount = 16'h8242;
  localparam daddr_t ScrubCtrl = 16'h8320;
  localparam int unsigned ReadoutCycles = 20000;  // bound on one readout through the slave
  localparam int unsigned NmiWaitCycles = 8;

  int unsigned scrub_rate = 0;  // DTCM scrub step distance, 0 leaves the scrubber off
  int unsigned scrub_wait = 0;  // cycles end_of_test waits for the scrubber's NMI
  logic [6:0] expected_syndrome;
  bit readout_error;
  string readout_lines[$];

  function automatic logic [31:0] window_address(daddr_t addr);
    return WindowBase + 32'({addr - MmrBase, 1'b0});
  endfunction

  task automatic read_register_pair(input daddr_t addr, output word_t low, output word_t high);
    logic [31:0] data;
    logic [ 1:0] resp;
    tb_top.u_dma.read32(window_address(addr), data, resp);
    if (resp != RespOkay) readout_error = 1;
    low  = data[15:0];
    high = data[31:16];
  endtask

  // One snapshot of the capture, every counter and NMI_STATUS, as one line for the campaign
  task automatic read_error_unit(input string phase);
    /* verilator lint_off UNUSEDSIGNAL */
    word_t status, addr_lo, addr_hi, syndrome, low, high, nmi_status;  // reserved bits read as zero
    /* verilator lint_on UNUSEDSIGNAL */
    string capture;
    string counters;
    readout_error = 0;
    read_register_pair(FeStatus, status, addr_lo);
    read_register_pair(FeAddrHi, addr_hi, syndrome);
    counters = "";
    for (daddr_t a = CntItcmC; a <= CntReg; a += 2) begin
      read_register_pair(a, low, high);
      counters = {counters, $sformatf(" c%04h=%0d c%04h=%0d", a, low, a + 16'd1, high)};
    end
    for (daddr_t a = CntDtcmC; a <= CntDtcmULast; a += 2) begin
      read_register_pair(a, low, high);
      counters = {counters, $sformatf(" c%04h=%0d c%04h=%0d", a, low, a + 16'd1, high)};
    end
    read_register_pair(WdtCount, low, nmi_status);
    capture = $sformatf(
        "status=%04h addr=%02h%04h bank=%0d synd=%02h",
        status,
        addr_hi[7:0],
        addr_lo,
        addr_hi[12:8],
        syndrome[6:0]
    );
    readout_lines.push_back($sformatf(
                            "UPSET-READOUT phase=%s %s nmi_status=%04h pin=%0b bus_error=%0b%s",
                            phase,
                            capture,
                            nmi_status,
                            tb_top.err_nmi,
                            readout_error,
                            counters
                            ));
  endtask

  // Syndrome of the upset word from the encoder of the bench: check bits of its data against
  // its stored check bits
  task automatic find_syndrome();
    /* verilator lint_off UNUSEDSIGNAL */
    if (array_name == "itcm") begin
      logic [ItcmWidth-1:0] code;
      tb_top.encode_itcm(word_after[31:0], code);
      expected_syndrome = 7'(code[ItcmWidth-1:32] ^ word_after[ItcmWidth-1:32]);
    end else begin
      logic [DtcmWidth-1:0] code;
      tb_top.encode_dtcm(word_after[15:0], code);
      expected_syndrome = 7'(code[DtcmWidth-1:16] ^ word_after[DtcmWidth-1:16]);
    end
    /* verilator lint_on UNUSEDSIGNAL */
  endtask

  // The upset word through the slave. This read stands for the scrubber's pass over a word
  // that still holds an uncorrectable upset, because the scrubber needs up to a full pass to
  // reach it; the scrubber itself is tested in the ITCM and DTCM unit tests.
  task automatic read_upset_word();
    logic [31:0] address;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] data;  // an uncorrectable word reads as no data
    /* verilator lint_on UNUSEDSIGNAL */
    logic [1:0] resp;
    bit pin;
    if (array_name == "itcm") begin
      address = {target_addr[29:0], 2'b00};
    end else begin
      address = DtcmBase + {target_addr[30:1], 2'b00};
      // the bench's own slave checker then allows the error response
      tb_top.dtcm_poisoned[target_addr] = 1;
    end
    tb_top.u_dma.read32(address, data, resp);
    pin = tb_top.err_nmi;
    for (int i = 0; i < NmiWaitCycles && !pin; i++) begin
      @(negedge tb_top.clk);
      pin = tb_top.err_nmi;
    end
    readout_lines.push_back($sformatf(
                            "UPSET-DMA-READ address=%08h resp=%0d pin=%0b", address, resp, pin));
  endtask

  // Waits at most scrub_wait cycles for the error NMI of a scrubber pass
  task automatic wait_scrubber();
    int unsigned waited;
    waited = 0;
    while (!tb_top.err_nmi && waited < scrub_wait) begin
      @(negedge tb_top.clk);
      waited++;
    end
    readout_lines.push_back($sformatf("UPSET-SCRUB-WAIT cycles=%0d pin=%0b", waited, tb_top.err_nmi
                            ));
  endtask

  task automatic readout_steps();
    bit tcm;
    tcm = array_name == "itcm" || array_name == "dtcm";
    if (tcm) find_syndrome();
    if (scrub_rate != 0) wait_scrubber();
    read_error_unit("end");
    if (tcm && scrub_rate == 0 && $countones(flip_mask) == 2 && word_state == "upset") begin
      read_upset_word();
      read_error_unit("dma");
    end
  endtask

  // Bounded, so that a hung register bus still ends the run with its result line
  task automatic read_out();
    bit done;
    done = 0;
    fork
      begin
        readout_steps();
        done = 1;
      end
      begin
        repeat (ReadoutCycles + scrub_wait) @(negedge tb_top.clk);
      end
    join_any
    disable fork;
    foreach (readout_lines[i]) $display("%s", readout_lines[i]);
    if (array_name == "itcm" || array_name == "dtcm")
      $display("UPSET-SYNDROME synd=%02h", expected_syndrome);
    readout_text = done ? "done" : "time-out";
  endtask

  // +upset_scrub=RATE,WAIT enables the DTCM scrubber with RATE cycles between steps, and the
  // end of the run waits up to WAIT cycles for its error NMI
  task automatic start_scrubber();
    logic [1:0] rate_resp;
    logic [1:0] ctrl_resp;
    wait (tb_top.running);
    tb_top.u_dma.write32(window_address(ScrubCtrl), {16'(scrub_rate), 16'h0000}, 4'b1100,
                         rate_resp);
    tb_top.u_dma.write32(window_address(ScrubCtrl), 32'h0000_0001, 4'b0011, ctrl_resp);
    $display("UPSET-SCRUB rate=%0d resp=%0d,%0d cycle=%0d", scrub_rate, rate_resp, ctrl_resp,
             tb_top.cycle);
  endtask

  initial begin
    string text;
    if ($value$plusargs("upset_scrub=%s", text)) begin
      if ($sscanf(text, "%d,%d", scrub_rate, scrub_wait) != 2 || scrub_rate == 0)
        plan_error($sformatf("+upset_scrub=%s is not RATE,WAIT", text));
      start_scrubber();
    end
  end

  // ---------------------------------------------------------------------------
  // RESULT
  // ---------------------------------------------------------------------------
  function automatic void print_result(bit passed);
    if (result_printed || !verbose) return;
    result_printed = 1;
    $display("UPSET-RESULT %s passed=%0b packets=%0d cycles=%0d fault=(%s) other=(%s) %s",
             inject_text, passed, tb_top.packets, tb_top.cycle, fault_text, other_text,
             $sformatf("model=%0d nmi=%0d word=%s readout=%s", model_packet,
                       nmi_seen ? int'(nmi_cycle) : -1, word_state, readout_text));
  endfunction

  // Called by the bench before it ends a run, while the design still runs
  task automatic end_of_test(input bit passed);
    if (injected && !result_printed) read_out();
    print_result(passed);
  endtask

  // The bench ends a passing run with $finish and a failing one with $fatal, which skips
  // final blocks, so a failing run has only the event lines unless end_of_test is called.
  final begin
    write_log();
    print_result(tb_top.finished && tb_top.sweep_errors == 0 && tb_top.banks_swept == DtcmBanks);
  end

endmodule
