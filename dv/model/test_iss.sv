module test_iss;

  import hii_pkg::*;
  import hii_iss_pkg::*;

  hii_iss iss;
  int passed = 0;
  int failed = 0;
  int case_errors;
  string case_name;

  // RUN A BYTE PROGRAM FROM ADDRESS 0 UNTIL `b self`
  task automatic run(string name, logic [7:0] bytes[]);
    case_name = name;
    case_errors = 0;
    iss = new();
    foreach (bytes[i]) iss.load_byte(i, bytes[i]);
  endtask

  task automatic place(int unsigned addr, logic [7:0] bytes[]);
    foreach (bytes[i]) iss.load_byte(addr + i, bytes[i]);
  endtask

  task automatic data(int unsigned addr, logic [15:0] words[]);
    foreach (words[i]) iss.load_word(addr + i, words[i]);
  endtask

  task automatic go(int max_steps = 500);
    hii_iss_rec rec;
    int steps;
    steps = 0;
    do begin
      rec = iss.step();
      steps++;
    end while (!rec.halt && steps < max_steps);
    if (!rec.halt) begin
      $display("FAIL %s: no halt after %0d steps, pc=%06h", case_name, steps, iss.pc);
      case_errors++;
    end
  endtask

  task automatic expect_reg(logic [5:0] idx, logic [39:0] value);
    if (iss.get_reg(idx) !== value) begin
      $display("FAIL %s: %s expected %010h seen %010h", case_name, reg_name(idx), value,
               iss.get_reg(idx));
      case_errors++;
    end
  endtask

  task automatic expect_mem(int unsigned addr, logic [15:0] value);
    if (iss.get_mem(addr) !== value) begin
      $display("FAIL %s: [%04h] expected %04h seen %04h", case_name, addr, value, iss.get_mem(addr
               ));
      case_errors++;
    end
  endtask

  task automatic expect_pc(logic [23:0] value);
    if (iss.pc !== value) begin
      $display("FAIL %s: pc expected %06h seen %06h", case_name, value, iss.pc);
      case_errors++;
    end
  endtask

  task automatic done();
    if (case_errors == 0) begin
      passed++;
      $display("PASS %s", case_name);
    end else begin
      failed++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // MPU PROGRAM BUILDER
  // ---------------------------------------------------------------------------
  localparam int unsigned MpuVectors = 'h400;
  logic [7:0] code[$];

  function automatic void emit(logic [7:0] bytes[]);
    foreach (bytes[i]) code.push_back(bytes[i]);
  endfunction

  function automatic void ld_k(logic [5:0] idx, logic [15:0] k);
    emit('{8'h30, {2'b00, idx}, k[7:0], k[15:8]});
  endfunction

  function automatic void st_k(logic [15:0] addr, logic [15:0] k);
    emit('{8'h51, 8'hB0, addr[7:0], addr[15:8], k[7:0], k[15:8]});
  endfunction

  function automatic void ld_abs(logic [5:0] idx, logic [15:0] addr);
    emit('{8'h40, {2'b00, idx}, 8'hB0, addr[7:0], addr[15:8]});
  endfunction

  function automatic void st_abs(logic [5:0] idx, logic [15:0] addr);
    emit('{8'h41, {2'b00, idx}, 8'hB0, addr[7:0], addr[15:8]});
  endfunction

  function automatic void region(int r, logic [23:0] first, logic [23:0] last, logic [15:0] attr);
    st_k(16'h8180 + 16'(4 * r), first[15:0]);
    st_k(16'h8181 + 16'(4 * r), last[15:0]);
    st_k(16'h8182 + 16'(4 * r), {last[23:16], first[23:16]});
    st_k(16'h8183 + 16'(4 * r), attr);
  endfunction

  function automatic void pad_to(int unsigned addr);
    while (code.size() < addr) code.push_back(8'h00);
  endfunction

  // ssp, vbr, and supervisor data access over the whole data space
  function automatic void mpu_start();
    code.delete();
    ld_k(RegSsp, 16'h1000);
    ld_k(RegVbr, 16'(MpuVectors));
  endfunction

  // Load the program, with a halt in every vector slot
  task automatic mpu_run(string name);
    logic [7:0] bytes[];
    bytes = new[code.size()];
    foreach (code[i]) bytes[i] = code[i];
    run(name, bytes);
    for (int slot = 1; slot < 16; slot++) place(MpuVectors + 8 * slot, '{8'h20, 8'h00, 8'h00});
  endtask

  task automatic expect_slot(int slot, logic [23:0] reta);
    expect_pc(24'(MpuVectors + 8 * slot));
    expect_reg(RegReta, 40'(reta));
  endtask

  // Attribute values: enable, data space, and SR SW SX UR UW UX
  localparam logic [15:0] AttrProg = 16'h8000;
  localparam logic [15:0] AttrData = 16'hC000;

  task automatic mpu_cases();
    // registers read back through the window, reserved ATTR bits read as zero
    mpu_start();
    region(2, 24'h12_3456, 24'h34_789A, 16'hFFFF);
    ld_abs(RegT0, 16'h8188);
    ld_abs(RegT1, 16'h8189);
    ld_abs(RegT2, 16'h818A);
    ld_abs(RegT3, 16'h818B);
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_register_readback");
    go();
    expect_reg(RegT0, 40'h3456);
    expect_reg(RegT1, 40'h789A);
    expect_reg(RegT2, 40'h3412);
    expect_reg(RegT3, 40'hC03F);
    done();

    // user mode with no region: the first user packet faults on fetch
    mpu_start();
    ld_k(RegSt1, 16'hC000);
    emit('{8'h00});
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_user_fetch_no_region");
    go();
    expect_slot(4, 24'h0C);
    expect_reg(RegSt1, 40'h4000);
    expect_mem('h0FFF, 16'hC000);
    done();

    // supervisor fetch outside every region and inside a region without SX
    mpu_start();
    region(0, 24'h000100, 24'h0001FF, AttrProg | 16'h0001);
    emit('{8'h3A, 8'h00, 8'h01, 8'h00});  // b.l 0x100
    mpu_run("mpu_supervisor_no_sx");
    go();
    expect_slot(4, 24'h100);
    done();

    // user fetch up to the last byte of a region: trap as the last packet runs,
    // a pairable instruction before the edge faults because its P byte is denied
    mpu_start();
    region(0, 24'h000000, 24'h00010B, AttrProg | 16'h0009);
    ld_k(RegSt1, 16'hC000);
    emit('{8'h3A, 8'h00, 8'h01, 8'h00});
    pad_to('h100);
    ld_k(RegT0, 16'h1111);  // 0x100..0x103
    ld_k(RegT1, 16'h2222);  // 0x104..0x107
    emit('{8'h1C, 8'h04, 8'h06});  // 0x108 mov t0, t2
    emit('{8'h04});  // 0x10B trap, last byte of the region
    mpu_run("mpu_fetch_last_byte");
    place(MpuVectors + 8 * 11, '{8'h30, 8'h07, 8'h33, 8'h33, 8'h20, 8'h00, 8'h00});
    go();
    expect_reg(RegT2, 40'h1111);
    expect_reg(RegT3, 40'h3333);
    expect_pc(24'(MpuVectors + 8 * 11 + 4));
    expect_reg(RegReta, 40'h10C);
    done();

    mpu_start();
    region(0, 24'h000000, 24'h000107, AttrProg | 16'h0009);
    ld_k(RegSt1, 16'hC000);
    emit('{8'h3A, 8'h00, 8'h01, 8'h00});
    pad_to('h100);
    ld_k(RegT0, 16'h1111);
    ld_k(RegT1, 16'h2222);  // pairable, ends on the last byte, P byte at 0x108 denied
    emit('{8'h04});
    mpu_run("mpu_fetch_p_byte");
    go();
    expect_reg(RegT0, 40'h1111);
    expect_reg(RegT1, 40'h0);
    expect_slot(4, 24'h104);
    done();

    // a pair that straddles the edge faults as a whole, the lowest byte deciding
    mpu_start();
    region(0, 24'h000000, 24'h000107, AttrProg | 16'h0009);
    ld_k(RegSt1, 16'hC000);
    emit('{8'h3A, 8'h00, 8'h01, 8'h00});
    pad_to('h100);
    ld_k(RegT0, 16'h1111);
    emit('{8'h1C, 8'h04, 8'h06});  // 0x104 mov t0, t2
    emit('{8'h9C, 8'h04, 8'h07});  // || mov t0, t3 on 0x107..0x109
    mpu_run("mpu_fetch_straddle");
    go();
    expect_reg(RegT0, 40'h1111);
    expect_reg(RegT2, 40'h0);
    expect_slot(4, 24'h104);
    done();

    // fetch words take the decision of their lowest byte: an end inside a word allows the
    // whole word, a start inside a word denies the whole word
    mpu_start();
    region(0, 24'h000000, 24'h000105, AttrProg | 16'h0009);
    ld_k(RegSt1, 16'hC000);
    emit('{8'h3A, 8'h00, 8'h01, 8'h00});
    pad_to('h100);
    ld_k(RegT0, 16'h1111);
    emit('{8'h20, 8'h00, 8'h00});  // 0x104..0x106
    mpu_run("mpu_fetch_word_end");
    go();
    expect_pc(24'h104);
    done();

    mpu_start();
    region(0, 24'h000000, 24'h00003F, AttrProg | 16'h0009);
    region(1, 24'h000102, 24'h0001FF, AttrProg | 16'h0001);
    ld_k(RegSt1, 16'hC000);
    emit('{8'h3A, 8'h02, 8'h01, 8'h00});
    pad_to('h102);
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_fetch_word_start");
    go();
    expect_slot(4, 24'h102);
    done();

    // data address outside every region ranks above the MPU, a read above a write
    mpu_start();
    region(0, 24'h000000, 24'h0003FF, AttrProg | 16'h0009);
    ld_k(RegSt1, 16'hC000);
    ld_abs(RegT0, 16'h9000);
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_rank_data_access");
    go();
    expect_slot(12, 24'h24);
    done();

    mpu_start();
    region(0, 24'h000000, 24'h0003FF, AttrProg | 16'h0009);
    emit('{8'h29, 8'h00, 8'h02});  // lda r1, #0x200
    emit('{8'h2A, 8'h00, 8'h03});  // lda r2, #0x300
    ld_k(RegSt1, 16'hC000);
    emit('{8'h11, 8'h04, 8'h02});  // st t0, *r1
    emit('{8'h90, 8'h05, 8'h04});  // || ld *r2, t1
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_rank_read_write");
    go();
    expect_slot(5, 24'h2A);
    done();

    // a user window store to ssp outside every region is a privilege fault
    mpu_start();
    region(0, 24'h000000, 24'h0003FF, AttrProg | 16'h0009);
    ld_k(RegSt1, 16'hC000);
    st_abs(RegT0, 16'h8024);
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_rank_privilege");
    go();
    expect_slot(3, 24'h24);
    done();

    // an entry whose frame push is denied to supervisor goes to slot 14
    mpu_start();
    region(0, 24'h000F00, 24'h000FFF, AttrData | 16'h0020);
    emit('{8'h04});
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_entry_frame_denied");
    go();
    expect_pc(24'(MpuVectors + 8 * 14));
    expect_reg(RegSsp, 40'h8000);
    expect_reg(RegReta, 40'h0);
    expect_reg(RegSt1, 40'h4000);
    expect_mem('h0FFF, 16'h0000);
    done();

    // no region covers the MPU block: supervisor reaches it through a denying region
    mpu_start();
    region(0, 24'h008180, 24'h0081FF, AttrData);
    ld_k(RegT0, 16'h1234);
    st_abs(RegT0, 16'h8184);
    ld_abs(RegT1, 16'h8184);
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_block_supervisor");
    go();
    expect_reg(RegT1, 40'h1234);
    expect_pc(24'h2E);
    done();

    // data reads and writes at region edges
    mpu_start();
    region(0, 24'h000000, 24'h0003FF, AttrProg | 16'h0009);
    region(1, 24'h000200, 24'h00020F, AttrData | 16'h0006);
    region(2, 24'h000210, 24'h00021F, AttrData | 16'h0004);
    ld_k(RegSt1, 16'hC000);
    ld_abs(RegT0, 16'h020F);
    st_abs(RegT0, 16'h020F);
    ld_abs(RegT1, 16'h0210);
    st_abs(RegT1, 16'h0210);  // region 2 has no UW
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_data_edges");
    data('h20F, '{16'hAAAA, 16'hBBBB});
    go();
    expect_reg(RegT0, 40'hAAAA);
    expect_reg(RegT1, 40'hBBBB);
    expect_slot(6, 24'h63);
    done();

    mpu_start();
    region(0, 24'h000000, 24'h0003FF, AttrProg | 16'h0009);
    region(1, 24'h000200, 24'h00020F, AttrData | 16'h0006);
    ld_k(RegSt1, 16'hC000);
    ld_abs(RegT1, 16'h0210);
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_read_first_denied");
    go();
    expect_reg(RegT1, 40'h0);
    expect_slot(5, 24'h3C);
    done();

    // overlapping regions: the highest-numbered decides, a disabled one does not count
    mpu_start();
    region(0, 24'h000000, 24'h0003FF, AttrProg | 16'h0009);
    region(1, 24'h000280, 24'h00028F, AttrData | 16'h0004);
    region(3, 24'h000200, 24'h0002FF, AttrData | 16'h0006);
    region(4, 24'h000290, 24'h00029F, AttrData | 16'h0004);
    region(5, 24'h000280, 24'h000280, 16'h4000);  // disabled, no user rights
    ld_k(RegSt1, 16'hC000);
    ld_k(RegT0, 16'h5555);
    st_abs(RegT0, 16'h0280);
    st_abs(RegT0, 16'h0290);
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_overlap_highest");
    go();
    expect_mem('h280, 16'h5555);
    expect_mem('h290, 16'h0000);
    expect_slot(6, 24'h8D);
    done();

    // supervisor: allowed outside every region, denied by a region without SW
    mpu_start();
    region(1, 24'h000300, 24'h0003FF, AttrData | 16'h0020);
    ld_k(RegT0, 16'h7777);
    st_abs(RegT0, 16'h02FF);
    st_abs(RegT0, 16'h0300);
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_supervisor_no_sw");
    go();
    expect_mem('h2FF, 16'h7777);
    expect_mem('h300, 16'h0000);
    expect_slot(6, 24'h29);
    done();

    // a data region does not grant fetch, a program region does not grant data
    mpu_start();
    region(0, 24'h000000, 24'h0003FF, AttrData | 16'h0007);
    ld_k(RegSt1, 16'hC000);
    emit('{8'h00});
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_space_data_no_fetch");
    go();
    expect_slot(4, 24'h24);
    done();

    mpu_start();
    region(0, 24'h000000, 24'h0003FF, AttrProg | 16'h000F);
    ld_k(RegSt1, 16'hC000);
    ld_abs(RegT0, 16'h0100);
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_space_prog_no_data");
    go();
    expect_slot(5, 24'h24);
    done();

    // data regions ignore address bits 23:16
    mpu_start();
    region(0, 24'h000000, 24'h0003FF, AttrProg | 16'h0009);
    region(1, 24'h050200, 24'h000200, AttrData | 16'h0004);
    ld_k(RegSt1, 16'hC000);
    ld_abs(RegT0, 16'h0200);
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_data_high_bits");
    data('h200, '{16'h1234});
    go();
    expect_reg(RegT0, 40'h1234);
    expect_pc(24'h41);
    done();

    // pair: the second instruction's read is denied, so no pointer moves
    mpu_start();
    region(0, 24'h000000, 24'h0003FF, AttrProg | 16'h0009);
    region(1, 24'h000200, 24'h0002FF, AttrData | 16'h0004);
    emit('{8'h29, 8'h00, 8'h02});  // lda r1, #0x200
    emit('{8'h2A, 8'h00, 8'h03});  // lda r2, #0x300
    ld_k(RegSt1, 16'hC000);
    emit('{8'h10, 8'h04, 8'h12});  // ld *r1+, t0
    emit('{8'h90, 8'h05, 8'h14});  // || ld *r2+, t1
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_pair_pointer");
    go();
    expect_reg(RegR1, 40'h200);
    expect_reg(RegR2, 40'h300);
    expect_reg(RegT0, 40'h0);
    expect_slot(5, 24'h42);
    done();

    // 32-bit operand whose odd word is denied
    mpu_start();
    region(0, 24'h000000, 24'h0003FF, AttrProg | 16'h0009);
    region(1, 24'h000200, 24'h000200, AttrData | 16'h0004);
    ld_k(RegSt1, 16'hC000);
    emit('{8'h43, 8'h00, 8'hB0, 8'h00, 8'h02});  // ldl *(#0x200), a0
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_lmem_odd_denied");
    go();
    expect_reg(RegA0, 40'h0);
    expect_slot(5, 24'h3C);
    done();

    // user access to the MPU block faults inside a region that grants it
    mpu_start();
    region(0, 24'h000000, 24'h0003FF, AttrProg | 16'h0009);
    region(1, 24'h008180, 24'h00819F, AttrData | 16'h0006);
    ld_k(RegSt1, 16'hC000);
    st_k(16'h8180, 16'h0300);
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_user_register_write");
    go();
    expect_slot(6, 24'h3C);
    done();

    mpu_start();
    region(0, 24'h000000, 24'h0003FF, AttrProg | 16'h0009);
    region(1, 24'h008180, 24'h00819F, AttrData | 16'h0006);
    ld_k(RegSt1, 16'hC000);
    ld_abs(RegT0, 16'h8180);
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_user_register_read");
    go();
    expect_slot(5, 24'h3C);
    done();

    // a conditional call that is not taken stores no frame
    mpu_start();
    region(0, 24'h000000, 24'h0003FF, AttrProg | 16'h0009);
    region(1, 24'h000E00, 24'h000EFF, AttrData | 16'h0004);
    ld_k(RegSp, 16'h0E80);
    ld_k(RegT0, 16'h0001);
    ld_k(RegSt1, 16'hC000);
    emit('{8'h35, 8'h20, 8'h10, 8'h00});  // ccall.z t0, +16: not taken
    emit('{8'h35, 8'h21, 8'h10, 8'h00});  // ccall.nz t0, +16: taken, frame denied
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_ccall_not_taken");
    go();
    expect_reg(RegSp, 40'h0E80);
    expect_slot(6, 24'h48);
    done();

    // an MPU write applies to the very next packet
    mpu_start();
    region(0, 24'h000000, 24'h0003FF, AttrProg | 16'h0009);
    st_k(16'h8183, AttrProg | 16'h0001);
    emit('{8'h00});
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("mpu_write_next_packet");
    go();
    expect_slot(4, 24'h26);
    done();
  endtask

  // RUN AN ASSEMBLED IMAGE THROUGH THE MODEL ALONE (+prog=<image> [+trace])
  task automatic run_image(string path);
    tb_image_pkg::tb_image image;
    hii_iss_rec rec;
    int steps;
    image = new();
    if (!image.read(path)) begin
      foreach (image.errors[i]) $display("%s", image.errors[i]);
      $display("0 passed, 1 failed");
      $fatal(1, "bad image");
    end
    iss = new();
    foreach (image.prog[a]) iss.load_byte(a, image.prog[a]);
    foreach (image.data[a]) iss.load_word(a, image.data[a]);
    steps = 0;
    do begin
      rec = iss.step();
      steps++;
      if ($test$plusargs("trace")) $display("%s", rec.sprint());
    end while (!rec.halt && steps < 100000);
    if (rec.halt) begin
      $display("HALT %s after %0d packets at pc %06h", path, steps, rec.pc);
      $display("1 passed, 0 failed");
    end else begin
      $display("NOHALT %s after %0d packets, pc %06h", path, steps, iss.pc);
      $display("0 passed, 1 failed");
    end
    $finish;
  endtask

  task automatic expect_fault(hii_iss_rec rec, fault_e slot);
    if (rec.fault != slot) begin
      $display("FAIL %s: fault %0d, expected slot %0d", case_name, rec.fault, slot);
      case_errors++;
    end
  endtask

  task automatic expect_release(hii_iss_rec rec, bit nmi, bit line);
    if (rec.release_nmi != nmi || rec.release_line != line) begin
      $display("FAIL %s: reti at %06h releases NMI %0b line %0b, expected %0b %0b", case_name,
               rec.pc, rec.release_nmi, rec.release_line, nmi, line);
      case_errors++;
    end
  endtask

  // ENTRY KINDS IN CFCT AND THE P BYTE OF ILLEGAL INSTRUCTIONS
  task automatic entry_kind_cases();
    hii_iss_rec rec;

    // a line entry, a trap inside its handler, both returns; then an NMI entry
    run("entry_kind_line_trap_nmi",
        '{
            8'h30,
            8'h12,
            8'h00,
            8'h10,  // ld #0x1000, ssp
            8'h30,
            8'h29,
            8'h00,
            8'h01,  // ld #0x100, vbr
            8'h00,  // 8: nop
            8'h20,
            8'h00,
            8'h00  // 9: halt
        });
    place('h100 + 8 * 19, '{8'h04, 8'h02});  // line 3: trap, reti
    place('h100 + 8 * 11, '{8'h02});  // trap: reti
    place('h100 + 8 * 1, '{8'h02});  // NMI: reti
    rec = iss.step();
    rec = iss.step();
    iss.entry_pending = 1;
    iss.entry_slot = FirstIrqSlot + 3;
    iss.entry_return = iss.pc;
    rec = iss.step();
    expect_reg(RegCfct, 40'h1000);
    rec = iss.step();
    rec = iss.step();
    expect_reg(RegCfct, 40'h0000);
    rec = iss.step();
    expect_release(rec, 0, 0);
    expect_reg(RegCfct, 40'h1000);
    rec = iss.step();
    expect_release(rec, 0, 1);
    expect_pc(24'h8);
    iss.entry_pending = 1;
    iss.entry_slot = int'(FaultNmi);
    iss.entry_return = iss.pc;
    rec = iss.step();
    expect_reg(RegCfct, 40'h0800);
    rec = iss.step();
    expect_release(rec, 1, 0);
    expect_reg(RegCfct, 40'h0000);
    done();

    // a pairable illegal instruction in the last ITCM bytes reads its P byte outside (slot 13)
    run("illegal_p_byte_fetch", '{8'h3A, 8'hFD, 8'h7F, 8'h00});
    place('h7FFD, '{8'h18, 8'h48, 8'h41});
    rec = iss.step();
    rec = iss.step();
    expect_fault(rec, FaultFetchAccess);
    done();

    // a reserved opcode in the last ITCM byte does not (slot 2)
    run("reserved_last_byte", '{8'h3A, 8'hFF, 8'h7F, 8'h00});
    place('h7FFF, '{8'h58});
    rec = iss.step();
    rec = iss.step();
    expect_fault(rec, FaultIllegal);
    done();

    // an illegal instruction pairs with a following P-set instruction, whose bytes decide first
    run("illegal_pair_fetch", '{8'h3A, 8'hFC, 8'h7F, 8'h00});
    place('h7FFC, '{8'h18, 8'h48, 8'h41, 8'h88});
    rec = iss.step();
    rec = iss.step();
    expect_fault(rec, FaultFetchAccess);
    done();
  endtask

  // CONFIGURATION PARITY
  task automatic steps(int count);
    hii_iss_rec rec;
    repeat (count) rec = iss.step();
  endtask

  task automatic cfg_parity_cases();
    hii_iss_rec rec;

    // A supervisor check passes over a region with bad parity: the load below reads outside
    // every region and goes ahead, where a user-mode load would fault with slot 10
    mpu_start();
    region(1, 24'h000200, 24'h0002FF, AttrData | 16'h0030);
    ld_abs(RegT0, 16'h0200);  // 0x20
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("cfg_mpu_data_parity");
    steps(6);
    if (!iss.config_upset(16'h8185, 3)) begin
      $display("FAIL %s: MPU_HI[1] bit 3 not taken", case_name);
      case_errors++;
    end
    go();
    expect_pc(24'h25);
    done();

    // the bad region is passed over, so the other read's denial (slot 5) decides; a rewrite
    // clears the parity
    mpu_start();
    region(0, 24'h000300, 24'h0003FF, AttrData);
    region(1, 24'h000200, 24'h0002FF, AttrData | 16'h0030);
    emit('{8'h29, 8'h00, 8'h03});  // 0x38: lda r1, #0x300
    emit('{8'h2A, 8'h00, 8'h02});  // 0x3b: lda r2, #0x200
    emit('{8'h10, 8'h04, 8'h02});  // 0x3e: ld *r1, t0
    emit('{8'h90, 8'h05, 8'h04});  // || ld *r2, t1
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("cfg_mpu_parity_over_read");
    steps(10);
    void'(iss.config_upset(16'h8187, 16));
    go();
    expect_slot(5, 24'h3E);
    done();

    mpu_start();
    region(1, 24'h000200, 24'h0002FF, AttrData | 16'h0030);
    st_k(16'h8184, 16'h0200);  // 0x20: rewrite MPU_LO[1]
    ld_abs(RegT0, 16'h0200);
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("cfg_mpu_rewrite");
    steps(6);
    void'(iss.config_upset(16'h8184, 0));
    go();
    expect_pc(24'h2B);
    done();

    // a supervisor fetch word in a program region with bad parity runs as outside every region
    mpu_start();
    region(0, 24'h000100, 24'h0001FF, AttrProg | 16'h0008);
    emit('{8'h3A, 8'h00, 8'h01, 8'h00});  // b.l 0x100
    mpu_run("cfg_mpu_fetch_parity");
    place('h100, '{8'h20, 8'h00, 8'h00});
    steps(6);
    void'(iss.config_upset(16'h8183, 3));
    go();
    expect_pc(24'h100);
    done();

    // a bit that MPU_ATTR does not hold is not stored
    mpu_start();
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("cfg_mpu_unheld_bit");
    if (iss.config_upset(16'h8183, 8) || iss.config_upset(16'h8200, 0)) begin
      $display("FAIL %s: an unheld bit or another register taken", case_name);
      case_errors++;
    end
    done();

    // XPAGE with bad parity: a window load faults without a bus access, and so does a store
    mpu_start();
    ld_abs(RegT0, 16'hC000);  // 0x08
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("cfg_xpage_load");
    steps(2);
    void'(iss.config_upset(16'h8300, 4));
    rec = iss.step();
    expect_fault(rec, FaultParity);
    if (iss.ext_loads.size() != 0) begin
      $display("FAIL %s: a load reached the bus", case_name);
      case_errors++;
    end
    done();

    mpu_start();
    st_abs(RegT0, 16'hC000);  // 0x08
    st_abs(RegT0, 16'h0100);  // 0x0d
    emit('{8'h20, 8'h00, 8'h00});
    mpu_run("cfg_xpage_store");
    steps(2);
    void'(iss.config_upset(16'h8300, 16));
    rec = iss.step();
    expect_fault(rec, FaultParity);
    done();
  endtask

  // EXTERNAL WINDOW
  task automatic xmem_cases();
    hii_iss_rec rec;

    // stores and loads across XPAGE values, and XPAGE read back
    run("xmem_page_store_load",
        '{
            8'h30,
            8'h04,
            8'h34,
            8'h12,  // ld #0x1234, t0
            8'h41,
            8'h04,
            8'hB0,
            8'h05,
            8'hC0,  // st t0, *(#0xc005)
            8'h30,
            8'h05,
            8'h03,
            8'h00,  // ld #3, t1
            8'h41,
            8'h05,
            8'hB0,
            8'h00,
            8'h83,  // st t1, *(#0x8300)
            8'h41,
            8'h04,
            8'hB0,
            8'h00,
            8'hC0,  // st t0, *(#0xc000), page 3
            8'h40,
            8'h06,
            8'hB0,
            8'h05,
            8'hC0,  // ld *(#0xc005), t2
            8'h40,
            8'h00,
            8'hB0,
            8'h00,
            8'h83,  // ld *(#0x8300), a0
            8'h30,
            8'h05,
            8'h00,
            8'h00,  // ld #0, t1
            8'h41,
            8'h05,
            8'hB0,
            8'h00,
            8'h83,  // st t1, *(#0x8300)
            8'h40,
            8'h07,
            8'hB0,
            8'h05,
            8'hC0,  // ld *(#0xc005), t3
            8'h20,
            8'h00,
            8'h00
        });
    go();
    expect_reg(RegT2, 40'h0);
    expect_reg(RegT3, 40'h1234);
    expect_reg(RegA0, 40'h3);
    if (iss.ext.peek_word(
            32'h4000_000A
        ) !== 16'h1234 || iss.ext.peek_word(
            32'h4001_8000
        ) !== 16'h1234) begin
      $display("FAIL %s: external words %04h %04h", case_name, iss.ext.peek_word(32'h4000_000A),
               iss.ext.peek_word(32'h4001_8000));
      case_errors++;
    end
    done();

    // a 32-bit operand is one access of the even pair
    run("xmem_wide_pair",
        '{
            8'h50,
            8'h00,
            8'h78,
            8'h56,
            8'h34,
            8'h12,  // ldl #0x12345678, a0
            8'h44,
            8'h00,
            8'hB0,
            8'h21,
            8'hC0,  // stl a0, *(#0xc021)
            8'h43,
            8'h01,
            8'hB0,
            8'h20,
            8'hC0,  // ldl *(#0xc020), a1
            8'h20,
            8'h00,
            8'h00
        });
    rec = iss.step();
    rec = iss.step();
    if (iss.ext_stores.size() != 1 || !iss.ext_stores[0].wide ||
        iss.ext_stores[0].addr !== 32'h4000_0040 || iss.ext_stores[0].data !== 32'h1234_5678) begin
      $display("FAIL %s: one wide store at 40000040 expected, %0d stores", case_name,
               iss.ext_stores.size());
      case_errors++;
    end
    rec = iss.step();
    if (iss.ext_loads.size() != 1 || !iss.ext_loads[0].wide) begin
      $display("FAIL %s: one wide load expected, %0d loads", case_name, iss.ext_loads.size());
      case_errors++;
    end
    go();
    expect_reg(RegA1, 40'h12345678);
    done();

    // a call frame at the top of the window is two wide stores, and ret reads it back with
    // two wide loads
    run("xmem_call_frame",
        '{
            8'h21,
            8'h06,
            8'h00,  // call 6
            8'h20,
            8'h00,
            8'h00,  // halt at 3
            8'h01  // 6: ret
        });
    rec = iss.step();
    if (iss.ext_stores.size() != 2 || !iss.ext_stores[0].wide || !iss.ext_stores[1].wide ||
        iss.ext_stores[0].addr !== 32'h4000_7FF8 || iss.ext_stores[1].addr !== 32'h4000_7FFC) begin
      $display("FAIL %s: wide stores at 40007ff8 and 40007ffc expected, %0d stores", case_name,
               iss.ext_stores.size());
      case_errors++;
    end
    rec = iss.step();
    if (iss.ext_loads.size() != 2 || !iss.ext_loads[0].wide || !iss.ext_loads[1].wide ||
        iss.ext_loads[0].addr !== 32'h4000_7FF8 || iss.ext_loads[1].addr !== 32'h4000_7FFC) begin
      $display("FAIL %s: wide loads at 40007ff8 and 40007ffc expected, %0d loads", case_name,
               iss.ext_loads.size());
      case_errors++;
    end
    go();
    expect_pc(24'd3);
    expect_reg(RegSp, 40'h0);
    done();

    // a load that answers with an error faults with slot 8 and is captured; a store error
    // counts, is captured behind it and raises NMI_STATUS bit 2
    run("xmem_load_error",
        '{
            8'h30,
            8'h04,
            8'h11,
            8'h11,  // ld #0x1111, t0
            8'h40,
            8'h04,
            8'hB0,
            8'h10,
            8'hC0,  // ld *(#0xc010), t0
            8'h20,
            8'h00,
            8'h00
        });
    iss.ext.add_error_range(32'h4000_0020, 32'h4000_0021);
    rec = iss.step();
    rec = iss.step();
    if (rec.fault != FaultLoadBus) begin
      $display("FAIL %s: fault %0d, expected slot 8", case_name, rec.fault);
      case_errors++;
    end
    iss.ext_store_error(32'h4123_4566);
    expect_reg(RegT0, 40'h1111);
    if (iss.cnt_axi !== 16'd2 || iss.fe_status !== 16'hC407 || iss.fe_addr_lo !== 16'h0010 ||
        iss.fe_addr_hi !== 16'h0000 || iss.nmi_status !== 16'h0004) begin
      $display("FAIL %s: CNT_AXI %04h FE_STATUS %04h FE_ADDR %04h %04h NMI_STATUS %04h", case_name,
               iss.cnt_axi, iss.fe_status, iss.fe_addr_hi, iss.fe_addr_lo, iss.nmi_status);
      case_errors++;
    end
    done();
  endtask

  initial begin
    string path;
    if ($value$plusargs("prog=%s", path)) run_image(path);
    else self_test();
  end

  task automatic self_test();
    // MAC CORNERS
    run("mac_round_saturate",
        '{
            8'h30,
            8'h04,
            8'hFF,
            8'h7F,  // ld #0x7fff, t0
            8'h30,
            8'h05,
            8'hFF,
            8'h7F,  // ld #0x7fff, t1
            8'h18,
            8'h00,
            8'h40,  // mpy t0, t1, a0
            8'h30,
            8'h16,
            8'h01,
            8'h40,  // ld #0x4001, st1 (FRCT)
            8'h18,
            8'h02,
            8'h40,  // mpy t0, t1, a1
            8'h18,
            8'h24,
            8'h40,  // mpyr t0, t1, a2
            8'h30,
            8'h06,
            8'h00,
            8'h80,  // ld #0x8000, t2
            8'h30,
            8'h07,
            8'h00,
            8'h80,  // ld #0x8000, t3
            8'h18,
            8'h16,
            8'hC0,  // mpy t2, t3, a3: 2^31 overflows
            8'h30,
            8'h16,
            8'h05,
            8'h40,  // ld #0x4005, st1 (FRCT SATD)
            8'h18,
            8'h50,
            8'hC0,  // mac t2, t3, a0: saturates
            8'h50,
            8'h01,
            8'h00,
            8'h80,
            8'h02,
            8'h00,  // ldl #0x28000, a1
            8'h30,
            8'h16,
            8'h03,
            8'h40,  // ld #0x4003, st1 (FRCT RDM)
            8'h08,
            8'hA5,  // rnd a1, a1: convergent
            8'h50,
            8'h02,
            8'h00,
            8'h80,
            8'h01,
            8'h00,  // ldl #0x18000, a2
            8'h08,
            8'hAA,  // rnd a2, a2
            8'h20,
            8'h00,
            8'h00  // halt
        });
    go();
    expect_reg(RegA0, 40'h00_7FFF_FFFF);
    expect_reg(RegA1, 40'h00_0002_0000);
    expect_reg(RegA2, 40'h00_0002_0000);
    expect_reg(RegA3, 40'h00_8000_0000);
    expect_reg(RegSt0, 40'h90);
    expect_reg(RegSt1, 40'h4003);
    done();

    run("mac_frct_products",
        '{
            8'h30,
            8'h04,
            8'hFF,
            8'h7F,  // ld #0x7fff, t0
            8'h30,
            8'h05,
            8'hFF,
            8'h7F,  // ld #0x7fff, t1
            8'h30,
            8'h16,
            8'h01,
            8'h40,  // FRCT
            8'h18,
            8'h02,
            8'h40,  // mpy t0, t1, a1
            8'h18,
            8'h24,
            8'h40,  // mpyr t0, t1, a2
            8'h30,
            8'h16,
            8'h03,
            8'h40,  // FRCT RDM
            8'h18,
            8'h20,
            8'h40,  // mpyr t0, t1, a0
            8'h20,
            8'h00,
            8'h00
        });
    go();
    expect_reg(RegA1, 40'h00_7FFE_0002);
    expect_reg(RegA2, 40'h00_7FFE_0000);
    expect_reg(RegA0, 40'h00_7FFE_0000);
    expect_reg(RegSt0, 40'h0);
    done();

    // CIRCULAR ADDRESSING
    run("circular_wrap",
        '{
            8'h30,
            8'h20,
            8'h04,
            8'h00,  // ld #4, bk0
            8'h30,
            8'h30,
            8'h00,
            8'h01,  // ld #0x100, bsa0
            8'h28,
            8'h03,
            8'h01,  // lda r0, #0x103
            8'h10,
            8'h06,
            8'h11,  // ld *r0+%, t2
            8'h10,
            8'h07,
            8'h21,  // ld *r0-%, t3
            8'h30,
            8'h17,
            8'h01,
            8'h00,  // ld #1, st2
            8'h30,
            8'h04,
            8'h03,
            8'h00,  // ld #3, t0
            8'h10,
            8'h00,
            8'h30,  // ld *r0+t0, a0
            8'h20,
            8'h00,
            8'h00
        });
    data('h100, '{16'h1111, 16'h2222, 16'h3333, 16'h8444});
    go();
    expect_reg(RegT2, 40'h8444);
    expect_reg(RegT3, 40'h1111);
    expect_reg(RegA0, 40'h8444);
    expect_reg(RegR0, 40'h0102);
    done();

    // BIT-REVERSED ORDER
    run("bit_reversed",
        '{
            8'h30,
            8'h04,
            8'h04,
            8'h00,  // ld #4, t0
            8'h29,
            8'h00,
            8'h02,  // lda r1, #0x200
            8'h10,
            8'h06,
            8'h72,  // ld *r1+t0b, t2
            8'h10,
            8'h07,
            8'h72,  // ... t3
            8'h10,
            8'h0A,
            8'h72,  // ... r2
            8'h10,
            8'h0B,
            8'h72,
            8'h10,
            8'h0C,
            8'h72,
            8'h10,
            8'h0D,
            8'h72,
            8'h10,
            8'h0E,
            8'h72,
            8'h10,
            8'h0F,
            8'h72,
            8'h20,
            8'h00,
            8'h00
        });
    data('h200, '{16'h00, 16'h11, 16'h22, 16'h33, 16'h44, 16'h55, 16'h66, 16'h77});
    go();
    expect_reg(RegT2, 40'h00);
    expect_reg(RegT3, 40'h44);
    expect_reg(RegR2, 40'h22);
    expect_reg(RegR3, 40'h66);
    expect_reg(RegR4, 40'h11);
    expect_reg(RegR5, 40'h55);
    expect_reg(RegR6, 40'h33);
    expect_reg(RegR7, 40'h77);
    expect_reg(RegR1, 40'h200);
    done();

    // PAIRING
    run("illegal_pair_entry",
        '{
            8'h30,
            8'h29,
            8'h00,
            8'h01,  // ld #0x100, vbr
            8'h30,
            8'h12,
            8'h00,
            8'h10,  // ld #0x1000, ssp
            8'h08,
            8'h01,
            8'h88,
            8'h0B,  // add a0, a1 || add a2, a3: both write C
            8'h20,
            8'h00,
            8'h00
        });
    place('h110, '{8'h20, 8'h00, 8'h00});
    go();
    expect_pc(24'h110);
    expect_reg(RegSsp, 40'h0FFC);
    expect_reg(RegReta, 40'h8);
    expect_reg(RegCfct, 40'h0);
    expect_reg(RegSt1, 40'h4000);
    expect_mem('h0FFF, 16'h4000);
    done();

    run("first_p_set_fallback",
        '{
            8'h80,  // nop with P set as the first instruction
            8'h20,
            8'h00,
            8'h00
        });
    place('h70, '{8'h20, 8'h00, 8'h00});
    go();
    expect_pc(24'h70);
    expect_reg(RegSsp, 40'h8000);
    expect_reg(RegReta, 40'h0);
    done();

    run("ad_unit_conflict",
        '{
            8'h30,
            8'h12,
            8'h00,
            8'h10,  // ld #0x1000, ssp
            8'h28,
            8'h00,
            8'h01,  // lda r0, #0x100
            8'h9F,
            8'h01,
            8'h20,  // || aadd r2, r1
            8'h20,
            8'h00,
            8'h00
        });
    place('h10, '{8'h20, 8'h00, 8'h00});
    go();
    expect_pc(24'h10);
    expect_reg(RegR0, 40'h0);
    expect_reg(RegReta, 40'h4);
    done();

    run("legal_pair_old_values",
        '{
            8'h29,
            8'h00,
            8'h03,  // lda r1, #0x300
            8'h29,
            8'h10,
            8'h03,  // lda r1, #0x310
            8'h10,
            8'h06,
            8'h02,  // ld *r1, t2
            8'hA9,
            8'h20,
            8'h03,  // || lda r1, #0x320
            8'h10,
            8'h07,
            8'h02,  // ld *r1, t3
            8'h20,
            8'h00,
            8'h00
        });
    data('h310, '{16'hAAAA});
    data('h320, '{16'hBBBB});
    go();
    expect_reg(RegT2, 40'hAAAA);
    expect_reg(RegT3, 40'hBBBB);
    done();

    // CALLS AND RETURNS
    run("call_ret",
        '{
            8'h30,
            8'h11,
            8'h00,
            8'h10,  // ld #0x1000, sp
            8'h21,
            8'h0A,
            8'h00,  // call 14
            8'h30,
            8'h05,
            8'h07,
            8'h00,  // ld #7, t1
            8'h20,
            8'h00,
            8'h00,  // halt at 11
            8'h30,
            8'h04,
            8'h05,
            8'h00,  // 14: ld #5, t0
            8'h01  // ret
        });
    go();
    expect_pc(24'd11);
    expect_reg(RegT0, 40'h5);
    expect_reg(RegT1, 40'h7);
    expect_reg(RegSp, 40'h1000);
    expect_reg(RegReta, 40'h0);
    expect_mem('h0FFF, 16'h4000);
    done();

    // NESTED REPEATS
    run("nested_repeats",
        '{
            8'h22,
            8'h02,
            8'h07,  // 0: rptb #2, end1 (10)
            8'h22,
            8'h01,
            8'h00,  // 3: rptb #1, end2 (6)
            8'h31,
            8'h00,
            8'h01,
            8'h00,  // 6: add #1, a0
            8'h31,
            8'h04,
            8'h10,
            8'h00,  // 10: add #0x10, a1
            8'h0F,
            8'h03,  // 14: rpt #3
            8'h31,
            8'h08,
            8'h01,
            8'h00,  // 16: add #1, a2
            8'h22,
            8'h01,
            8'h02,  // 20: rptb #1, end3 (25)
            8'h0F,
            8'h02,  // 23: rpt #2
            8'h31,
            8'h0C,
            8'h01,
            8'h00,  // 25: add #1, a3
            8'h20,
            8'h00,
            8'h00  // 29: halt
        });
    go();
    expect_pc(24'd29);
    expect_reg(RegA0, 40'h6);
    expect_reg(RegA1, 40'h30);
    expect_reg(RegA2, 40'h4);
    expect_reg(RegA3, 40'h6);
    expect_reg(RegRptc, 40'h0);
    expect_reg(RegBrc0, 40'h0);
    expect_reg(RegBrc1, 40'h0);
    expect_reg(RegRea1, 40'h6);
    done();

    // TRAP INSIDE A BLOCK REPEAT
    run("trap_in_block_repeat",
        '{
            8'h30,
            8'h12,
            8'h00,
            8'h7E,  // ld #0x7e00, ssp
            8'h30,
            8'h29,
            8'h00,
            8'h01,  // ld #0x100, vbr
            8'h22,
            8'h02,
            8'h01,  // 8: rptb #2, end (0x0c)
            8'h04,  // b: trap
            8'h31,
            8'h00,
            8'h01,
            8'h00,  // c: add #1, a0
            8'h20,
            8'h00,
            8'h00  // 10: halt
        });
    place('h158,
          '{
              8'h31,
              8'h04,
              8'h01,
              8'h00,  // add #1, a1
              8'h02  // reti
          });
    go();
    expect_pc(24'h10);
    expect_reg(RegA0, 40'h3);
    expect_reg(RegA1, 40'h3);
    expect_reg(RegBrc0, 40'h0);
    expect_reg(RegSsp, 40'h7E00);
    expect_reg(RegCfct, 40'h0);
    expect_mem('h7DFE, 16'h0000);
    expect_mem('h7DFF, 16'h4000);
    done();

    // DUAL 16-BIT SATURATION
    run("dual_saturation",
        '{
            8'h50,
            8'h02,
            8'h00,
            8'h80,
            8'hFF,
            8'h7F,  // ldl #0x7fff8000, a2
            8'h30,
            8'h16,
            8'h04,
            8'h40,  // ld #0x4004, st1 (SATD)
            8'h09,
            8'h28,  // add2 a2, a2
            8'h20,
            8'h00,
            8'h00
        });
    go();
    expect_reg(RegA2, 40'h00_7FFF_8000);
    expect_reg(RegSt0, 40'h40);
    done();

    mpu_cases();
    xmem_cases();
    entry_kind_cases();
    cfg_parity_cases();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model self-test failed");
    $finish;
  endtask

endmodule
