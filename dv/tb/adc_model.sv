// ADC model: echo samples streamed through the DMA host into a DTCM ring, block by block.
module adc_model;

  import hii_pkg::*;

  typedef logic [31:0] data_t;

  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam int SampleMax = 2047;  // 12-bit converter
  localparam int SampleMin = -2048;

  // Layout, from plusargs that the stream test takes from the firmware's symbols
  int unsigned blocks;
  int unsigned block_words;
  int unsigned slots;
  int unsigned ring;
  int unsigned flags;
  int unsigned acks;
  int unsigned outputs;
  int unsigned output_words;
  int noise;  // noise amplitude in LSB
  logic [15:0] pulse[$];  // Q15 pulse shape
  int log_file;

  int unsigned rng_state = 32'h3C6E_F372;
  int unsigned samples_written = 0;
  int unsigned failures = 0;
  string first_failure;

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
    $display("FAIL-CHECK adc: %s at cycle %0d", what, tb_top.bus_cycle);
  endfunction

  function automatic logic [31:0] dtcm_byte(int unsigned word);
    return SlvDtcmBase + 32'(2 * word);
  endfunction

  // ---------------------------------------------------------------------------
  // ECHO
  // ---------------------------------------------------------------------------
  // The pulse at a random delay and gain plus triangular noise, rounded and clipped to 12 bits
  function automatic void make_echo(output logic [15:0] samples[$], output int unsigned delay,
                                    output int gain);
    samples.delete();
    delay = random_below(block_words - pulse.size() + 1);
    gain  = 600 + int'(random_below(1200));
    if (random_below(2) == 1) gain = -gain;
    for (int unsigned n = 0; n < block_words; n++) begin
      int value;
      value = int'(random_below(2 * noise + 1)) + int'(random_below(2 * noise + 1)) - 2 * noise;
      value = value / 2;
      if (n >= delay && n < delay + pulse.size())
        value += (gain * int'($signed(pulse[n-delay])) + 16384) >>> 15;
      if (value > SampleMax) value = SampleMax;
      if (value < SampleMin) value = SampleMin;
      samples.push_back(16'(value));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // TRANSFERS
  // ---------------------------------------------------------------------------
  task automatic write_word(input int unsigned word, input logic [15:0] value);
    logic [ 1:0] resp;
    logic [31:0] addr;
    addr = dtcm_byte(word);
    tb_top.u_dma.write32(addr & ~32'd3, addr[1] ? {value, 16'h0000} : {16'h0000, value},
                         addr[1] ? 4'b1100 : 4'b0011, resp);
    check(resp == RespOkay, $sformatf("write of word %04h answered %0d", word, resp));
  endtask

  task automatic read_word(input int unsigned word, output logic [15:0] value);
    logic [ 1:0] resp;
    logic [31:0] addr;
    logic [31:0] data;
    addr = dtcm_byte(word);
    tb_top.u_dma.read32(addr & ~32'd3, data, resp);
    value = addr[1] ? data[31:16] : data[15:0];
    check(resp == RespOkay, $sformatf("read of word %04h answered %0d", word, resp));
  endtask

  // One chunk of the block, as word beats or as halfword beats
  task automatic write_chunk(input logic [15:0] samples[$], input int unsigned first,
                             input int unsigned count, input int unsigned base,
                             input logic [3:0] id);
    data_t data[$];
    logic [3:0] strb[$];
    logic [1:0] resp;
    bit aborted;
    logic [2:0] size;
    size = (random_below(5) == 0) ? 3'd1 : 3'd2;
    for (int unsigned n = first; n < first + count; n += 2) begin
      if (size == 3'd2) begin
        data.push_back({samples[n+1], samples[n]});
        strb.push_back(4'b1111);
      end else begin
        data.push_back({16'h0000, samples[n]});
        strb.push_back(4'b0011);
        data.push_back({samples[n+1], 16'h0000});
        strb.push_back(4'b1100);
      end
    end
    tb_top.u_dma.write_burst(id, dtcm_byte(base + first), size, BurstIncr, data, strb, resp,
                             aborted);
    check(resp == RespOkay && !aborted, $sformatf(
          "sample burst at word %04h answered %0d", base + first, resp));
  endtask

  // A block in bursts of 2 to 32 words, up to three in flight
  task automatic write_block(input logic [15:0] samples[$], input int unsigned base);
    int unsigned at;
    at = 0;
    while (at < block_words) begin
      int unsigned count [3];
      int unsigned starts[3];
      for (int i = 0; i < 3; i++) begin
        starts[i] = at;
        count[i]  = 2 * (1 + random_below(16));
        if (at + count[i] > block_words) count[i] = block_words - at;
        at += count[i];
      end
      fork
        if (count[0] != 0) write_chunk(samples, starts[0], count[0], base, 4'd1);
        if (count[1] != 0) write_chunk(samples, starts[1], count[1], base, 4'd2);
        if (count[2] != 0) write_chunk(samples, starts[2], count[2], base, 4'd3);
      join
      repeat (random_below(12)) @(negedge tb_top.clk);
    end
  endtask

  // Waits for the firmware's acknowledge of a block, then logs the block's output
  task automatic collect(input int unsigned block);
    int unsigned slot;
    logic [15:0] seen;
    data_t data[$];
    logic [1:0] resps[$];
    bit aborted;
    string text;
    slot = block % slots;
    do begin
      repeat (8 + random_below(32)) @(negedge tb_top.clk);
      read_word(acks + slot, seen);
    end while (seen != 16'(block + 1));
    tb_top.u_dma.read_burst(4'd5, dtcm_byte(outputs + slot * output_words),
                            8'(output_words / 2 - 1), 3'd2, BurstIncr, data, resps, aborted);
    text = "";
    foreach (data[i]) begin
      check(resps[i] == RespOkay && !aborted, $sformatf(
            "output read of block %0d answered %0d", block, resps[i]));
      text = {text, $sformatf(" %04h %04h", data[i][15:0], data[i][31:16])};
    end
    $fdisplay(log_file, "output %0d%s", block, text);
  endtask

  // ---------------------------------------------------------------------------
  // STREAM
  // ---------------------------------------------------------------------------
  function automatic bit read_config();
    string pulse_path;
    int file;
    int value;
    string log_path;
    bit ok;
    ok = 1;
    ok &= $value$plusargs("adc_blocks=%d", blocks);
    ok &= $value$plusargs("adc_block=%d", block_words);
    ok &= $value$plusargs("adc_slots=%d", slots);
    ok &= $value$plusargs("adc_ring=%h", ring);
    ok &= $value$plusargs("adc_flags=%h", flags);
    ok &= $value$plusargs("adc_acks=%h", acks);
    ok &= $value$plusargs("adc_out=%h", outputs);
    ok &= $value$plusargs("adc_out_words=%d", output_words);
    ok &= $value$plusargs("adc_pulse=%s", pulse_path);
    ok &= $value$plusargs("adc_log=%s", log_path);
    if (!$value$plusargs("adc_noise=%d", noise)) noise = 40;
    if (!ok) return 0;
    file = $fopen(pulse_path, "r");
    if (file == 0) return 0;
    while ($fscanf(file, "%h", value) == 1) pulse.push_back(16'(value));
    $fclose(file);
    log_file = $fopen(log_path, "w");
    if (log_file == 0 || pulse.size() == 0) return 0;
    return pulse.size() <= block_words && block_words % 2 == 0;
  endfunction

  task automatic run();
    if (!read_config()) begin
      tb_top.finish_test(0, {
                         "ADC stream needs the +adc_ plusargs of the layout, a readable ",
                         "+adc_pulse file and +adc_log"
                         });
    end
    rng_state = rng_state ^ (tb_top.seed * 32'h2F0B_3A49);
    if (rng_state == 0) rng_state = 1;
    for (int unsigned block = 0; block < blocks; block++) begin
      logic [15:0] samples[$];
      int unsigned delay;
      int gain;
      int unsigned slot;
      string text;
      slot = block % slots;
      if (block >= slots) collect(block - slots);
      make_echo(samples, delay, gain);
      text = "";
      foreach (samples[i]) text = {text, $sformatf(" %04h", samples[i])};
      $fdisplay(log_file, "block %0d slot %0d delay %0d gain %0d", block, slot, delay, gain);
      $fdisplay(log_file, "samples %0d%s", block, text);
      write_block(samples, ring + slot * block_words);
      write_word(flags + slot, 16'(block + 1));
      samples_written += block_words;
    end
    for (int unsigned block = (blocks > slots) ? blocks - slots : 0; block < blocks; block++)
      collect(block);
    $fclose(log_file);
    $display("adc: %0d blocks of %0d samples streamed", blocks, block_words);
    if (failures != 0)
      tb_top.finish_test(0, $sformatf("%0d ADC transfers failed, first: %s", failures, first_failure
                         ));
  endtask

endmodule
