// Two cores, DMA, debug and the scrubber on the cluster DTCM, checked against the memory model.
module tb_dmem_cluster #(
    parameter int unsigned DTCM_WORDS = 32768,
    parameter int unsigned BANKS      = 16,
    parameter int unsigned CYCLES     = 200000
);

  import hii_pkg::*;
  import dmem_model_pkg::*;

  localparam int unsigned Cores = 2;
  localparam int unsigned AddrWidth = $clog2(DTCM_WORDS);
  localparam int unsigned BankWidth = $clog2(BANKS);
  localparam int unsigned RowWidth = AddrWidth - BankWidth;
  localparam int unsigned CodeWidth = 22;
  localparam int unsigned BankRows = DTCM_WORDS / BANKS;
  localparam int unsigned Keep = 600;  // cycles of history kept per word
  localparam int unsigned HotPairs = 3;  // bank pairs and rows the traffic is drawn from
  localparam int unsigned HotRows = 3;
  localparam int unsigned CrossBound = 2;  // Sharing the DTCM: reads wait at most 2 cycles
  localparam int unsigned StarveBound = 8;  // Requests that meet: DMA or debug

  // Arbiter requesters of the DUT, in its priority order
  localparam int unsigned ReqE = 1;
  localparam int unsigned ReqRead = ReqE + 2 * Cores;

  // Stages of each core's pipeline
  localparam int unsigned StAc1 = 0;
  localparam int unsigned StAc2 = 1;
  localparam int unsigned StR = 2;
  localparam int unsigned StX = 3;
  localparam int unsigned StW = 4;
  localparam int unsigned Stages = 5;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  dm_read_t [Cores-1:0] rd_b, rd_c, rd_d;
  logic [Cores-1:0] ac1_valid, ac1_advance, ac1_hold, ac2_advance, r_advance, flush;
  dm_rdata_t [Cores-1:0] rdata_b, rdata_c, rdata_d;
  dm_write_t [Cores-1:0] wr_e, wr_f;
  logic [Cores-1:0] w_hold, w_force;
  dm_banks_t [Cores-1:0] banks;
  tcm_req_t ext_req;
  logic ext_ready;
  tcm_rsp_t ext_rsp;
  logic ext_keep;
  mmr_req_t [Cores-1:0] mmr_req;
  mmr_rsp_t [Cores-1:0] mmr_rsp;
  logic itcm_scrub_en;
  err_event_t [Cores-1:0] err_event;
  err_event_t cfg_event;

  always #5 clk = ~clk;

  hii_dmem #(
      .DTCM_WORDS(DTCM_WORDS),
      .BANKS     (BANKS),
      .CORES     (Cores)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ram_rst_ni     (rst_n),
      .rd_b_i         (rd_b),
      .rd_c_i         (rd_c),
      .rd_d_i         (rd_d),
      .ac1_valid_i    (ac1_valid),
      .ac1_advance_i  (ac1_advance),
      .ac1_hold_o     (ac1_hold),
      .ac2_advance_i  (ac2_advance),
      .r_advance_i    (r_advance),
      .flush_i        (flush),
      .rdata_b_o      (rdata_b),
      .rdata_c_o      (rdata_c),
      .rdata_d_o      (rdata_d),
      .wr_e_i         (wr_e),
      .wr_f_i         (wr_f),
      .w_hold_o       (w_hold),
      .w_force_o      (w_force),
      .banks_i        (banks),
      .ext_req_i      (ext_req),
      .ext_ready_o    (ext_ready),
      .ext_rsp_o      (ext_rsp),
      .ext_keep_i     (ext_keep),
      .mmr_req_i      (mmr_req),
      .mmr_rsp_o      (mmr_rsp),
      .itcm_scrub_en_o(itcm_scrub_en),
      .err_event_o    (err_event),
      .cfg_event_o    (cfg_event)
  );

  // ---------------------------------------------------------------------------
  // RESULTS
  // ---------------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned failed = 0;
  int cycle = 0;
  bit trace = $test$plusargs("trace");
  bit bound_check = $test$plusargs("cross_bound");  // the 2-cycle bound, known to fail

  task automatic check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40 || trace) begin
        $display("FAIL cycle %0d: %s", cycle, message);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // CODE AND MAPPING (from the specification)
  // ---------------------------------------------------------------------------
  localparam hii_secded_pkg::rows_t Rows = hii_secded_pkg::rows(16, 6);

  function automatic logic [CodeWidth-1:0] encode(logic [15:0] data);
    logic [5:0] check_bits;
    for (int row = 0; row < 6; row++) begin
      check_bits[row] = ^(data & Rows[row][15:0]);
    end
    return {check_bits, data};
  endfunction

  function automatic int bank_of(int word);
    return ((word >> (RowWidth + 1)) << 1) | (word & 1);
  endfunction

  function automatic int row_of(int word);
    return (word >> 1) & ((1 << RowWidth) - 1);
  endfunction

  function automatic int word_of(int bank, int row);
    return ((bank >> 1) << (RowWidth + 1)) | (row << 1) | (bank & 1);
  endfunction

  // Word of each half of an access: the addressed word, and the odd word of a 32-bit one
  function automatic int half_word(daddr_t addr, bit wide, int half);
    int word;
    word = int'(addr) % DTCM_WORDS;
    if (!wide) begin
      return word;
    end
    return half == 0 ? word & ~1 : word | 1;
  endfunction

  function automatic logic [MaxDtcmBanks-1:0] bank_bit(int word);
    return MaxDtcmBanks'(1) << bank_of(word);
  endfunction

  // ---------------------------------------------------------------------------
  // BACKDOOR
  // ---------------------------------------------------------------------------
  int bd_op, bd_bank, bd_row, bd_bit;
  int bd_served;
  logic [CodeWidth-1:0] bd_value;
  event bd_go;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_backdoor
    always begin
      @(bd_go);
      if (bd_bank == bank) begin
        if (bd_op == 0) begin
          bd_value = u_dut.gen_bank[bank].u_sram.peek(bd_row[RowWidth-1:0]);
        end else begin
          u_dut.gen_bank[bank].u_sram.flip_bit(bd_row[RowWidth-1:0], bd_bit);
        end
        bd_served++;
      end
    end
  end

  task automatic backdoor(int op, int word);
    bd_bank = bank_of(word);
    bd_row = row_of(word);
    bd_served = 0;
    bd_op = op;
    ->bd_go;
    wait (bd_served == 1);
  endtask

  // ---------------------------------------------------------------------------
  // TRAFFIC
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic valid;
    dm_read_t [2:0] rd;
    dm_write_t [1:0] wr;
    int first;  // first and last cycle in AC1
    int last;
    logic checked;  // the first cycle in R is over
    logic [1:0][1:0] landed;  // store words written
    logic [1:0][1:0] dropped;  // store words covered by a DMA write in W
    logic [1:0][31:0] landed_at;  // cycle in which the even word was written
    logic [1:0] wide_split;  // a 32-bit store whose words landed in different cycles
  } packet_t;

  packet_t pipe[Cores][Stages];
  dmem_model model;
  int unsigned read_percent = 70;
  int unsigned store_percent = 60;
  int unsigned dma_percent = 30;

  function automatic int hot_word();
    int pair, row;
    pair = $urandom_range(0, HotPairs - 1);
    row  = $urandom_range(0, HotRows - 1);
    return word_of(2 * pair + $urandom_range(0, 1), row);
  endfunction

  function automatic packet_t new_packet();
    packet_t packet;
    packet = '0;
    packet.valid = $urandom_range(0, 9) != 0;
    for (int port = 0; port < 3; port++) begin
      packet.rd[port].valid = $urandom_range(0, 99) < read_percent;
      packet.rd[port].addr  = daddr_t'(hot_word());
      packet.rd[port].wide  = 1'($urandom);
    end
    for (int port = 0; port < 2; port++) begin
      packet.wr[port].valid = $urandom_range(0, 99) < store_percent;
      packet.wr[port].addr  = daddr_t'(hot_word());
      packet.wr[port].wide  = 1'($urandom);
      packet.wr[port].data  = $urandom;
    end
    return packet;
  endfunction

  // Memory RAW: a read waits in AC1 while an older store of its core writes one of its words
  function automatic bit raw_wait(int core);
    if (!pipe[core][StAc1].valid) begin
      return 1'b0;
    end
    for (int stage = StAc2; stage <= StW; stage++) begin
      if (pipe[core][stage].valid) begin
        for (int port = 0; port < 3; port++) begin
          for (int store = 0; store < 2; store++) begin
            dm_read_t read;
            dm_write_t write;
            read  = pipe[core][StAc1].rd[port];
            write = pipe[core][stage].wr[store];
            if (read.valid && write.valid) begin
              for (int rh = 0; rh < (read.wide ? 2 : 1); rh++) begin
                for (int wh = 0; wh < (write.wide ? 2 : 1); wh++) begin
                  if (half_word(read.addr, read.wide, rh) == half_word(
                          write.addr, write.wide, wh
                      )) begin
                    return 1'b1;
                  end
                end
              end
            end
          end
        end
      end
    end
    return 1'b0;
  endfunction

  // Registered bank vectors, as the core decodes them a stage ahead
  function automatic dm_banks_t bank_vectors(int core);
    dm_banks_t vectors;
    vectors = '0;
    if (pipe[core][StAc1].valid) begin
      for (int port = 0; port < 3; port++) begin
        dm_read_t read;
        read = pipe[core][StAc1].rd[port];
        if (read.valid) begin
          for (int half = 0; half < (read.wide ? 2 : 1); half++) begin
            vectors.rd[port] |= bank_bit(half_word(read.addr, read.wide, half));
          end
        end
      end
    end
    if (pipe[core][StW].valid) begin
      for (int port = 0; port < 2; port++) begin
        dm_write_t write;
        write = pipe[core][StW].wr[port];
        if (write.valid) begin
          for (int half = 0; half < (write.wide ? 2 : 1); half++) begin
            vectors.wr[port][half] = bank_bit(half_word(write.addr, write.wide, half));
          end
        end
      end
    end
    return vectors;
  endfunction

  // ---------------------------------------------------------------------------
  // WRITES SEEN AT THE BANKS
  // ---------------------------------------------------------------------------
  // Every bank write must be a W store of either core that is still due, a DMA write accepted
  // in that cycle, or the word's current value (a write-back or a scrub correction). A
  // write-back that lands on a newer value is caught here.
  int dma_write_word[2];
  logic [15:0] dma_write_data[2];
  bit dma_write_half[2];
  bit flipped[int];

  task automatic observe_writes();
    for (int bank = 0; bank < BANKS; bank++) begin
      if (u_dut.sram_req[bank] && u_dut.sram_we[bank]) begin
        int word;
        logic [CodeWidth-1:0] code;
        logic [15:0] data;
        bit known;
        word  = word_of(bank, int'(u_dut.sram_addr[bank]));
        code  = u_dut.sram_wdata[bank];
        data  = code[15:0];
        known = 1'b0;
        check(code == encode(data), $sformatf("bank %0d written with a bad code", bank));
        for (int core = 0; core < Cores && !known; core++) begin
          for (int port = 0; port < 2 && !known; port++) begin
            for (int half = 0; half < 2 && !known; half++) begin
              dm_write_t write;
              write = pipe[core][StW].wr[port];
              if (pipe[core][StW].valid && write.valid && (half == 0 || write.wide) &&
                  !pipe[core][StW].landed[port][half] &&
                  half_word(write.addr, write.wide, half) == word &&
                  write.data[16*half+:16] == data) begin
                known = 1'b1;
                pipe[core][StW].landed[port][half] = 1'b1;
                if (half == 0) begin
                  pipe[core][StW].landed_at[port] = cycle;
                end else if (pipe[core][StW].landed_at[port] != cycle) begin
                  pipe[core][StW].wide_split[port] = 1'b1;
                end
              end
            end
          end
        end
        for (int half = 0; half < 2 && !known; half++) begin
          if (dma_write_half[half] && dma_write_word[half] == word &&
              dma_write_data[half] == data) begin
            known = 1'b1;
          end
        end
        if (!known) begin
          known = data == model.current(word);
          if (known) begin
            flipped.delete(word);
          end
        end
        check(known, $sformatf("word 0x%0h written with 0x%0h, current 0x%0h, by no writer",
                               word, data, model.current(word)));
        model.write(word, data, cycle);
      end
    end
  endtask

  // A DMA write accepted in W's window covers the store words it writes
  task automatic cover_stores();
    for (int core = 0; core < Cores; core++) begin
      for (int port = 0; port < 2; port++) begin
        for (int half = 0; half < 2; half++) begin
          dm_write_t write;
          write = pipe[core][StW].wr[port];
          for (int dma = 0; dma < 2; dma++) begin
            if (pipe[core][StW].valid && write.valid && (half == 0 || write.wide) &&
                dma_write_half[dma] && dma_write_word[dma] == half_word(
                    write.addr, write.wide, half
                )) begin
              pipe[core][StW].dropped[port][half] = 1'b1;
            end
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // READ CHECKS IN R
  // ---------------------------------------------------------------------------
  typedef struct {
    int word;
    int core;
  } expect_t;

  expect_t core_events[Cores][$];
  int unsigned read_checks = 0;

  task automatic check_reads(int core, bit first);
    dm_rdata_t result[3];
    packet_t packet;
    packet = pipe[core][StR];
    result[0] = rdata_b[core];
    result[1] = rdata_c[core];
    result[2] = rdata_d[core];
    for (int port = 0; port < 3; port++) begin
      dm_read_t read;
      read = packet.rd[port];
      if (read.valid) begin
        read_checks++;
        check(model.read_fits(
              int'(read.addr) % DTCM_WORDS, read.wide, result[port].data, packet.first, packet.last
              ), $sformatf(
              "core %0d port %0d read 0x%0h%s returned 0x%08h, no cycle of AC1 (%0d to %0d) fits",
              core,
              port,
              read.addr,
              read.wide ? " (32-bit)" : "",
              result[port].data,
              packet.first,
              packet.last
              ));
        check(result[port].uncorr == '0, "uncorrectable word without a double upset");
        for (int half = 0; half < (read.wide ? 2 : 1); half++) begin
          if (first && result[port].corr[half]) begin
            core_events[core].push_back('{word: half_word(read.addr, read.wide, half), core: core});
          end
        end
      end
    end
  endtask

  // Core 1's errors reach index 1 in its read order. Index 0 takes core 0's reads, DMA, debug
  // and the scrubber, so its events are checked for an upset word only.
  int unsigned events_seen[Cores];

  task automatic check_events();
    for (int core = 0; core < Cores; core++) begin
      if (err_event[core].valid) begin
        int word;
        events_seen[core]++;
        word = int'(err_event[core].addr);
        check(err_event[core].array == ArrDtcm && err_event[core].kind == ErrCorrected,
              $sformatf("core %0d event of array %0d kind %0d", core, err_event[core].array,
                        err_event[core].kind));
        if (core == 1) begin
          check(core_events[1].size() != 0 && core_events[1][0].word == word, $sformatf(
                "core 1 event for word 0x%0h, not its next corrected read", word));
          if (core_events[1].size() != 0) begin
            void'(core_events[1].pop_front());
          end
        end else begin
          for (int index = 0; index < core_events[0].size(); index++) begin
            if (core_events[0][index].word == word) begin
              core_events[0].delete(index);
              break;
            end
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // WAIT BOUNDS
  // ---------------------------------------------------------------------------
  // A read loses to the other core when one of its banks goes to the other core's grant or
  // is kept for the other core by the cross-core order
  int read_lost[Cores];
  int store_lost[Cores];
  int max_read_lost[Cores];
  int max_store_lost[Cores];
  int dma_waited;
  int max_dma_waited;

  function automatic logic [BANKS-1:0] core_banks(int core);
    logic [BANKS-1:0] taken;
    taken = '0;
    for (int port = 0; port < 3; port++) begin
      if (u_dut.grant[ReqRead+3*core+port]) begin
        taken |= u_dut.rd_need[3*core+port];
      end
    end
    for (int port = 0; port < 2; port++) begin
      if (u_dut.grant[ReqE+2*core+port]) begin
        taken |= u_dut.wr_need[2*core+port][0] | u_dut.wr_need[2*core+port][1];
      end
    end
    return taken;
  endfunction

  task automatic count_losses();
    for (int core = 0; core < Cores; core++) begin
      logic [BANKS-1:0] other;
      bit read_loss, store_loss;
      other = core_banks(1 - core) | u_dut.cross_block[core];
      read_loss = 1'b0;
      store_loss = 1'b0;
      for (int port = 0; port < 3; port++) begin
        if (u_dut.rd_pending[3*core+port] && !u_dut.grant[ReqRead+3*core+port] &&
            |(u_dut.rd_need[3*core+port] & other)) begin
          read_loss = 1'b1;
        end
      end
      for (int port = 0; port < 2; port++) begin
        if (u_dut.wr_pending[2*core+port] != '0 && !u_dut.grant[ReqE+2*core+port] &&
            |((u_dut.wr_need[2*core+port][0] | u_dut.wr_need[2*core+port][1]) & other)) begin
          store_loss = 1'b1;
        end
      end
      if (trace) begin
        $display("%0d core %0d pend %b grant %b need %h/%h/%h block %h other %h wait %0d live %b vec %h/%h st %h loss %b",
                 cycle, core, u_dut.rd_pending[3*core+:3], u_dut.grant[ReqRead+3*core+:3],
                 u_dut.rd_need[3*core], u_dut.rd_need[3*core+1], u_dut.rd_need[3*core+2],
                 u_dut.cross_block[core], core_banks(1 - core),
                 u_dut.gen_cross.u_cross.wait_q[core], u_dut.gen_cross.u_cross.live_q,
                 u_dut.gen_cross.u_cross.read_banks[core], u_dut.gen_cross.u_cross.read_banks[1-core],
                 u_dut.gen_cross.u_cross.store_banks[1-core], read_loss);
      end
      read_lost[core] += int'(read_loss);
      store_lost[core] += int'(store_loss);
      if (read_lost[core] > max_read_lost[core]) begin
        max_read_lost[core] = read_lost[core];
      end
      if (store_lost[core] > max_store_lost[core]) begin
        max_store_lost[core] = store_lost[core];
      end
      if (bound_check) begin
        check(read_lost[core] <= CrossBound, $sformatf(
              "core %0d read lost %0d cycles to the other core", core, read_lost[core]));
        check(store_lost[core] <= CrossBound, $sformatf(
              "core %0d store lost %0d cycles to the other core", core, store_lost[core]));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // DMA AND DEBUG
  // ---------------------------------------------------------------------------
  typedef struct {
    int due;
    int stamp;
    int word;
    bit read;
  } dma_read_t;

  dma_read_t dma_reads[$];

  function automatic tcm_req_t new_dma();
    tcm_req_t req;
    req       = '0;
    req.valid = $urandom_range(0, 99) < dma_percent;
    req.write = 1'($urandom);
    req.addr  = 24'(hot_word() & ~1);
    req.wdata = $urandom;
    case ($urandom_range(0, 3))
      0: req.strb = 4'h3;
      1: req.strb = 4'hc;
      default: req.strb = 4'hf;
    endcase
    return req;
  endfunction

  task automatic dma_accepted();
    dma_write_half = '{0, 0};
    if (ext_req.valid && ext_ready) begin
      if (ext_req.write) begin
        for (int half = 0; half < 2; half++) begin
          dma_write_half[half] = &ext_req.strb[2*half+:2];
          dma_write_word[half] = int'(ext_req.addr) + half;
          dma_write_data[half] = ext_req.wdata[16*half+:16];
        end
      end
      dma_reads.push_back('{due: cycle + 2, stamp: cycle, word: int'(ext_req.addr),
                            read: !ext_req.write});
    end
  endtask

  task automatic dma_responses();
    if (dma_reads.size() != 0 && dma_reads[0].due == cycle) begin
      dma_read_t read;
      read = dma_reads.pop_front();
      check(ext_rsp.valid && !ext_rsp.error && (!read.read || ext_rsp.rdata == {
            model.value_at(read.word + 1, read.stamp), model.value_at(read.word, read.stamp)
            }), $sformatf(
            "DMA read of 0x%0h returned 0x%08h, the words of its cycle are 0x%04h%04h",
            read.word,
            ext_rsp.rdata,
            model.value_at(read.word + 1, read.stamp),
            model.value_at(read.word, read.stamp)
            ));
    end else begin
      check(!ext_rsp.valid, "DMA response without a request");
    end
  endtask

  // ---------------------------------------------------------------------------
  // UPSETS
  // ---------------------------------------------------------------------------
  // One flipped bit at a time on a clean hot word, so each read finds at most one
  task automatic random_flip();
    int word;
    word = hot_word();
    backdoor(0, word);
    if (bd_value == encode(model.current(word))) begin
      bd_bit = $urandom_range(0, CodeWidth - 1);
      backdoor(1, word);
      flipped[word] = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // SCRUB REGISTERS
  // ---------------------------------------------------------------------------
  task automatic mmr_write(int core, daddr_t addr, word_t data);
    mmr_req[core] = '0;
    mmr_req[core].valid = 1'b1;
    mmr_req[core].write = 1'b1;
    mmr_req[core].addr = addr;
    mmr_req[core].wdata = data;
  endtask

  task automatic mmr_read_check(int core, daddr_t addr, word_t expected, string what);
    mmr_req = '0;
    mmr_req[core].valid = 1'b1;
    mmr_req[core].addr = addr;
    #1;
    check(mmr_rsp[core].rdata == expected, $sformatf(
          "%s: core %0d read 0x%04h, expected 0x%04h", what, core, mmr_rsp[core].rdata, expected));
    @(negedge clk);
    mmr_req = '0;
  endtask

  // Writes of both cores in one cycle: core 0's first, core 1's stands
  task automatic registers();
    mmr_write(0, MmrDmemBase + 1, 16'h0011);
    mmr_write(1, MmrDmemBase + 1, 16'h0022);
    @(negedge clk);
    mmr_req = '0;
    mmr_read_check(0, MmrDmemBase + 1, 16'h0022, "SCRUB_RATE after writes of both cores");
    mmr_read_check(1, MmrDmemBase + 1, 16'h0022, "SCRUB_RATE seen by core 1");
    mmr_write(1, MmrDmemBase + 1, 16'h0005);
    @(negedge clk);
    mmr_req = '0;
    mmr_read_check(0, MmrDmemBase + 1, 16'h0005, "SCRUB_RATE written by core 1 alone");
    mmr_write(0, MmrDmemBase, 16'h0001);
    mmr_write(1, MmrDmemBase, 16'h0000);
    @(negedge clk);
    mmr_req = '0;
    mmr_read_check(1, MmrDmemBase, 16'h0000, "SCRUB_CTRL after writes of both cores");
    check(cfg_event.valid == 1'b0, "configuration event after register writes");
  endtask

  // ---------------------------------------------------------------------------
  // ONE CYCLE OF BOTH PIPELINES
  // ---------------------------------------------------------------------------
  int unsigned stall_percent = 10;
  int unsigned flush_per_mille = 15;
  bit ext_pending = 1'b0;
  bit traffic = 1'b1;
  mmr_req_t mmr_plan[$];  // one register access per cycle, of core 0 and core 1 in turn

  task automatic step();
    logic [Cores-1:0][Stages-1:0] hold;
    logic [Cores-1:0] raw;
    logic [Cores-1:0] r_stall;

    // inputs of this cycle
    for (int core = 0; core < Cores; core++) begin
      packet_t ac1, w;
      ac1 = pipe[core][StAc1];
      w = pipe[core][StW];
      raw[core] = raw_wait(core);
      rd_b[core] = ac1.valid ? ac1.rd[0] : '0;
      rd_c[core] = ac1.valid ? ac1.rd[1] : '0;
      rd_d[core] = ac1.valid ? ac1.rd[2] : '0;
      ac1_valid[core] = ac1.valid && !raw[core];
      wr_e[core] = w.valid ? w.wr[0] : '0;
      wr_f[core] = w.valid ? w.wr[1] : '0;
      banks[core] = bank_vectors(core);
      r_stall[core] = pipe[core][StR].valid && $urandom_range(0, 99) < stall_percent;
      flush[core] = $urandom_range(0, 999) < flush_per_mille;
    end
    if (!ext_pending) begin
      ext_req = traffic ? new_dma() : '0;
    end
    mmr_req = '0;
    if (mmr_plan.size() >= 2) begin
      mmr_req[0] = mmr_plan.pop_front();
      mmr_req[1] = mmr_plan.pop_front();
    end
    ext_keep = 1'b0;
    #1;

    // holds back to the first empty stage
    for (int core = 0; core < Cores; core++) begin
      hold[core][StW] = pipe[core][StW].valid && w_hold[core];
      hold[core][StX] = 1'b0;
      hold[core][StR] = r_stall[core];
      hold[core][StAc2] = 1'b0;
      hold[core][StAc1] = pipe[core][StAc1].valid && (ac1_hold[core] || raw[core]);
      for (int stage = StW - 1; stage >= 0; stage--) begin
        hold[core][stage] |= hold[core][stage+1] && pipe[core][stage+1].valid;
      end
      ac1_advance[core] = !hold[core][StAc1] && !flush[core];
      ac2_advance[core] = !hold[core][StAc2] && !flush[core];
      r_advance[core]   = !hold[core][StR] && !flush[core];
    end
    #1;

    if (trace) begin
      for (int core = 0; core < Cores; core++) begin
        $display("%0d pipe %0d valid %b%b%b%b%b hold %b adv %b%b%b flush %b ports ac2 %b%b r %b%b", cycle,
                 core, pipe[core][StW].valid, pipe[core][StX].valid, pipe[core][StR].valid,
                 pipe[core][StAc2].valid, pipe[core][StAc1].valid, hold[core], ac1_advance[core],
                 ac2_advance[core], r_advance[core], flush[core],
                 u_dut.gen_rd[1].u_port.ac2_valid_q, u_dut.gen_rd[4].u_port.ac2_valid_q,
                 u_dut.gen_rd[1].u_port.r_valid_q, u_dut.gen_rd[4].u_port.r_valid_q);
      end
    end

    // checks of this cycle
    dma_accepted();
    observe_writes();
    cover_stores();
    count_losses();
    check_events();
    dma_responses();
    for (int core = 0; core < Cores; core++) begin
      if (pipe[core][StAc1].valid) begin
        pipe[core][StAc1].last = cycle;
      end
      if (pipe[core][StR].valid) begin
        check_reads(core, !pipe[core][StR].checked);
        pipe[core][StR].checked = 1'b1;
      end
    end
    if (ext_req.valid && !ext_ready) begin
      dma_waited++;
      max_dma_waited = dma_waited > max_dma_waited ? dma_waited : max_dma_waited;
      check(dma_waited <= StarveBound, $sformatf("DMA request waited %0d cycles", dma_waited));
    end else begin
      dma_waited = 0;
    end
    ext_pending = ext_req.valid && !ext_ready;

    @(posedge clk);
    cycle++;

    // stage registers
    for (int core = 0; core < Cores; core++) begin
      if (ac1_advance[core] || flush[core]) begin
        read_lost[core] = 0;
      end
      if (!hold[core][StW]) begin
        packet_t w;
        w = pipe[core][StW];
        store_lost[core] = 0;
        for (int port = 0; port < 2; port++) begin
          if (w.valid && w.wr[port].valid) begin
            logic [1:0] due;
            due = {w.wr[port].wide, 1'b1};
            check((due & ~(w.landed[port] | w.dropped[port])) == '0, $sformatf(
                  "core %0d store %0d to 0x%0h left W unwritten", core, port, w.wr[port].addr));
            check(!w.wide_split[port] || w.dropped[port] != '0, $sformatf(
                  "core %0d 32-bit store to 0x%0h written in two cycles", core, w.wr[port].addr));
          end
        end
      end
      // An empty stage takes the packet behind it even while the stage ahead holds
      for (int stage = StW; stage >= 0; stage--) begin
        if (hold[core][stage] && pipe[core][stage].valid) begin
          continue;
        end
        if (stage == StAc1) begin
          pipe[core][StAc1] = traffic ? new_packet() : '0;
          pipe[core][StAc1].first = cycle;
          pipe[core][StAc1].last = cycle;
        end else if (flush[core] && stage <= StX || hold[core][stage-1]) begin
          pipe[core][stage] = '0;
        end else begin
          pipe[core][stage] = pipe[core][stage-1];
        end
      end
      if (flush[core]) begin
        pipe[core][StAc1] = '0;
        pipe[core][StAc2] = '0;
        pipe[core][StR] = '0;
      end
    end
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned flips;
    flips = 0;
    model = new(DTCM_WORDS, Keep);
    for (int core = 0; core < Cores; core++) begin
      for (int stage = 0; stage < Stages; stage++) begin
        pipe[core][stage] = '0;
      end
    end
    {rd_b, rd_c, rd_d, wr_e, wr_f, banks, ext_req, mmr_req} = '0;
    {ac1_valid, ac1_advance, ac2_advance, r_advance, flush, ext_keep} = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    registers();

    // Phases: both cores and DMA, heavy stores, reads only, and the scrubber walking
    for (int phase = 0; phase < 4; phase++) begin
      case (phase)
        0: begin
          read_percent  = 70;
          store_percent = 60;
          dma_percent   = 30;
        end
        1: begin
          read_percent  = 40;
          store_percent = 95;
          dma_percent   = 10;
        end
        2: begin
          read_percent  = 95;
          store_percent = 10;
          dma_percent   = 20;
        end
        default: begin
          read_percent  = 70;
          store_percent = 50;
          dma_percent   = 30;
          mmr_plan.push_back('{valid: 1'b0, default: '0});
          mmr_plan.push_back('{valid: 1'b1, write: 1'b1, addr: MmrDmemBase + 1, wdata: 16'h0002,
                               default: '0});
          mmr_plan.push_back('{valid: 1'b1, write: 1'b1, addr: MmrDmemBase, wdata: 16'h0001,
                               default: '0});
          mmr_plan.push_back('{valid: 1'b0, default: '0});
        end
      endcase
      for (int step_index = 0; step_index < CYCLES / 4; step_index++) begin
        if ($urandom_range(0, 39) == 0) begin
          random_flip();
          flips++;
        end
        step();
      end
    end

    // drain
    traffic = 1'b0;
    repeat (40) step();
    check(core_events[1].size() == 0, $sformatf("%0d corrected reads of core 1 not reported",
                                                core_events[1].size()));
    check(core_events[0].size() == 0, $sformatf("%0d corrected reads of core 0 not reported",
                                                core_events[0].size()));
    $display("reads checked %0d, upsets %0d, events %0d and %0d", read_checks, flips,
             events_seen[0], events_seen[1]);
    $display("most cycles lost to the other core: reads %0d and %0d, stores %0d and %0d",
             max_read_lost[0], max_read_lost[1], max_store_lost[0], max_store_lost[1]);
    $display("longest DMA wait %0d cycles", max_dma_waited);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
