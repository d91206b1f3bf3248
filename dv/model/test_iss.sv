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

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model self-test failed");
    $finish;
  endtask

endmodule
