// MPU registers and checks against a reference written from the register descriptions.
module tb_mpu;

  import hii_pkg::*;

  localparam int Regions = 8;
  localparam int BlockWords = 128;
  localparam int Lo = 0;
  localparam int Hi = 1;
  localparam int Ext = 2;
  localparam int Attr = 3;
  localparam logic [15:0] AttrMask = 16'hC03F;
  localparam logic [15:0] BlockBase = 16'h8180;

  // Access kinds of the reference
  localparam int Read = 0;
  localparam int Write = 1;
  localparam int Exec = 2;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  mmr_req_t mmr_req;
  mmr_rsp_t mmr_rsp;
  mpu_cfg_t cfg;
  pc_t fetch_addr;
  logic fetch_user;
  logic fetch_ok;
  packet_t pkt;
  logic read_ok;
  logic write_ok;
  logic data_ok;
  logic [Regions-1:0] region_bad;
  err_event_t cfg_event;
  logic fetch_parity;
  logic read_parity;
  logic write_parity;

  always #5 clk = ~clk;

  hii_mpu u_mpu (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .mmr_req_i   (mmr_req),
      .mmr_rsp_o   (mmr_rsp),
      .cfg_o       (cfg),
      .region_bad_o(region_bad),
      .event_o     (cfg_event)
  );

  hii_mpu_check u_check (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .region_bad_i  (region_bad),
      .fetch_addr_i  (fetch_addr),
      .fetch_user_i  (fetch_user),
      .fetch_ok_o    (fetch_ok),
      .fetch_parity_o(fetch_parity),
      .pkt_i         (pkt),
      .read_ok_o     (read_ok),
      .write_ok_o    (write_ok),
      .read_parity_o (read_parity),
      .write_parity_o(write_parity),
      .ok_o          (data_ok)
  );

  // Parity events with the cycle they are seen in
  int unsigned cycle = 0;
  int unsigned event_cycles[$];
  logic [23:0] event_addrs[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && cfg_event.valid) begin
      event_cycles.push_back(cycle);
      event_addrs.push_back(cfg_event.addr);
      if (cfg_event.array != ArrMpu || cfg_event.kind != ErrParity || cfg_event.syndrome != '0) begin
        $display("FAIL [parity]: event array %0d kind %0d synd %0d", cfg_event.array,
                 cfg_event.kind, cfg_event.syndrome);
        failed++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RESULTS
  // ---------------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned failed = 0;
  string test_name = "";

  task automatic check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) begin
        $display("FAIL [%s]: %s", test_name, message);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  // Register images as software wrote them, fields decoded here on their own
  logic [15:0] ref_regs[Regions][4];

  function automatic void ref_reset();
    foreach (ref_regs[r, f]) ref_regs[r][f] = 16'h0000;
  endfunction

  function automatic logic [15:0] ref_read(int offset);
    if (offset >= 4 * Regions) return 16'h0000;
    return ref_regs[offset/4][offset%4];
  endfunction

  function automatic void ref_write(int offset, logic [15:0] value);
    if (offset >= 4 * Regions) return;
    ref_regs[offset/4][offset%4] = offset % 4 == Attr ? value & AttrMask : value;
  endfunction

  // MPU_ATTR bit of an access: SR 5, SW 4, SX 3, UR 2, UW 1, UX 0
  function automatic int perm_bit(bit user, int access);
    return (user ? 2 : 5) - access;
  endfunction

  // The highest-numbered enabled region of the space that holds the address decides.
  // Outside every region supervisor is allowed and user denied.
  function automatic bit ref_allows(longint addr, bit data_space, bit user, int access);
    bit allowed = !user;
    for (int r = 0; r < Regions; r++) begin
      longint start;
      longint last;
      longint key;
      logic [15:0] attr = ref_regs[r][Attr];
      if (attr[15] && attr[14] == data_space) begin
        if (data_space) begin
          start = longint'(ref_regs[r][Lo]);
          last  = longint'(ref_regs[r][Hi]);
          key   = addr % 65536;
        end else begin
          start = longint'(ref_regs[r][Ext] % 256) * 65536 + longint'(ref_regs[r][Lo]);
          last  = longint'(ref_regs[r][Ext] / 256) * 65536 + longint'(ref_regs[r][Hi]);
          key   = addr;
        end
        if (key >= start && key <= last) allowed = attr[perm_bit(user, access)];
      end
    end
    return allowed;
  endfunction

  // A 32-bit operand needs both of its words. The MPU block is open to supervisor mode and
  // closed to user mode whatever the regions say.
  function automatic bit ref_operand_ok(bit valid, bit wide, int addr, bit user, int access);
    int even = wide ? addr - addr % 2 : addr;
    bit ok;
    if (!valid) return 1'b1;
    if (even >= int'(BlockBase) && even < int'(BlockBase) + BlockWords) return !user;
    ok = ref_allows(even, 1'b1, user, access);
    if (wide) ok = ok && ref_allows(even + 1, 1'b1, user, access);
    return ok;
  endfunction

  // ---------------------------------------------------------------------------
  // BUS
  // ---------------------------------------------------------------------------
  task automatic apply_reset();
    @(negedge clk);
    mmr_req = '0;
    rst_n   = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    ref_reset();
  endtask

  task automatic bus_write(int offset, logic [15:0] value, bit user = 1'b0);
    mmr_req.valid = 1'b1;
    mmr_req.write = 1'b1;
    mmr_req.addr  = BlockBase + 16'(offset);
    mmr_req.wdata = value;
    mmr_req.user  = user;
    @(negedge clk);
    mmr_req = '0;
    if (!user) ref_write(offset, value);
  endtask

  // Read data arrives in the request's cycle
  task automatic bus_read(int offset, output logic [15:0] value, input bit user = 1'b0);
    mmr_req.valid = 1'b1;
    mmr_req.write = 1'b0;
    mmr_req.addr  = BlockBase + 16'(offset);
    mmr_req.wdata = 16'($urandom());
    mmr_req.user  = user;
    #1;
    value = mmr_rsp.rdata;
    check(!mmr_rsp.error, $sformatf("read of offset 0x%02x answers an error", offset));
    check(mmr_rsp.rdata_hi == '0, $sformatf("16-bit read of offset 0x%02x returns a high half",
                                            offset));
    @(negedge clk);
    mmr_req = '0;
  endtask

  // A 32-bit access: the even register in bits 15:0 and the one above it in bits 31:16
  task automatic pair_write(int offset, logic [31:0] value, bit user = 1'b0);
    mmr_req.valid = 1'b1;
    mmr_req.write = 1'b1;
    mmr_req.pair = 1'b1;
    mmr_req.addr = BlockBase + 16'(offset & ~1);
    mmr_req.wdata = value[15:0];
    mmr_req.wdata_hi = value[31:16];
    mmr_req.user = user;
    @(negedge clk);
    mmr_req = '0;
    if (!user) begin
      ref_write(offset & ~1, value[15:0]);
      ref_write((offset & ~1) + 1, value[31:16]);
    end
  endtask

  task automatic pair_read(int offset, output logic [31:0] value, input bit user = 1'b0);
    mmr_req.valid = 1'b1;
    mmr_req.write = 1'b0;
    mmr_req.pair = 1'b1;
    mmr_req.addr = BlockBase + 16'(offset & ~1);
    mmr_req.wdata = 16'($urandom());
    mmr_req.wdata_hi = 16'($urandom());
    mmr_req.user = user;
    #1;
    value = {mmr_rsp.rdata_hi, mmr_rsp.rdata};
    check(!mmr_rsp.error, $sformatf("pair read of offset 0x%02x answers an error", offset));
    @(negedge clk);
    mmr_req = '0;
  endtask

  task automatic check_all_registers();
    logic [15:0] value;
    for (int offset = 0; offset < BlockWords; offset++) begin
      bus_read(offset, value);
      check(value === ref_read(offset), $sformatf(
            "offset 0x%02x reads 0x%04x, expected 0x%04x", offset, value, ref_read(offset)));
    end
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    test_name = "reset";
    check_all_registers();
    check(cfg == '0, "configuration is not zero after reset");
  endtask

  task automatic test_write_read();
    test_name = "write-read";
    for (int round = 0; round < 20; round++) begin
      for (int step = 0; step < 64; step++) begin
        bus_write($urandom_range(BlockWords - 1), 16'($urandom()));
      end
      check_all_registers();
    end
  endtask

  task automatic test_user_access();
    logic [15:0] value;
    test_name = "user";
    for (int offset = 0; offset < 4 * Regions; offset++) bus_write(offset, 16'($urandom()));
    for (int step = 0; step < 200; step++) begin
      mpu_cfg_t previous = cfg;
      int offset = $urandom_range(4 * Regions - 1);
      bus_write(offset, 16'($urandom()), 1'b1);
      check(cfg == previous, $sformatf("user write to offset 0x%02x changed the map", offset));
    end
    for (int offset = 0; offset < 4 * Regions; offset++) begin
      bus_read(offset, value, 1'b1);
      check(value == 16'h0000, $sformatf("user read of offset 0x%02x returns data", offset));
    end
    check_all_registers();
  endtask

  // Pairs mixed with 16-bit accesses, and user pairs that change nothing
  task automatic test_pairs();
    logic [31:0] value;
    logic [31:0] expected;
    test_name = "pairs";
    for (int round = 0; round < 20; round++) begin
      for (int step = 0; step < 64; step++) begin
        if ($urandom_range(1) != 0) begin
          pair_write($urandom_range(BlockWords - 1), $urandom());
        end else begin
          bus_write($urandom_range(BlockWords - 1), 16'($urandom()));
        end
      end
      for (int offset = 0; offset < BlockWords; offset += 2) begin
        pair_read(offset, value);
        expected = {ref_read(offset + 1), ref_read(offset)};
        check(value === expected, $sformatf(
              "pair at offset 0x%02x reads 0x%08x, expected 0x%08x", offset, value, expected));
      end
    end
    for (int step = 0; step < 100; step++) begin
      mpu_cfg_t previous = cfg;
      int offset = $urandom_range(4 * Regions - 1);
      pair_write(offset, $urandom(), 1'b1);
      check(cfg == previous, $sformatf("user pair write to offset 0x%02x changed the map", offset));
      pair_read(offset, value, 1'b1);
      check(value == 32'h0, $sformatf("user pair read of offset 0x%02x returns data", offset));
    end
    check_all_registers();
  endtask

  task automatic test_reset_again();
    test_name = "reset-again";
    for (int offset = 0; offset < 4 * Regions; offset++) bus_write(offset, 16'($urandom()));
    apply_reset();
    check_all_registers();
    check(cfg == '0, "configuration is not zero after the second reset");
  endtask

  // Region maps with edges near each other, empty and disabled regions
  function automatic logic [15:0] pick_word(logic [15:0] near[$]);
    int choice = $urandom_range(9);
    if (choice < 6 && near.size() != 0) return near[$urandom_range(near.size() - 1)] +
        16'($signed($urandom_range(4)) - 2);
    if (choice == 6) return 16'h0000;
    if (choice == 7) return 16'hFFFF;
    return 16'($urandom());
  endfunction

  task automatic random_map();
    logic [15:0] near[$];
    for (int r = 0; r < Regions; r++) begin
      logic [15:0] lo = pick_word(near);
      logic [15:0] hi;
      logic [15:0] ext;
      logic [15:0] attr;
      unique case ($urandom_range(3))
        0: hi = lo + 16'($urandom_range(64));
        1: hi = lo - 16'($urandom_range(8));  // empty unless the high bytes differ
        default: hi = pick_word(near);
      endcase
      near.push_back(lo);
      near.push_back(hi);
      ext = $urandom_range(3) == 0 ? 16'($urandom()) : {8'($urandom_range(2)), 8'($urandom_range(2))};
      attr = 16'($urandom());
      attr[15] = $urandom_range(4) != 0;
      bus_write(4 * r + Lo, lo);
      bus_write(4 * r + Hi, hi);
      bus_write(4 * r + Ext, ext);
      bus_write(4 * r + Attr, attr);
    end
  endtask

  // An address at a region edge or anywhere
  function automatic int pick_addr(bit data_space);
    int r = $urandom_range(Regions - 1);
    int base;
    int choice = $urandom_range(9);
    if (choice < 3) begin
      base = data_space ? ref_regs[r][Lo] : ref_regs[r][Ext] % 256 * 65536 + ref_regs[r][Lo];
    end else if (choice < 6) begin
      base = data_space ? ref_regs[r][Hi] : ref_regs[r][Ext] / 256 * 65536 + ref_regs[r][Hi];
    end else if (choice == 6) begin
      base = data_space ? int'(BlockBase) + $urandom_range(BlockWords) : 0;
    end else begin
      base = $urandom();
    end
    base = base + $urandom_range(2) - 1;
    return data_space ? base & 'hFFFF : base & 'hFF_FFFF;
  endfunction

  function automatic memop_t make_op(int addr, bit wide);
    memop_t op = '0;
    op.valid = $urandom_range(3) != 0;
    op.wide  = wide;
    op.addr  = wide ? 16'(addr & 'hFFFE) : 16'(addr);
    return op;
  endfunction

  task automatic test_checks(int maps, int probes);
    test_name = "checks";
    for (int map = 0; map < maps; map++) begin
      random_map();
      for (int probe = 0; probe < probes; probe++) begin
        bit user = $urandom_range(1);
        bit data_space = $urandom_range(1);
        int access = $urandom_range(2);
        int addr = pick_addr(data_space);
        bit expected = ref_allows(addr, data_space, user, access);
        logic [23:0] high_bits = data_space ? {8'($urandom()), 16'(addr)} : 24'(addr);
        check(mpu_allows(cfg, high_bits, data_space, user, mpu_access_e'(access)) == expected,
              $sformatf("map %0d: mpu_allows(0x%06x, data %0d, user %0d, access %0d) != %0d",
                        map, addr, data_space, user, access, expected));

        // fetch word in F2
        addr = pick_addr(1'b0);
        fetch_addr = pc_t'(addr);
        fetch_user = user;
        pkt = '0;
        pkt.valid = 1'b1;
        pkt.user = user;
        pkt.rd_b = make_op(pick_addr(1'b1), $urandom_range(1));
        pkt.rd_c = make_op(pick_addr(1'b1), $urandom_range(1));
        pkt.rd_d = make_op(pick_addr(1'b1), $urandom_range(1));
        pkt.wr_e = make_op(pick_addr(1'b1), $urandom_range(1));
        pkt.wr_f = make_op(pick_addr(1'b1), $urandom_range(1));
        #1;
        check(fetch_ok == ref_allows(addr, 1'b0, user, Exec), $sformatf(
              "map %0d: fetch at 0x%06x, user %0d", map, addr, user));
        begin
          bit exp_read = 1'b1;
          bit exp_write = 1'b1;
          memop_t reads[3] = '{pkt.rd_b, pkt.rd_c, pkt.rd_d};
          memop_t writes[2] = '{pkt.wr_e, pkt.wr_f};
          foreach (reads[i]) begin
            exp_read &= ref_operand_ok(reads[i].valid, reads[i].wide, reads[i].addr, user, Read);
          end
          foreach (writes[i]) begin
            exp_write &= ref_operand_ok(writes[i].valid, writes[i].wide, writes[i].addr, user,
                                        Write);
          end
          check(read_ok == exp_read && write_ok == exp_write && data_ok == (exp_read && exp_write),
                $sformatf("map %0d: data check read %0d write %0d, expected %0d %0d, user %0d",
                          map, read_ok, write_ok, exp_read, exp_write, user));
        end
        @(negedge clk);
      end
    end
  endtask

  // Inputs change after a falling edge, away from the register update
  task automatic probe();
    @(negedge clk);
    #1;
  endtask

  // Hand-picked cases of the rule
  task automatic test_directed();
    test_name = "directed";
    apply_reset();
    // no region: supervisor everything, user nothing
    check(ref_allows(0, 0, 0, Exec) && !ref_allows(0, 0, 1, Exec), "reference: empty map");
    check(mpu_allows(cfg, 24'h000100, 1'b0, 1'b0, MpuExec), "empty map: supervisor fetch");
    check(!mpu_allows(cfg, 24'h000100, 1'b0, 1'b1, MpuExec), "empty map: user fetch");
    check(!mpu_allows(cfg, 24'h000100, 1'b1, 1'b1, MpuRead), "empty map: user read");

    // region 0 program 0x010000..0x0100FF user execute, region 1 inside it denies
    bus_write(0, 16'h0000);
    bus_write(1, 16'h00FF);
    bus_write(2, 16'h0101);
    bus_write(3, 16'h8009);
    bus_write(4, 16'h0040);
    bus_write(5, 16'h004F);
    bus_write(6, 16'h0101);
    bus_write(7, 16'h8008);
    check(mpu_allows(cfg, 24'h010000, 1'b0, 1'b1, MpuExec), "region 0 first byte");
    check(mpu_allows(cfg, 24'h0100FF, 1'b0, 1'b1, MpuExec), "region 0 last byte");
    check(!mpu_allows(cfg, 24'h010100, 1'b0, 1'b1, MpuExec), "past region 0");
    check(!mpu_allows(cfg, 24'h00FFFF, 1'b0, 1'b1, MpuExec), "before region 0");
    check(!mpu_allows(cfg, 24'h000000, 1'b0, 1'b1, MpuExec), "low bytes alone do not match");
    check(!mpu_allows(cfg, 24'h010040, 1'b0, 1'b1, MpuExec), "region 1 outranks region 0");
    check(mpu_allows(cfg, 24'h010040, 1'b0, 1'b0, MpuExec), "region 1 supervisor execute");
    check(!mpu_allows(cfg, 24'h010000, 1'b1, 1'b1, MpuRead), "program region, data access");
    check(!mpu_allows(cfg, 24'h010000, 1'b0, 1'b0, MpuRead), "region 0 grants no SR");

    // region 2 data 0x1000..0x1001 user read, EXT ignored for data
    bus_write(8, 16'h1000);
    bus_write(9, 16'h1001);
    bus_write(10, 16'hFF00);
    bus_write(11, 16'hC004);
    check(mpu_allows(cfg, 24'h001000, 1'b1, 1'b1, MpuRead), "data region, user read");
    check(mpu_allows(cfg, 24'hAB1001, 1'b1, 1'b1, MpuRead), "data address bits 23:16 ignored");
    check(!mpu_allows(cfg, 24'h001001, 1'b1, 1'b1, MpuWrite), "data region, user write");
    check(!mpu_allows(cfg, 24'h001001, 1'b1, 1'b0, MpuWrite), "data region, supervisor write");
    check(mpu_allows(cfg, 24'h001002, 1'b1, 1'b0, MpuWrite), "outside, supervisor write");

    // disabling region 1 gives region 0's rights back
    bus_write(7, 16'h0008);
    check(mpu_allows(cfg, 24'h010040, 1'b0, 1'b1, MpuExec), "region 1 disabled");

    // a region over the whole window does not open the MPU block to user mode
    bus_write(12, 16'h8000);
    bus_write(13, 16'h83FF);
    bus_write(15, 16'hC036);
    pkt = '0;
    pkt.valid = 1'b1;
    pkt.user = 1'b1;
    pkt.rd_c = make_op(16'h8100, 1'b0);
    pkt.rd_c.valid = 1'b1;
    probe();
    check(read_ok && write_ok, "user read of the window inside a region");
    pkt.rd_c.addr = 16'h8180;
    probe();
    check(!read_ok && write_ok, "user read of MPU_LO[0]");
    pkt.rd_c = '0;
    pkt.wr_e.valid = 1'b1;
    pkt.wr_e.addr = 16'h81FF;
    probe();
    check(read_ok && !write_ok, "user write to the MPU block");
    pkt.user = 1'b0;
    probe();
    check(read_ok && write_ok, "supervisor write to the MPU block");
    bus_write(15, 16'hC006);
    probe();
    check(read_ok && write_ok, "supervisor write to the MPU block in a region without SW");
    pkt.wr_e.addr = 16'h8200;
    probe();
    check(read_ok && !write_ok, "supervisor write to the error unit in a region without SW");

    // a 32-bit operand across a region edge
    pkt = '0;
    pkt.valid = 1'b1;
    pkt.user = 1'b1;
    pkt.rd_d.valid = 1'b1;
    pkt.rd_d.wide = 1'b1;
    pkt.rd_d.addr = 16'h1000;
    probe();
    check(read_ok, "pair 0x1000 inside region 2");
    bus_write(9, 16'h1000);
    probe();
    check(!read_ok, "pair 0x1000 with its high word outside region 2");
    pkt.rd_d.wide = 1'b0;
    probe();
    check(read_ok, "single word 0x1000 inside region 2");
    @(negedge clk);
  endtask

  // An upset breaks ChangeOnSupervisorWrite_A by design, so assertions are off across the
  // clock edge that samples it
  task automatic upset_window();
    $assertoff;
    fork
      begin
        @(posedge clk);
        #1;
        $asserton;
      end
    join_none
  endtask

  // Stored bits flipped by hierarchy, as an upset would: entry 4r + field
  task automatic flip_parity_bit(int entry);
    upset_window();
    u_mpu.par_q[entry/4][entry%4] = ~u_mpu.par_q[entry/4][entry%4];
  endtask

  task automatic expect_events(string what, logic [23:0] addrs[$], int unsigned first_cycle);
    check(event_addrs.size() == addrs.size(), $sformatf(
          "%s: %0d events, %0d expected", what, event_addrs.size(), addrs.size()));
    foreach (addrs[i]) begin
      if (i < event_addrs.size()) begin
        check(event_addrs[i] == addrs[i] && event_cycles[i] == first_cycle + i, $sformatf(
              "%s: event %0d at 0x%04x cycle %0d, expected 0x%04x cycle %0d", what, i,
              event_addrs[i], event_cycles[i], addrs[i], first_cycle + i));
      end
    end
    event_addrs.delete();
    event_cycles.delete();
  endtask

  task automatic test_parity();
    int unsigned flip_cycle;
    test_name = "parity";
    apply_reset();
    // region 0 program 0x000000..0x0000FF SX UX, region 3 data 0x2000..0x20FF SR SW UR UW
    bus_write(0, 16'h0000);
    bus_write(1, 16'h00FF);
    bus_write(2, 16'h0000);
    bus_write(3, 16'h8009);
    bus_write(12, 16'h2000);
    bus_write(13, 16'h20FF);
    bus_write(15, 16'hC036);
    repeat (4) @(negedge clk);
    check(region_bad == '0 && event_addrs.size() == 0, "writes leave good parity");

    // an upset of MPU_LO[3]'s parity bit: seen next cycle, reported once two cycles after
    flip_cycle = cycle;
    flip_parity_bit(12);
    pkt = '0;
    pkt.valid = 1'b1;
    pkt.user = 1'b1;
    pkt.rd_c = make_op(16'h2010, 1'b0);
    pkt.rd_c.valid = 1'b1;
    #1;
    check(read_ok && !read_parity, "the cycle of the upset uses the entry as it stands");
    @(negedge clk);
    #1;
    check(region_bad == 8'h08, $sformatf("region_bad %02x after the upset", region_bad));
    check(!read_ok && read_parity && write_ok, "user read inside the bad region is denied for parity");
    pkt.user = 1'b0;
    #1;
    check(read_ok && !read_parity, "supervisor read passes over the bad region");
    pkt.user = 1'b1;
    pkt.rd_c = '0;
    pkt.wr_f = make_op(16'h20FE, 1'b1);
    pkt.wr_f.valid = 1'b1;
    #1;
    check(read_ok && !write_ok && write_parity, "user write inside the bad region is denied");
    pkt.user = 1'b0;
    #1;
    check(write_ok && !write_parity, "supervisor write passes over the bad region");
    pkt.wr_f.addr = 16'h3000;
    #1;
    check(write_ok && !write_parity, "write outside the bad region");
    pkt.wr_f.addr = 16'h8184;
    #1;
    check(write_ok && !write_parity, "the MPU block is never denied for parity");
    pkt.wr_f.addr = 16'h1FFE;
    #1;
    check(write_ok && !write_parity, "pair just below the bad region");
    fetch_addr = 24'h000010;
    fetch_user = 1'b1;
    #1;
    check(fetch_ok && !fetch_parity, "fetch outside the bad region");
    repeat (20) @(negedge clk);
    expect_events("one upset", '{24'h818C}, flip_cycle + 2);

    // a rewrite clears the flag in its own cycle and nothing is reported
    bus_write(12, 16'h2000);
    #1;
    check(region_bad == '0 && !write_parity, "rewrite clears the bad region");
    repeat (5) @(negedge clk);
    expect_events("rewrite", '{}, 0);

    // a data bit of MPU_ATTR[0]: the fetch word is denied with the parity error
    flip_cycle = cycle;
    upset_window();
    u_mpu.cfg_q[0].ux = ~u_mpu.cfg_q[0].ux;
    @(negedge clk);
    #1;
    check(!fetch_ok && fetch_parity, "user fetch in the bad program region");
    fetch_user = 1'b0;
    #1;
    check(fetch_ok && !fetch_parity, "supervisor fetch passes over the bad program region");
    repeat (5) @(negedge clk);
    expect_events("attribute bit", '{24'h8183}, flip_cycle + 2);

    // a second upset restores good parity, a third is reported again
    upset_window();
    u_mpu.cfg_q[0].sr = ~u_mpu.cfg_q[0].sr;
    @(negedge clk);
    #1;
    check(region_bad == '0 && fetch_ok, "a second upset restores parity");
    flip_cycle = cycle;
    upset_window();
    u_mpu.cfg_q[0].sx = ~u_mpu.cfg_q[0].sx;
    repeat (5) @(negedge clk);
    expect_events("third upset", '{24'h8183}, flip_cycle + 2);
    bus_write(3, 16'h8009);

    // upsets of several entries in one cycle: lowest address first, one per cycle
    flip_cycle = cycle;
    flip_parity_bit(22);
    flip_parity_bit(5);
    flip_parity_bit(31);
    repeat (8) @(negedge clk);
    expect_events("three entries", '{24'h8185, 24'h8196, 24'h819F}, flip_cycle + 2);
    check(region_bad == 8'hA2, $sformatf("region_bad %02x, a2 expected", region_bad));

    // an entry rewritten while it waits for its turn is not reported
    bus_write(5, 16'h0000);
    bus_write(22, 16'h0000);
    bus_write(31, 16'h0000);
    flip_cycle = cycle;
    flip_parity_bit(9);
    flip_parity_bit(10);
    @(negedge clk);
    mmr_req.valid = 1'b1;
    mmr_req.write = 1'b1;
    mmr_req.addr  = BlockBase + 16'd10;
    mmr_req.wdata = 16'h0000;
    @(negedge clk);
    mmr_req = '0;
    repeat (5) @(negedge clk);
    expect_events("rewritten while waiting", '{24'h8189}, flip_cycle + 2);

    // an upset that clears the enable bit: reported, and the region is read by no check
    bus_write(9, 16'h0000);
    bus_write(12, 16'h2000);
    flip_cycle = cycle;
    upset_window();
    u_mpu.cfg_q[3].enable = 1'b0;
    pkt = '0;
    pkt.valid = 1'b1;
    pkt.rd_b = make_op(16'h2000, 1'b0);
    pkt.rd_b.valid = 1'b1;
    repeat (3) @(negedge clk);
    #1;
    check(region_bad == 8'h08 && read_ok && !read_parity, "a disabled bad region is not read");
    repeat (3) @(negedge clk);
    expect_events("enable cleared", '{24'h818F}, flip_cycle + 2);
    pkt = '0;
    apply_reset();
    check(region_bad == '0, "reset clears the flags");
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    mmr_req = '0;
    pkt = '0;
    fetch_addr = '0;
    fetch_user = 1'b0;
    ref_reset();
    apply_reset();
    test_reset_values();
    test_write_read();
    test_user_access();
    test_pairs();
    test_reset_again();
    test_directed();
    test_checks(300, 200);
    test_parity();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_mpu failed");
    end
    $finish;
  end

  initial begin
    #(64'd100_000_000);
    $fatal(1, "tb_mpu timed out");
  end

endmodule
