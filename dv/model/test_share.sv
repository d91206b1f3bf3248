module test_share;

  import hii_pkg::*;
  import hii_iss_pkg::*;
  import tb_share_pkg::*;

  localparam int unsigned Word = 32'h0100;
  localparam int unsigned Flag = 32'h0200;

  tb_share env;
  int passed = 0;
  int failed = 0;
  int case_errors;
  string case_name;

  // CASE BOOKKEEPING
  function automatic void start(string name);
    case_name = name;
    case_errors = 0;
    env = new(2, 32768);
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) return;
    $display("FAIL %s: %s", case_name, what);
    case_errors++;
  endfunction

  function automatic void done();
    if (case_errors == 0) begin
      $display("PASS %s", case_name);
      passed++;
    end else begin
      failed++;
    end
  endfunction

  // PACKETS
  function automatic hii_iss_rec packet(int unsigned addr = 0, logic [15:0] value = 0,
                                        bit store = 0);
    hii_iss_rec rec;
    rec = new();
    rec.fault = FaultNone;
    if (store) begin
      rec.mem_addr.push_back(16'(addr));
      rec.mem_data.push_back(value);
    end
    return rec;
  endfunction

  // A store of core k whose trace record is in cycle at
  function automatic void store(int k, int unsigned addr, logic [15:0] value, longint unsigned at);
    env.begin_packet(k, at);
    env.begin_try();
    env.accept(packet(addr, value, 1));
    env.retired(k, at, 0);
  endfunction

  // Six packets of core k with trace records from cycle from on
  function automatic void packets(int k, longint unsigned from);
    for (int i = 0; i < int'(WindowPackets); i++) env.retired(k, from + longint'(i), 0);
  endfunction

  // Values a read of core k in the packet traced in cycle at may return
  function automatic void values(int k, int unsigned addr, bit pair, longint unsigned at,
                                 logic [15:0] stored, logic [15:0] stored_high,
                                 output logic [15:0] low[$], output logic [15:0] high[$]);
    env.begin_packet(k, at);
    env.begin_try();
    void'(env.dtcm_read(16'(addr), pair ? 1 : 0, stored, stored_high));
    if (pair) void'(env.dtcm_read(16'(addr + 1), 2, 16'h0000, 16'h0000));
    low  = env.reads[0].low;
    high = env.reads[0].high;
  endfunction

  function automatic bit has(logic [15:0] low[$], logic [15:0] high[$], logic [15:0] value,
                             logic [15:0] value_high = 16'h0000);
    foreach (low[i]) if (low[i] == value && high[i] == value_high) return 1;
    return 0;
  endfunction

  initial begin
    logic [15:0] low[$];
    logic [15:0] high[$];
    logic [15:0] standing[$];
    string why;

    // STORES OF THE OTHER CORE AGAINST THE READ WINDOW
    start("other core's store in the read window: old or new");
    store(1, Word, 16'h1111, 101);
    packets(0, 90);
    values(0, Word, 0, 104, 16'h1111, 0, low, high);
    check(has(low, high, 16'h0000) && has(low, high, 16'h1111), "old and new both allowed");
    done();

    start("a store after the read window is not seen");
    store(1, Word, 16'h1111, 101);
    packets(0, 90);
    values(0, Word, 0, 102, 16'h0000, 0, low, high);
    check(!has(low, high, 16'h1111), "new value allowed before its W cycle");
    done();

    start("a store before the read window must be seen");
    store(1, Word, 16'h1111, 101);
    packets(0, 200);
    values(0, Word, 0, 210, 16'h1111, 0, low, high);
    check(!has(low, high, 16'h0000), "old value allowed long after the store");
    done();

    start("own store is seen by the own read");
    packets(0, 90);
    store(0, Word, 16'h2222, 101);
    values(0, Word, 0, 104, 16'h2222, 0, low, high);
    check(!has(low, high, 16'h0000), "old value allowed after the own store");
    done();

    // 32-BIT READS
    start("a 32-bit read never takes half of a store");
    env.begin_packet(1, 101);
    env.begin_try();
    begin
      hii_iss_rec rec;
      rec = packet(Word, 16'h3333, 1);
      rec.mem_addr.push_back(16'(Word + 1));
      rec.mem_data.push_back(16'h3333);
      env.accept(rec);
    end
    packets(0, 90);
    values(0, Word, 1, 104, 16'h3333, 16'h3333, low, high);
    check(has(low, high, 16'h0000, 16'h0000) && has(low, high, 16'h3333, 16'h3333),
          "whole old and whole new allowed");
    check(!has(low, high, 16'h0000, 16'h3333) && !has(low, high, 16'h3333, 16'h0000),
          "half of the store allowed");
    done();

    start("two 16-bit stores in two cycles seen by one 32-bit read");
    store(1, Word, 16'h4444, 101);
    store(1, Word + 1, 16'h5555, 103);
    packets(0, 90);
    values(0, Word, 1, 110, 16'h4444, 16'h5555, low, high);
    check(has(low, high, 16'h4444, 16'h0000), "low written first, high not yet");
    check(!has(low, high, 16'h0000, 16'h5555), "high seen without the older low");
    done();

    // READS IN PROGRAM ORDER
    start("data written before a flag is seen after the flag");
    store(1, Word, 16'h6666, 82);
    store(1, Flag, 16'h0001, 101);
    packets(0, 60);
    values(0, Flag, 0, 110, 16'h0001, 0, low, high);
    check(has(low, high, 16'h0000) && has(low, high, 16'h0001), "flag old or new");
    foreach (low[i]) if (low[i] == 16'h0001) env.choice.push_back(i);
    env.accept(packet());
    env.retired(0, 110, 0);
    values(0, Word, 0, 111, 16'h6666, 0, low, high);
    check(!has(low, high, 16'h0000), "stale data allowed after the new flag");
    done();

    start("data read before a flag may be old");
    store(1, Word, 16'h6666, 82);
    packets(0, 60);
    values(0, Word, 0, 85, 16'h6666, 0, low, high);
    check(has(low, high, 16'h0000), "old data refused in the store's window");
    done();

    // TWO STORES IN ONE CYCLE
    start("two stores of one word in one cycle: either stands");
    store(0, Word, 16'h7777, 101);
    store(1, Word, 16'h8888, 101);
    env.standing(Word, standing);
    check(standing.size() == 2, $sformatf("%0d standing values", standing.size()));
    store(1, Word, 16'h9999, 105);
    env.standing(Word, standing);
    check(standing.size() == 1 && standing[0] == 16'h9999, "a later store stands alone");
    done();

    // SEMAPHORES
    start("a free semaphore is acquired by its first reader");
    env.begin_packet(0, 100);
    env.begin_try();
    check(env.unit_read(MmrSemaphore) == 16'h0001, "free semaphore reads 1");
    env.accept(packet());
    env.retired(0, 100, 0);
    env.begin_packet(0, 101);
    env.begin_try();
    check(env.unit_read(MmrSemaphore) == 16'h0000, "the owner reads 0");
    env.accept(packet());
    env.begin_packet(1, 102);
    env.begin_try();
    check(env.unit_read(MmrSemaphore) == 16'h0000, "the other core reads 0");
    env.accept(packet());
    check(env.errors.size() == 0, "no error");
    done();

    start("a second owner is an error");
    env.begin_packet(0, 100);
    env.begin_try();
    void'(env.unit_read(MmrSemaphore));
    env.accept(packet());
    env.retired(0, 100, 0);
    env.retired(1, 98, 0);
    env.begin_packet(1, 102);
    env.begin_try();
    void'(env.unit_read(MmrSemaphore));
    env.choice.push_back(1);
    env.begin_try();
    check(env.unit_read(MmrSemaphore) == 16'h0001, "the other core's 1 is a candidate");
    env.accept(packet());
    check(env.errors.size() == 1, $sformatf("%0d errors", env.errors.size()));
    done();

    start("a write by the other core does not free, the owner's does");
    env.begin_packet(0, 100);
    env.begin_try();
    void'(env.unit_read(MmrSemaphore + 2));
    env.accept(packet());
    env.begin_packet(1, 105);
    env.begin_try();
    env.unit_write(MmrSemaphore + 2, 16'h0000);
    env.accept(packet());
    check(env.sem_owner[2] == 0, "freed by the other core");
    env.begin_packet(0, 110);
    env.begin_try();
    env.unit_write(MmrSemaphore + 2, 16'h0000);
    env.accept(packet());
    check(env.sem_owner[2] == WriterNone, "not freed by its owner");
    done();

    start("a free semaphore read 0 needs the other core's acquire near");
    packets(1, 90);
    env.begin_packet(1, 100);
    env.begin_try();
    void'(env.unit_read(MmrSemaphore + 3));
    env.choice.push_back(1);
    env.begin_try();
    check(env.unit_read(MmrSemaphore + 3) == 16'h0000, "0 is a candidate");
    env.accept(packet());
    env.retired(1, 100, 0);
    env.retired(1, 200, 0);
    check(env.errors.size() == 1, $sformatf("%0d errors without an acquire", env.errors.size()));
    env = new(2, 32768);
    packets(1, 90);
    env.begin_packet(1, 100);
    env.begin_try();
    env.choice.push_back(1);
    void'(env.unit_read(MmrSemaphore + 3));
    env.accept(packet());
    env.retired(1, 100, 0);
    env.begin_packet(0, 104);
    env.begin_try();
    void'(env.unit_read(MmrSemaphore + 3));
    env.accept(packet());
    env.retired(0, 104, 0);
    env.retired(1, 200, 0);
    check(env.errors.size() == 0, $sformatf("%0d errors with an acquire", env.errors.size()));
    done();

    // DOORBELLS
    start("an edge doorbell is entered once per rise");
    env.begin_packet(1, 90);
    env.begin_try();
    env.unit_write(MmrDbCfg, 16'h0033);
    env.accept(packet());
    env.begin_packet(0, 100);
    env.begin_try();
    env.unit_write(MmrDoorbell + 1, 16'h0001);
    env.accept(packet());
    why = env.doorbell_entry(1, 120);
    check(why == "", {"first entry refused:", why});
    why = env.doorbell_entry(1, 140);
    check(why != "", "second entry without a rise accepted");
    env.begin_packet(0, 150);
    env.begin_try();
    env.unit_write(MmrDoorbell + 1, 16'h0000);
    env.accept(packet());
    env.begin_packet(0, 160);
    env.begin_try();
    env.unit_write(MmrDoorbell + 1, 16'h0001);
    env.accept(packet());
    why = env.doorbell_entry(1, 180);
    check(why == "", {"entry after a new rise refused:", why});
    done();

    start("a disabled doorbell is never entered");
    env.begin_packet(0, 100);
    env.begin_try();
    env.unit_write(MmrDoorbell + 1, 16'h0001);
    env.accept(packet());
    check(env.doorbell_entry(1, 120) != "", "entry with DBCFG clear accepted");
    done();

    start("CORE_ID reads the reading core");
    env.begin_packet(1, 100);
    env.begin_try();
    check(env.unit_read(MmrCoreId) == 16'h0001, "core 1");
    env.begin_packet(0, 100);
    env.begin_try();
    check(env.unit_read(MmrCoreId) == 16'h0000, "core 0");
    done();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "shared reference self-test failed");
    $finish;
  end

endmodule
