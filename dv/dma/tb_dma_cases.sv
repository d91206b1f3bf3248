// Directed DMA traffic on the slave port, run beside the programs dv/tests/cases/top/dma_*.s.
module tb_dma_cases #(
    parameter int unsigned ITCM_BYTES = 32768,
    parameter int unsigned DTCM_WORDS = 32768,
    parameter int unsigned DTCM_BANKS = 16
);

  import hii_pkg::*;

  typedef logic [31:0] data_t;

  localparam int unsigned AddrBits = $clog2(DTCM_WORDS);
  localparam int unsigned BankBits = $clog2(DTCM_BANKS);

  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  // handshake words of the programs
  localparam int unsigned Stop = 'h3F00;  // the program loops until DMA writes it non-zero
  localparam int unsigned Ready = 'h3F00;  // the program's step, written by the program
  localparam int unsigned Loaded = 'h3F01;  // the case's step, written by DMA

  // error unit registers
  localparam int unsigned FeStatus = 'h8200;
  localparam int unsigned FeAddrLo = 'h8201;
  localparam int unsigned FeAddrHi = 'h8202;
  localparam int unsigned FeSynd = 'h8203;
  localparam int unsigned FeClear = 'h8204;
  localparam int unsigned CntItcmC = 'h8210;
  localparam int unsigned CntDtcmC = 'h8220;
  localparam int unsigned CntDtcmU = 'h8230;
  localparam int unsigned WdtCtrl = 'h8240;
  localparam int unsigned WdtLoad = 'h8241;
  localparam int unsigned WdtCount = 'h8242;
  localparam int unsigned NmiStatus = 'h8243;
  localparam int unsigned ScrubCtrl = 'h8320;
  localparam int unsigned ScrubRate = 'h8321;
  localparam int unsigned ScrubAddr = 'h8322;
  localparam int unsigned ScrubFixed = 'h8323;

  int unsigned failures = 0;
  string first_failure;
  int unsigned rng_state = 32'h1F12_3BB5;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic int unsigned random_below(int unsigned limit);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return (limit == 0) ? 0 : rng_state % limit;
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) return;
    if (failures == 0) first_failure = what;
    failures++;
    $display("FAIL-CHECK %s at cycle %0d", what, tb_top.bus_cycle);
  endfunction

  function automatic logic [31:0] dtcm_byte(int unsigned word);
    return SlvDtcmBase + 32'(2 * word);
  endfunction

  function automatic logic [31:0] mmr_byte(int unsigned register);
    return SlvMmrBase + 32'(2 * (register - int'(MmrBase)));
  endfunction

  function automatic string resp_name(logic [1:0] resp);
    case (resp)
      RespOkay: return "OKAY";
      2'b01: return "EXOKAY";
      RespSlvErr: return "SLVERR";
      default: return "DECERR";
    endcase
  endfunction

  task automatic idle_cycles(int unsigned count);
    repeat (count) @(negedge tb_top.clk);
  endtask

  // One 16-bit word in the DTCM or the register window, as one strobed half of a 32-bit beat
  task automatic write_half(input logic [31:0] addr, input logic [15:0] value,
                            output logic [1:0] resp);
    tb_top.u_dma.write32(addr & ~32'd3, addr[1] ? {value, 16'h0000} : {16'h0000, value},
                         addr[1] ? 4'b1100 : 4'b0011, resp);
  endtask

  task automatic read_half(input logic [31:0] addr, output logic [15:0] value,
                           output logic [1:0] resp);
    logic [31:0] data;
    tb_top.u_dma.read32(addr & ~32'd3, data, resp);
    value = addr[1] ? data[31:16] : data[15:0];
  endtask

  task automatic write_word(input int unsigned word, input logic [15:0] value);
    logic [1:0] resp;
    write_half(dtcm_byte(word), value, resp);
    check(resp == RespOkay, $sformatf("DTCM word %04h write answered %s", word, resp_name(resp)));
  endtask

  task automatic read_word(input int unsigned word, output logic [15:0] value);
    logic [1:0] resp;
    read_half(dtcm_byte(word), value, resp);
    check(resp == RespOkay, $sformatf("DTCM word %04h read answered %s", word, resp_name(resp)));
  endtask

  task automatic write_reg(input int unsigned register, input logic [15:0] value,
                           input logic [1:0] expected);
    logic [1:0] resp;
    write_half(mmr_byte(register), value, resp);
    check(resp == expected, $sformatf(
          "register %04h write answered %s, expected %s",
          register,
          resp_name(
              resp
          ),
          resp_name(
              expected
          )
          ));
  endtask

  task automatic expect_reg(input int unsigned register, input logic [15:0] expected,
                            input string name);
    logic [15:0] value;
    logic [ 1:0] resp;
    read_half(mmr_byte(register), value, resp);
    check(resp == RespOkay, $sformatf("%s (%04h) read answered %s", name, register, resp_name(resp)
          ));
    check(value == expected, $sformatf(
          "%s (%04h) reads %04h, expected %04h", name, register, value, expected));
  endtask

  // Only the bits of mask are compared
  task automatic expect_bits(input int unsigned register, input logic [15:0] expected,
                             input logic [15:0] mask, input string name);
    logic [15:0] value;
    logic [ 1:0] resp;
    read_half(mmr_byte(register), value, resp);
    check(resp == RespOkay, $sformatf("%s (%04h) read answered %s", name, register, resp_name(resp)
          ));
    check((value & mask) == expected, $sformatf(
          "%s (%04h) reads %04h, expected %04h in mask %04h", name, register, value, expected, mask
          ));
  endtask

  // Polls a DTCM word over DMA until it holds the value
  task automatic wait_word(input int unsigned word, input logic [15:0] value);
    logic [15:0] seen;
    do begin
      idle_cycles(4 + random_below(24));
      read_word(word, seen);
    end while (seen != value);
  endtask

  task automatic write_burst(input logic [3:0] id, input logic [31:0] addr, input logic [2:0] size,
                             input logic [1:0] burst, input data_t data[$],
                             input logic [3:0] strb[$], output logic [1:0] resp);
    bit aborted;
    tb_top.u_dma.write_burst(id, addr, size, burst, data, strb, resp, aborted);
    check(!aborted, $sformatf("write burst at %08h cut off", addr));
  endtask

  task automatic read_burst(input logic [3:0] id, input logic [31:0] addr, input logic [7:0] len,
                            input logic [2:0] size, input logic [1:0] burst, output data_t data[$],
                            output logic [1:0] resp[$]);
    bit aborted;
    tb_top.u_dma.read_burst(id, addr, len, size, burst, data, resp, aborted);
    check(!aborted, $sformatf("read burst at %08h cut off", addr));
  endtask

  // Data and strobes of a burst of count beats of the given size, lanes by address
  function automatic void burst_data(input logic [31:0] addr, input logic [2:0] size,
                                     input logic [1:0] burst, input int unsigned count,
                                     input data_t values[$], output data_t data[$],
                                     output logic [3:0] strb[$]);
    int unsigned bytes;
    logic [31:0] beat_addr;
    data.delete();
    strb.delete();
    bytes = 1 << size;
    for (int unsigned n = 0; n < count; n++) begin
      logic [3:0] lanes;
      if (burst == BurstFixed || n == 0) beat_addr = addr;
      else if (burst == BurstIncr) beat_addr = (addr & ~32'(bytes - 1)) + 32'(n * bytes);
      else
        beat_addr = (addr & ~32'(bytes * count - 1)) | ((addr + 32'(n * bytes)) &
                                                             32'(bytes * count - 1));
      case (size)
        3'd0: lanes = 4'b0001 << beat_addr[1:0];
        3'd1: lanes = beat_addr[1] ? 4'b1100 : 4'b0011;
        default: lanes = 4'b1111;
      endcase
      data.push_back(values[n]);
      strb.push_back(lanes);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // dma_race: DMA writes the words that the core reads in that cycle
  // ---------------------------------------------------------------------------
  localparam int unsigned RaceWord = 'h0A00;  // even word, the odd one above is read too
  localparam int unsigned RaceOdd = 'h0B03;
  localparam int unsigned RaceWrites = 400;

  // Successive values differ in both bytes, so a mix of two writes is never a written value
  function automatic logic [15:0] race_value(int unsigned k, int unsigned lane);
    return {8'(k * 37 + lane * 101 + 1), 8'(k * 53 + lane * 29 + 2)};
  endfunction

  // DMA reads of the race words while DMA writes them: the old or the new word
  bit race_writes_done = 0;

  task automatic race_reader();
    while (!race_writes_done) begin
      data_t data[$];
      logic [1:0] resps[$];
      if (random_below(2) == 0)
        read_burst(4'd12, dtcm_byte(RaceWord), 8'(random_below(3)), 3'd2, BurstFixed, data, resps);
      else read_burst(4'd13, dtcm_byte(RaceOdd) & ~32'd3, 8'd0, 3'd2, BurstIncr, data, resps);
      foreach (resps[i]) check(resps[i] == RespOkay, "race word read failed");
      idle_cycles(random_below(10));
    end
  endtask

  task automatic race_case();
    fork
      race_reader();
    join_none
    race_writes();
    race_writes_done = 1;
    write_word(Stop, 16'h0001);
    wait (tb_top.finished);
    check(tb_top.race_new >= RaceWrites / 4, $sformatf(
          "only %0d packets saw a DMA write in flight, the race was not reached", tb_top.race_new));
  endtask

  task automatic race_writes();
    logic [1:0] resp;
    data_t data[$];
    data_t values[$];
    logic [3:0] strb[$];
    logic [31:0] pair;
    logic [31:0] odd;
    pair = dtcm_byte(RaceWord);
    odd  = dtcm_byte(RaceOdd);
    for (int unsigned k = 0; k < RaceWrites; k++) begin
      logic [31:0] word_pair;
      word_pair = {race_value(k, 1), race_value(k, 0)};
      values.delete();
      case (random_below(
          8
      ))
        0: tb_top.u_dma.write32(pair, word_pair, 4'b1111, resp);
        1: begin
          values.push_back(word_pair);
          burst_data(pair, 3'd1, BurstIncr, 1, values, data, strb);
          write_burst(4'd1, pair, 3'd1, BurstIncr, data, strb, resp);
        end
        2: begin
          values.push_back(word_pair);
          burst_data(pair + 2, 3'd1, BurstIncr, 1, values, data, strb);
          write_burst(4'd2, pair + 2, 3'd1, BurstIncr, data, strb, resp);
        end
        3: begin
          values.push_back({race_value(k, 2), race_value(k, 2)});
          burst_data(odd, 3'd1, BurstIncr, 1, values, data, strb);
          write_burst(4'd3, odd, 3'd1, BurstIncr, data, strb, resp);
        end
        4: begin
          // the race pair at a random beat of an INCR burst
          int unsigned count;
          int unsigned at;
          count = 2 + random_below(7);
          at = random_below(count);
          for (int unsigned n = 0; n < count; n++)
          values.push_back((n == at) ? word_pair : {race_value(k, 3 + n), race_value(k, 4 + n)});
          burst_data(pair - 32'(4 * at), 3'd2, BurstIncr, count, values, data, strb);
          write_burst(4'd4, pair - 32'(4 * at), 3'd2, BurstIncr, data, strb, resp);
        end
        5: begin
          for (int unsigned n = 0; n < 3; n++)
          values.push_back({race_value(k + n, 1), race_value(k + n, 0)});
          burst_data(pair, 3'd2, BurstFixed, 3, values, data, strb);
          write_burst(4'd5, pair, 3'd2, BurstFixed, data, strb, resp);
        end
        6: begin
          // a WRAP burst that starts at the race pair and wraps below it
          for (int unsigned n = 0; n < 4; n++)
          values.push_back((n == 0) ? word_pair : {race_value(k, 5 + n), race_value(k, 6 + n)});
          burst_data(pair + 8, 3'd2, BurstWrap, 4, values, data, strb);
          write_burst(4'd6, pair + 8, 3'd2, BurstWrap, data, strb, resp);
        end
        default: begin
          logic [1:0] resp_odd;
          fork
            tb_top.u_dma.write32(pair, word_pair, 4'b1111, resp);
            begin
              values.push_back({race_value(k, 7), race_value(k, 7)});
              burst_data(odd, 3'd1, BurstIncr, 1, values, data, strb);
              write_burst(4'd7, odd, 3'd1, BurstIncr, data, strb, resp_odd);
            end
          join
          check(resp_odd == RespOkay, $sformatf("race write %0d answered %s", k, resp_name(resp_odd)
                ));
        end
      endcase
      check(resp == RespOkay, $sformatf("race write %0d answered %s", k, resp_name(resp)));
      idle_cycles(random_below(14));
    end
  endtask

  // ---------------------------------------------------------------------------
  // dma_itcm: new code loaded by DMA behind polling loops
  // ---------------------------------------------------------------------------
  localparam int unsigned CodeBytes = 64;
  localparam int unsigned NearCode = 'h0100;  // right after isync, queued while polling
  localparam int unsigned NearStage = 'h0400;
  localparam int unsigned FarCode = 'h2000;  // never fetched before the load
  localparam int unsigned FarStage = 'h2400;
  localparam int unsigned ItcmResult = 'h3F10;

  // Copies code from a staging area and writes it back in four forms, all but the first two
  // words, which are written together with the flag word
  task automatic copy_code_mixed(input int unsigned source, input int unsigned target,
                                 input int unsigned flag, input logic [15:0] flag_value);
    data_t code[$];
    data_t data[$];
    data_t values[$];
    logic [3:0] strb[$];
    logic [1:0] resps[$];
    logic [1:0] resp;
    int unsigned head_tag;
    int unsigned flag_tag;
    read_burst(4'd1, SlvItcmBase + source, 8'(CodeBytes / 4 - 1), 3'd2, BurstIncr, code, resps);
    foreach (resps[i])
      check(resps[i] == RespOkay, $sformatf(
            "ITCM read at %06h answered %s", source + 4 * i, resp_name(resps[i])));

    // bytes 8 to 31: one INCR burst of words
    for (int i = 2; i < 8; i++) values.push_back(code[i]);
    burst_data(SlvItcmBase + target + 8, 3'd2, BurstIncr, 6, values, data, strb);
    write_burst(4'd2, SlvItcmBase + target + 8, 3'd2, BurstIncr, data, strb, resp);
    check(resp == RespOkay, $sformatf("ITCM code write answered %s", resp_name(resp)));

    // bytes 32 to 47: every word as a FIXED burst of two partial beats
    for (int i = 8; i < 12; i++) begin
      data.delete();
      strb.delete();
      data.push_back(code[i]);
      strb.push_back(4'b0101);
      data.push_back(code[i]);
      strb.push_back(4'b1010);
      write_burst(4'd3, SlvItcmBase + target + 32'(4 * i), 3'd2, BurstFixed, data, strb, resp);
      check(resp == RespOkay, $sformatf("ITCM partial write answered %s", resp_name(resp)));
    end

    // bytes 48 to 55: byte beats
    values.delete();
    for (int i = 48; i < 56; i++) values.push_back(code[i/4]);
    burst_data(SlvItcmBase + target + 48, 3'd0, BurstIncr, 8, values, data, strb);
    write_burst(4'd4, SlvItcmBase + target + 48, 3'd0, BurstIncr, data, strb, resp);
    check(resp == RespOkay, $sformatf("ITCM byte writes answered %s", resp_name(resp)));

    // bytes 56 to 63: halfword beats
    values.delete();
    for (int i = 56; i < 64; i += 2) values.push_back(code[i/4]);
    burst_data(SlvItcmBase + target + 56, 3'd1, BurstIncr, 4, values, data, strb);
    write_burst(4'd5, SlvItcmBase + target + 56, 3'd1, BurstIncr, data, strb, resp);
    check(resp == RespOkay, $sformatf("ITCM halfword writes answered %s", resp_name(resp)));

    // bytes 0 to 7 and the flag back to back: the slave writes them in order, so the code is
    // in place when the flag is, but only just
    data.delete();
    strb.delete();
    for (int i = 0; i < 2; i++) begin
      data.push_back(code[i]);
      strb.push_back(4'b1111);
    end
    head_tag = tb_top.u_dma.start_write(4'd6, SlvItcmBase + target, 3'd2, BurstIncr, data, strb);
    data.delete();
    strb.delete();
    data.push_back(flag[0] ? {flag_value, 16'h0000} : {16'h0000, flag_value});
    strb.push_back(flag[0] ? 4'b1100 : 4'b0011);
    flag_tag =
        tb_top.u_dma.start_write(4'd7, dtcm_byte(flag) & ~32'd3, 3'd2, BurstIncr, data, strb);
    tb_top.u_dma.wait_tag(head_tag);
    tb_top.u_dma.wait_tag(flag_tag);
    check(tb_top.u_dma.tag_resp(head_tag, 0) == RespOkay && tb_top.u_dma.tag_resp(flag_tag, 0
          ) == RespOkay, "code head or flag write failed");

    // read back as one WRAP burst from the middle
    read_burst(4'd6, SlvItcmBase + target + 32, 8'd15, 3'd2, BurstWrap, data, resps);
    foreach (data[i]) begin
      int unsigned index;
      index = (8 + i) % 16;
      check(resps[i] == RespOkay && data[i] == code[index], $sformatf(
            "ITCM word %06h reads %08h (%s), copied %08h",
            target + 4 * index,
            data[i],
            resp_name(
                resps[i]
            ),
            code[index]
            ));
    end
  endtask

  // Copies code in INCR bursts of random length, two at a time
  task automatic copy_code_bursts(input int unsigned source, input int unsigned target);
    data_t code[$];
    logic [1:0] resps[$];
    int unsigned at;
    read_burst(4'd1, SlvItcmBase + source, 8'(CodeBytes / 4 - 1), 3'd2, BurstIncr, code, resps);
    at = 0;
    while (at < CodeBytes / 4) begin
      int unsigned first;
      int unsigned second;
      first  = 1 + random_below(4);
      second = 1 + random_below(4);
      if (at + first > CodeBytes / 4) first = CodeBytes / 4 - at;
      if (at + first + second > CodeBytes / 4) second = CodeBytes / 4 - at - first;
      fork
        copy_words(code, at, first, target);
        if (second != 0) copy_words(code, at + first, second, target);
      join
      at += first + second;
    end
  endtask

  task automatic copy_words(input data_t code[$], input int unsigned at, input int unsigned count,
                            input int unsigned target);
    data_t data[$];
    logic [3:0] strb[$];
    logic [1:0] resp;
    for (int unsigned i = 0; i < count; i++) begin
      data.push_back(code[at+i]);
      strb.push_back(4'b1111);
    end
    write_burst(4'(8 + at % 4), SlvItcmBase + 32'(target + 4 * at), 3'd2, BurstIncr, data, strb,
                resp);
    check(resp == RespOkay, $sformatf(
          "ITCM write at %06h answered %s", target + 4 * at, resp_name(resp)));
  endtask

  task automatic itcm_case();
    logic [15:0] value;
    wait_word(Ready, 16'h0001);
    copy_code_mixed(NearStage, NearCode, Loaded, 16'h0001);
    wait_word(Ready, 16'h0002);
    copy_code_bursts(FarStage, FarCode);
    write_word(Loaded, 16'h0002);

    // both new versions ran, and the first load was in place before isync
    wait (tb_top.finished);
    read_word(ItcmResult, value);
    check(value == 16'h2222, $sformatf("the code after isync stored %04h, the new code 2222", value
          ));
    read_word(ItcmResult + 6, value);
    check(value == 16'h3333, $sformatf("the far routine stored %04h, the new code 3333", value));
    read_word(ItcmResult + 12, value);
    check(value == 16'h0000, "the first load did not finish before the program reached isync");
  endtask

  // ---------------------------------------------------------------------------
  // dma_reset: rst_ni in the middle of a burst, a transfer right after it
  // ---------------------------------------------------------------------------
  localparam int unsigned ResetDmaArea = 'h2800;
  localparam int unsigned ResetOrphans = 'h2C00;
  localparam int unsigned ResetCoreArea = 'h1800;
  localparam int unsigned ResetPost = 'h3F20;

  task automatic reset_case();
    data_t data[$];
    data_t values[$];
    logic [3:0] strb[$];
    logic [1:0] resps[$];
    logic [1:0] resp;
    int unsigned long_write;
    int unsigned post_write;
    int unsigned post_read;
    int unsigned beats_before;
    int unsigned ready_in_reset;

    // memory written by DMA before the reset, summed by the program after it
    for (int unsigned block = 0; block < 4; block++) begin
      values.delete();
      for (int unsigned n = 0; n < 8; n++)
      values.push_back({16'(32'hA000 + 32 * block + 2 * n + 1), 16'(32'h5000 + 32 * block + 2 * n)
                       });
      burst_data(dtcm_byte(ResetDmaArea + 16 * block), 3'd2, BurstIncr, 8, values, data, strb);
      write_burst(4'd1, dtcm_byte(ResetDmaArea + 16 * block), 3'd2, BurstIncr, data, strb, resp);
      check(resp == RespOkay, $sformatf("DTCM burst answered %s", resp_name(resp)));
    end
    wait (tb_top.finished);

    // a 64-beat burst, cut by rst_ni after 16 beats or more
    values.delete();
    for (int unsigned n = 0; n < 64; n++) values.push_back({16'(16'hC000 + n), 16'(16'h3000 + n)});
    burst_data(dtcm_byte(ResetOrphans), 3'd2, BurstIncr, 64, values, data, strb);
    beats_before = tb_top.beat_count;
    long_write =
        tb_top.u_dma.start_write(4'd2, dtcm_byte(ResetOrphans), 3'd2, BurstIncr, data, strb);
    wait (tb_top.beat_count >= beats_before + 16);

    ready_in_reset = 0;
    post_write = 0;
    post_read = 0;
    fork
      tb_top.core_reset(6);
      begin
        wait (!tb_top.rst_n);
        @(negedge tb_top.clk);
        // queued in reset, so they start in the first cycle after it
        data.delete();
        strb.delete();
        data.push_back(32'h5AA5_C33C);
        strb.push_back(4'b1111);
        post_write = tb_top.u_dma.start_write(4'd3, dtcm_byte(ResetPost) & ~32'd3, 3'd2, BurstIncr,
                                              data, strb);
        post_read = tb_top.u_dma.start_read(4'd4, dtcm_byte(ResetDmaArea), 8'd1, 3'd2, BurstIncr);
        while (!tb_top.rst_n) begin
          @(negedge tb_top.clk);
          #1;
          if (tb_top.s_axi_awready || tb_top.s_axi_wready || tb_top.s_axi_arready) ready_in_reset++;
        end
      end
    join
    check(tb_top.u_dma.tag_aborted(long_write), "the burst cut by rst_ni completed");
    check(ready_in_reset == 0, $sformatf("slave ready high in %0d reset cycles", ready_in_reset));
    tb_top.u_dma.wait_tag(post_write);
    tb_top.u_dma.wait_tag(post_read);
    check(!tb_top.u_dma.tag_aborted(post_write) && tb_top.u_dma.tag_resp(post_write, 0) == RespOkay,
          "first write after reset failed");
    check(!tb_top.u_dma.tag_aborted(post_read) && tb_top.u_dma.tag_responses(post_read
          ) == 2 && tb_top.u_dma.tag_resp(post_read, 0) == RespOkay && tb_top.u_dma.tag_resp(
          post_read, 1) == RespOkay, "first read after reset failed");
    $display("dma_reset: first write after reset took %0d cycles, first read %0d",
             tb_top.u_dma.tag_cycles(post_write), tb_top.u_dma.tag_cycles(post_read));

    // the second run ends; every word the cut burst may have written is read back
    wait (tb_top.finished);
    read_burst(4'd5, dtcm_byte(ResetOrphans), 8'd63, 3'd2, BurstIncr, data, resps);
    foreach (resps[i]) check(resps[i] == RespOkay, "read of the cut burst's words failed");
    read_burst(4'd6, dtcm_byte(ResetDmaArea), 8'd31, 3'd2, BurstIncr, data, resps);
    read_burst(4'd7, dtcm_byte(ResetCoreArea), 8'd31, 3'd2, BurstIncr, data, resps);
    read_burst(4'd8, dtcm_byte(ResetPost) & ~32'd3, 8'd0, 3'd2, BurstIncr, data, resps);
    check(data[0] == 32'h5AA5_C33C, $sformatf("word written after reset reads %08h", data[0]));
  endtask

  // ---------------------------------------------------------------------------
  // dma_read: reads of every target and burst form while the core stores
  // ---------------------------------------------------------------------------
  localparam int unsigned ReadWorkers = 4;
  localparam int unsigned ReadsPerWorker = 60;
  localparam int unsigned ReadStoreArea = 'h1000;  // 64 words the program keeps storing to

  task automatic read_worker(input int unsigned worker);
    for (int unsigned n = 0; n < ReadsPerWorker; n++) begin
      data_t data[$];
      logic [1:0] resps[$];
      logic [31:0] base;
      logic [31:0] span;
      logic [31:0] addr;
      logic [2:0] size;
      logic [1:0] burst;
      logic [7:0] len;
      int unsigned bytes;
      int unsigned kind;

      kind = random_below(8);
      if (kind < 3) begin
        base = dtcm_byte(ReadStoreArea);
        span = 128;
      end else if (kind < 5) begin
        base = SlvDtcmBase;
        span = 2 * DTCM_WORDS;
      end else if (kind < 7) begin
        base = SlvItcmBase;
        span = 32'h0400;
      end else begin
        base = mmr_byte('h8200);
        span = 32'h0100;
      end
      case (random_below(
          6
      ))
        0: size = 3'd0;
        1, 2: size = 3'd1;
        default: size = 3'd2;
      endcase
      bytes = 1 << size;
      case (random_below(
          5
      ))
        0: begin
          burst = BurstFixed;
          len   = 8'(random_below(4));
        end
        1: begin
          burst = BurstWrap;
          len   = 8'((2 << random_below(4)) - 1);
        end
        default: begin
          burst = BurstIncr;
          len   = 8'(random_below(16));
        end
      endcase
      // stay inside the target: an INCR burst ends before the end of the span
      addr = base + 32'(random_below(span - (32'(len) + 1) * bytes)) & ~32'(bytes - 1);
      read_burst(4'(worker), addr, len, size, burst, data, resps);
      foreach (resps[i])
      check(resps[i] == RespOkay, $sformatf(
            "read at %08h (len %0d size %0d burst %0d) beat %0d answered %s",
            addr,
            len,
            size,
            burst,
            i,
            resp_name(
                resps[i]
            )
            ));
      idle_cycles(random_below(6));
    end
  endtask

  task automatic read_case();
    for (int unsigned worker = 1; worker <= ReadWorkers; worker++) begin
      automatic int unsigned id = worker;
      fork
        read_worker(id);
      join_none
    end
    wait fork;
    write_word(Stop, 16'h0001);
  endtask

  // ---------------------------------------------------------------------------
  // dma_regs: unit registers read and cleared while the core uses the register bus
  // ---------------------------------------------------------------------------
  task automatic regs_case();
    data_t data[$];
    data_t values[$];
    logic [3:0] strb[$];
    logic [1:0] resps[$];
    logic [1:0] resp;
    logic [31:0] word;

    // reset values
    expect_reg(FeStatus, 16'h0000, "FE_STATUS");
    expect_reg(FeAddrLo, 16'h0000, "FE_ADDR_LO");
    expect_reg(FeAddrHi, 16'h0000, "FE_ADDR_HI");
    expect_reg(FeSynd, 16'h0000, "FE_SYND");
    for (int unsigned r = 0; r < 6; r++)
      expect_reg(CntItcmC + r, 16'h0000, $sformatf("counter %04h", CntItcmC + r));
    expect_reg(WdtCtrl, 16'h0000, "WDT_CTRL");
    expect_reg(WdtLoad, 16'hFFFF, "WDT_LOAD");
    expect_reg(WdtCount, 16'h0000, "WDT_COUNT");
    expect_reg(NmiStatus, 16'h0000, "NMI_STATUS");
    expect_reg(ScrubCtrl, 16'h0000, "SCRUB_CTRL");
    expect_reg(ScrubRate, 16'h0100, "SCRUB_RATE");
    expect_reg(ScrubAddr, 16'h0000, "SCRUB_ADDR");
    expect_reg(ScrubFixed, 16'h0000, "SCRUB_FIXED");

    // the DTCM counters as one burst of 16 beats, two registers a beat
    read_burst(4'd1, mmr_byte(CntDtcmC), 8'd15, 3'd2, BurstIncr, data, resps);
    foreach (data[i]) begin
      check(resps[i] == RespOkay, $sformatf(
            "DTCM counter beat %0d answered %s", i, resp_name(resps[i])));
      check(data[i] == 32'h0, $sformatf(
            "DTCM counters %04h and %04h read %08h", CntDtcmC + 2 * i, CntDtcmC + 2 * i + 1, data[i]
            ));
    end

    // unlisted addresses read as zero
    expect_reg('h8205, 16'h0000, "unlisted 8205");
    expect_reg('h8216, 16'h0000, "unlisted 8216");
    expect_reg('h8244, 16'h0000, "unlisted 8244");
    expect_reg('h8250, 16'h0000, "unlisted 8250");
    expect_reg('h8324, 16'h0000, "unlisted 8324");
    expect_reg('h83FF, 16'h0000, "unlisted 83FF");

    // a write of any value clears a counter, and writes of read-only or unlisted registers
    // change nothing
    write_reg(CntItcmC, 16'h1234, RespOkay);
    expect_reg(CntItcmC, 16'h0000, "CNT_ITCM_C after a write");
    write_reg(CntDtcmU + 5, 16'hFFFF, RespOkay);
    expect_reg(CntDtcmU + 5, 16'h0000, "CNT_DTCM_U[5] after a write");
    write_reg(FeClear, 16'h0001, RespOkay);
    expect_bits(FeStatus, 16'h0000, 16'hC000, "FE_STATUS valid and overflow after FE_CLEAR");
    write_reg(NmiStatus, 16'h000F, RespOkay);
    expect_reg(NmiStatus, 16'h0000, "NMI_STATUS after a clear");
    write_reg(ScrubFixed, 16'h0005, RespOkay);
    expect_reg(ScrubFixed, 16'h0000, "SCRUB_FIXED after a write");
    write_reg(WdtCount, 16'h0077, RespOkay);
    expect_reg(WdtCount, 16'h0000, "WDT_COUNT after a write");
    write_reg('h8250, 16'h4321, RespOkay);
    expect_reg('h8250, 16'h0000, "unlisted 8250 after a write");

    // plain registers keep what is written
    write_reg(ScrubRate, 16'h0040, RespOkay);
    expect_reg(ScrubRate, 16'h0040, "SCRUB_RATE");
    write_reg(WdtLoad, 16'h1234, RespOkay);
    expect_reg(WdtLoad, 16'h1234, "WDT_LOAD");
    write_reg(WdtLoad, 16'hFFFF, RespOkay);

    // one beat, two registers: SCRUB_CTRL low half, SCRUB_RATE high half
    tb_top.u_dma.write32(mmr_byte(ScrubCtrl), 32'h0080_0000, 4'b1111, resp);
    check(resp == RespOkay, $sformatf("SCRUB_CTRL and SCRUB_RATE write answered %s", resp_name(resp)
          ));
    tb_top.u_dma.read32(mmr_byte(ScrubCtrl), word, resp);
    check(resp == RespOkay && word == 32'h0080_0000, $sformatf(
          "SCRUB_CTRL and SCRUB_RATE read %08h (%s), expected 00800000", word, resp_name(resp)));

    // a half with one strobe answers SLVERR and writes nothing
    tb_top.u_dma.write32(mmr_byte(ScrubCtrl), 32'h0033_0000, 4'b0100, resp);
    check(resp == RespSlvErr, $sformatf("single-strobe register write answered %s", resp_name(resp)
          ));
    expect_reg(ScrubRate, 16'h0080, "SCRUB_RATE after a single-strobe write");
    write_reg(ScrubRate, 16'h0100, RespOkay);

    // a burst over the watchdog and NMI registers, and a 16-bit beat
    read_burst(4'd2, mmr_byte(WdtCtrl), 8'd1, 3'd2, BurstIncr, data, resps);
    check(resps.size() == 2 && resps[0] == RespOkay && resps[1] == RespOkay,
          "watchdog register burst failed");
    check(data[0] == 32'hFFFF_0000 && data[1] == 32'h0000_0000, $sformatf(
          "WDT_CTRL to NMI_STATUS read %08h %08h", data[0], data[1]));
    read_burst(4'd3, mmr_byte(ScrubRate), 8'd0, 3'd1, BurstIncr, data, resps);
    check(resps[0] == RespOkay && data[0][31:16] == 16'h0100, $sformatf(
          "SCRUB_RATE 16-bit read %04h (%s)", data[0][31:16], resp_name(resps[0])));

    write_word(Stop, 16'h0001);
  endtask

  // ---------------------------------------------------------------------------
  // dma_mpu: MPU maps written by DMA while the program polls, used after isync
  // ---------------------------------------------------------------------------
  localparam int unsigned MpuBase = 'h8180;
  localparam logic [15:0] RoutineFirst = 16'h0800;
  localparam logic [15:0] RoutineLast = 16'h083F;
  localparam logic [15:0] WordsFirst = 16'h2000;
  localparam logic [15:0] WordsLast = 16'h20FF;

  task automatic mpu_case();
    logic [1:0] resp;
    logic [31:0] word;

    // region 0: the routine, enabled without rights; region 1: data words, supervisor read only
    wait_word(Ready, 16'h0001);
    write_reg(MpuBase + 0, RoutineFirst, RespOkay);
    write_reg(MpuBase + 1, RoutineLast, RespOkay);
    write_reg(MpuBase + 2, 16'h0000, RespOkay);
    write_reg(MpuBase + 3, 16'h8000, RespOkay);
    write_reg(MpuBase + 4, WordsFirst, RespOkay);
    write_reg(MpuBase + 5, WordsLast, RespOkay);
    write_reg(MpuBase + 6, 16'h0000, RespOkay);
    write_reg(MpuBase + 7, 16'hC020, RespOkay);

    // region 2 in one beat of two registers, left disabled by attributes with only reserved bits
    tb_top.u_dma.write32(mmr_byte(MpuBase + 8), 32'h3FFF_3000, 4'b1111, resp);
    check(resp == RespOkay, $sformatf("MPU_LO[2] and MPU_HI[2] write answered %s", resp_name(resp)
          ));
    write_reg(MpuBase + 11, 16'h3FC0, RespOkay);
    tb_top.u_dma.write32(mmr_byte(MpuBase + 10), 32'h0033_0000, 4'b0100, resp);
    check(resp == RespSlvErr, $sformatf("single-strobe MPU_ATTR[2] write answered %s",
                                        resp_name(resp)));

    expect_reg(MpuBase + 0, RoutineFirst, "MPU_LO[0]");
    expect_reg(MpuBase + 1, RoutineLast, "MPU_HI[0]");
    expect_reg(MpuBase + 3, 16'h8000, "MPU_ATTR[0]");
    expect_reg(MpuBase + 7, 16'hC020, "MPU_ATTR[1]");
    tb_top.u_dma.read32(mmr_byte(MpuBase + 8), word, resp);
    check(resp == RespOkay && word == 32'h3FFF_3000, $sformatf(
          "MPU_LO[2] and MPU_HI[2] read %08h (%s), expected 3fff3000", word, resp_name(resp)));
    expect_reg(MpuBase + 11, 16'h0000, "MPU_ATTR[2] with reserved bits written");
    write_word(Loaded, 16'h0001);

    // grant supervisor execute of the routine and supervisor writes of the words
    wait_word(Ready, 16'h0002);
    write_reg(MpuBase + 3, 16'h8008, RespOkay);
    write_reg(MpuBase + 7, 16'hC030, RespOkay);
    expect_reg(MpuBase + 3, 16'h8008, "MPU_ATTR[0] granted");
    write_word(Loaded, 16'h0002);
  endtask

  // ---------------------------------------------------------------------------
  // dma_errors: SLVERR and DECERR
  // ---------------------------------------------------------------------------
  localparam int unsigned ErrorArea = 'h2400;  // words the program does not touch

  task automatic expect_write(input logic [31:0] addr, input logic [2:0] size,
                              input logic [1:0] burst, input int unsigned count,
                              input logic [3:0] lanes, input logic [1:0] expected,
                              input string what);
    data_t data[$];
    data_t values[$];
    logic [3:0] strb[$];
    logic [1:0] resp;
    for (int unsigned n = 0; n < count; n++) values.push_back(32'hDEAD_0000 + n);
    burst_data(addr, size, burst, count, values, data, strb);
    if (lanes != 4'b0000) foreach (strb[i]) strb[i] = lanes;
    write_burst(4'd9, addr, size, burst, data, strb, resp);
    check(resp == expected, $sformatf(
          "%s: write answered %s, expected %s", what, resp_name(resp), resp_name(expected)));
  endtask

  task automatic expect_read(input logic [31:0] addr, input logic [2:0] size,
                             input logic [1:0] burst, input int unsigned count,
                             input logic [1:0] expected[$], input string what);
    data_t data[$];
    logic [1:0] resps[$];
    read_burst(4'd10, addr, 8'(count - 1), size, burst, data, resps);
    foreach (expected[i])
      check(resps[i] == expected[i], $sformatf(
            "%s: beat %0d answered %s, expected %s",
            what,
            i,
            resp_name(
                resps[i]
            ),
            resp_name(
                expected[i]
            )
            ));
  endtask

  task automatic errors_case();
    logic [31:0] unmapped[$];
    logic [ 3:0] single  [$];
    logic [ 1:0] expected[$];
    logic [31:0] data;
    logic [ 1:0] resp;

    // unmapped addresses
    unmapped = {
      SlvItcmBase + ITCM_BYTES,
      32'h000F_FFFC,
      32'h0011_0000,
      32'h001F_FFFC,
      32'h0020_0800,
      32'h4000_0000,
      32'hFFFF_FFFC
    };
    foreach (unmapped[i]) begin
      logic [31:0] addr;
      addr = unmapped[i];
      tb_top.u_dma.read32(addr, data, resp);
      check(resp == RespDecErr, $sformatf("read at unmapped %08h answered %s", addr, resp_name(resp)
            ));
      tb_top.u_dma.write32(addr, 32'h1234_5678, 4'b1111, resp);
      check(resp == RespDecErr, $sformatf(
            "write at unmapped %08h answered %s", addr, resp_name(resp)));
    end

    // core registers: SLVERR, zero, nothing written (t0 and t1 at index 4 and 5)
    tb_top.u_dma.read32(mmr_byte('h8000), data, resp);
    check(resp == RespSlvErr && data == 32'h0, $sformatf(
          "core register window read %08h answered %s", data, resp_name(resp)));
    tb_top.u_dma.write32(mmr_byte('h8008), 32'h7777_6666, 4'b1111, resp);
    check(resp == RespSlvErr, $sformatf("core register window write answered %s", resp_name(resp)));
    tb_top.u_dma.write32(mmr_byte('h80FE), 32'h7777_6666, 4'b1111, resp);
    check(resp == RespSlvErr, $sformatf("write at 80FE answered %s", resp_name(resp)));

    // single byte strobes on a DTCM half
    single = {4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0111, 4'b1101};
    foreach (single[i]) begin
      logic [3:0] lanes;
      lanes = single[i];
      tb_top.u_dma.write32(dtcm_byte(ErrorArea), 32'hFFFF_FFFF, lanes, resp);
      check(resp == RespSlvErr, $sformatf(
            "DTCM write with strobes %04b answered %s", lanes, resp_name(resp)));
    end
    expect_write(dtcm_byte(ErrorArea + 2), 3'd0, BurstIncr, 1, 4'b0000, RespSlvErr,
                 "DTCM byte beat");
    expect_write(dtcm_byte(ErrorArea + 4), 3'd2, BurstIncr, 1, 4'b0011, RespOkay,
                 "DTCM low half only");
    expect_write(dtcm_byte(ErrorArea + 6), 3'd2, BurstIncr, 1, 4'b0000, RespOkay,
                 "DTCM beat with no strobes");

    // bursts leaving their target: the beats inside are served
    expected = {RespOkay, RespOkay, RespDecErr, RespDecErr};
    expect_read(SlvDtcmBase + 2 * DTCM_WORDS - 8, 3'd2, BurstIncr, 4, expected, "DTCM end");
    expect_write(SlvDtcmBase + 2 * DTCM_WORDS - 8, 3'd2, BurstIncr, 4, 4'b0000, RespDecErr,
                 "DTCM end");
    expect_read(SlvItcmBase + ITCM_BYTES - 8, 3'd2, BurstIncr, 4, expected, "ITCM end");
    expect_read(SlvMmrBase + 32'h0000_07F8, 3'd2, BurstIncr, 4, expected, "register window end");
    expect_write(SlvMmrBase + 32'h0000_07F8, 3'd2, BurstIncr, 4, 4'b0000, RespDecErr,
                 "register window end");

    // burst forms the slave does not serve: SLVERR on every beat, no memory touched
    expected = {RespSlvErr, RespSlvErr};
    expect_read(dtcm_byte(ErrorArea + 8), 3'd3, BurstIncr, 2, expected, "8-byte beats");
    expect_write(dtcm_byte(ErrorArea + 8), 3'd3, BurstIncr, 2, 4'b1111, RespSlvErr, "8-byte beats");
    expected = {RespSlvErr, RespSlvErr, RespSlvErr};
    expect_read(dtcm_byte(ErrorArea + 16), 3'd2, BurstWrap, 3, expected, "WRAP of 3 beats");
    expect_write(dtcm_byte(ErrorArea + 16), 3'd2, BurstWrap, 3, 4'b1111, RespSlvErr,
                 "WRAP of 3 beats");
    expected = {RespSlvErr, RespSlvErr, RespSlvErr, RespSlvErr};
    expect_read(dtcm_byte(ErrorArea + 24) + 2, 3'd2, BurstWrap, 4, expected, "unaligned WRAP");
    expect_write(dtcm_byte(ErrorArea + 24) + 2, 3'd2, BurstWrap, 4, 4'b1111, RespSlvErr,
                 "unaligned WRAP");
    expect_write(SlvItcmBase + 32'h0000_7000 + 2, 3'd2, BurstWrap, 4, 4'b1111, RespSlvErr,
                 "unaligned WRAP on the ITCM");

    // the words are read back by the reference check
    expected.delete();
    repeat (16) expected.push_back(RespOkay);
    expect_read(dtcm_byte(ErrorArea), 3'd2, BurstIncr, 16, expected, "error area");
    expected = {RespOkay, RespOkay, RespOkay, RespOkay};
    expect_read(SlvItcmBase + 32'h0000_7000, 3'd2, BurstIncr, 4, expected, "ITCM area");

    write_word(Stop, 16'h0001);
  endtask

  // ---------------------------------------------------------------------------
  // dma_ecc: a double-bit error read by DMA
  // ---------------------------------------------------------------------------
  localparam int unsigned NmiCount = 'h3F10;  // incremented by the program's NMI handler

  task automatic wait_signal(input bit level, input int unsigned limit, output bit seen);
    seen = 0;
    for (int unsigned n = 0; n < limit && !seen; n++) begin
      @(negedge tb_top.clk);
      seen = tb_top.err_nmi == level;
    end
  endtask

  task automatic ecc_word(input int unsigned word, input logic [15:0] value, input bit wide,
                          input int unsigned entries);
    logic [BankBits-1:0] bank;
    int unsigned row;
    logic [15:0] seen;
    logic [31:0] data;
    logic [1:0] resp;
    bit rose;
    bit fell;

    tb_top.dtcm_place(AddrBits'(word), bank, row);
    tb_top.flip_dtcm_bits(word, 22'(1 << 2 | 1 << 11));
    tb_top.dtcm_poisoned[word] = 1;

    if (wide) begin
      tb_top.u_dma.read32(dtcm_byte(word) & ~32'd3, data, resp);
    end else begin
      data_t beats[$];
      logic [1:0] resps[$];
      read_burst(4'd2, dtcm_byte(word), 8'd0, 3'd1, BurstIncr, beats, resps);
      resp = resps[0];
    end
    check(resp == RespSlvErr, $sformatf(
          "DMA read of word %04h with two flipped bits answered %s", word, resp_name(resp)));
    wait_signal(1'b1, 200, rose);
    check(rose, $sformatf("err_nmi_o did not rise after the DMA read of word %04h", word));
    expect_reg(CntDtcmU + int'(bank), 16'h0001, $sformatf("CNT_DTCM_U[%0d]", bank));
    expect_reg(FeStatus, 16'h8601, "FE_STATUS (valid, kind 6, DTCM)");
    expect_reg(FeAddrLo, 16'(word), "FE_ADDR_LO");
    expect_reg(FeAddrHi, 16'(bank) << 8, "FE_ADDR_HI");
    wait_signal(1'b0, 2000, fell);
    check(fell, "err_nmi_o still high, the NMI handler did not clear NMI_STATUS");
    check(tb_top.nmi_entries == entries, $sformatf(
          "%0d error NMI entries, expected %0d", tb_top.nmi_entries, entries));
    wait_word(NmiCount, 16'(entries));

    // clear the capture and the counter
    write_reg(FeClear, 16'h0001, RespOkay);
    expect_bits(FeStatus, 16'h0000, 16'hC000, "FE_STATUS valid and overflow after FE_CLEAR");
    write_reg(CntDtcmU + int'(bank), 16'h0000, RespOkay);
    expect_reg(CntDtcmU + int'(bank), 16'h0000, $sformatf("CNT_DTCM_U[%0d] after a write", bank));

    // a full write repairs the word
    write_word(word, value);
    read_word(word, seen);
    check(seen == value, $sformatf("repaired word %04h reads %04h", word, seen));
    expect_reg(CntDtcmU + int'(bank), 16'h0000, $sformatf("CNT_DTCM_U[%0d] after the repair", bank
               ));
  endtask

  task automatic ecc_case();
    wait (tb_top.packets > 20);
    ecc_word('h1235, 16'h6A6A, 1'b1, 1);
    ecc_word('h5678, 16'h1E1E, 1'b0, 2);
    write_word(Stop, 16'h0001);
  endtask

  // ---------------------------------------------------------------------------
  // ENTRY
  // ---------------------------------------------------------------------------
  // ---------------------------------------------------------------------------
  // dma_tcm_ends: the last words of both TCMs and the first word of the last DTCM bank
  // ---------------------------------------------------------------------------
  localparam int unsigned EndsFlag = 'h0F00;  // the case's step, written by DMA
  localparam int unsigned EndsDone = 'h0F01;  // the program's step, written by the program
  localparam int unsigned LastWord = DTCM_WORDS - 1;
  localparam int unsigned LastBankFirst = DTCM_WORDS - 2 * (DTCM_WORDS / DTCM_BANKS) + 1;
  localparam logic [31:0] ItcmLast = SlvItcmBase + ITCM_BYTES - 4;

  task automatic tcm_ends_case();
    logic [31:0] data;
    logic [ 1:0] resp;

    // DTCM: a narrow write to the first row of the last bank, a pair on the last two words
    write_word(LastBankFirst, 16'hB1B1);
    tb_top.u_dma.write32(dtcm_byte(LastWord - 1), 32'hE1E1_5A5A, 4'b1111, resp);
    check(resp == RespOkay, $sformatf("DTCM pair at %04h answered %s", LastWord - 1, resp_name(resp)
          ));
    tb_top.u_dma.write32(dtcm_byte(DTCM_WORDS), 32'h1234_5678, 4'b1111, resp);
    check(resp == RespDecErr, $sformatf("write past the DTCM answered %s", resp_name(resp)));

    // ITCM: ld #0x5a5a, t2 and nop, nop, nop, ret in the last two words
    tb_top.u_dma.write32(ItcmLast - 4, 32'h5A5A_0630, 4'b1111, resp);
    check(resp == RespOkay, $sformatf("ITCM write answered %s", resp_name(resp)));
    tb_top.u_dma.write32(ItcmLast, 32'h0100_0000, 4'b1111, resp);
    check(resp == RespOkay, $sformatf("ITCM last word write answered %s", resp_name(resp)));
    tb_top.u_dma.write32(ItcmLast + 4, 32'h0000_0000, 4'b1111, resp);
    check(resp == RespDecErr, $sformatf("write past the ITCM answered %s", resp_name(resp)));
    write_word(EndsFlag, 16'h0001);

    // read back once the program has used them
    wait_word(EndsDone, 16'h0001);
    tb_top.u_dma.read32(ItcmLast, data, resp);
    check(resp == RespOkay && data == 32'h0100_0000, $sformatf(
          "ITCM last word reads %08h, answered %s", data, resp_name(resp)));
    tb_top.u_dma.read32(dtcm_byte(LastWord - 1), data, resp);
    check(resp == RespOkay, $sformatf("DTCM pair read answered %s", resp_name(resp)));
    $display("dma_tcm_ends: last DTCM pair %08h, first word of bank %0d at %04h", data,
             DTCM_BANKS - 1, LastBankFirst);
    tb_top.u_dma.read32(dtcm_byte(DTCM_WORDS), data, resp);
    check(resp == RespDecErr, $sformatf("read past the DTCM answered %s", resp_name(resp)));
    wait (tb_top.finished);
  endtask

  task automatic run(input string name);
    rng_state = 32'h1F12_3BB5 ^ (tb_top.seed * 32'h0101_0101);
    $display("DMA case %s", name);
    // Each case runs in a process of its own, which Verilator compiles to a function of its
    // own; inlined into one process, the cases made one C++ function too large to compile fast
    case (name)
      "dma_race": fork race_case(); join
      "dma_itcm": fork itcm_case(); join
      "dma_reset": fork reset_case(); join
      "dma_read": fork read_case(); join
      "dma_regs": fork regs_case(); join
      "dma_errors": fork errors_case(); join
      "dma_ecc": fork ecc_case(); join
      "dma_mpu": fork mpu_case(); join
      "dma_tcm_ends": fork tcm_ends_case(); join
      default: check(0, $sformatf("no DMA case %s", name));
    endcase
    if (failures != 0)
      tb_top.finish_test(
          0, $sformatf("%0d checks of DMA case %s failed, first: %s", failures, name, first_failure
          ));
  endtask

endmodule
