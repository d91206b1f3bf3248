package tb_random_pkg;

  import hii_pkg::*;
  import hii_iss_pkg::*;
  import tb_image_pkg::*;

  // Random program: legal packets, pairs, repeats, forward branches and calls, with
  // pointers kept inside the DTCM so that most runs end at the final `b halt`.
  class tb_random;
    localparam logic [15:0] MpuBase = 16'h8180;
    localparam int unsigned MpuFixDataOffset = 'h10;
    localparam int MpuMapEvery = 4;
    localparam int unsigned WindowEvery = 16;  // one absolute address in this many is external
    localparam int unsigned ExtCodeBase = 'h100000;
    localparam logic [15:0] IcctrlAddr = 16'h8310;

    hii_iss checker_model;  // decodes candidate packets
    logic [7:0] code[$];
    int unsigned code_base;  // main code and subroutine, 0 or ExtCodeBase
    int unsigned generated_packets;

    // PROGRAM AND DATA LAYOUT
    // An ITCM below 32 KB takes the handlers and vectors below 0x1700, which leaves 4 KB of main
    // code. Data addresses scale with the DTCM, so that a 64 KB DTCM keeps the values and the
    // random stream of every seed.
    static int unsigned dtcm_words = 32768;
    int unsigned sub_base;
    int unsigned trap_base;
    int unsigned illegal_base;
    int unsigned mpu_fix_base;
    int unsigned fault_halt;
    int unsigned vector_base;

    function new(int unsigned itcm_bytes = 32768, int unsigned dtcm_words_i = 32768);
      checker_model = new();
      dtcm_words = dtcm_words_i;
      sub_base = (itcm_bytes < 32768) ? 'h1000 : 'h3000;
      trap_base = sub_base + 'h100;
      illegal_base = sub_base + 'h200;
      mpu_fix_base = sub_base + 'h300;
      fault_halt = (itcm_bytes < 32768) ? 'h13C0 : 'h3F00;
      vector_base = (itcm_bytes < 32768) ? 'h1400 : 'h4000;
    endfunction

    // Data address at the given 32nds of the DTCM
    static function int unsigned dtcm_at(int unsigned thirty_seconds);
      return dtcm_words / 32 * thirty_seconds;
    endfunction

    static function int rand_range(int lo, int hi);
      return lo + int'($urandom_range(0, hi - lo));
    endfunction

    static function logic [7:0] pick(logic [7:0] values[]);
      return values[$urandom_range(0, values.size()-1)];
    endfunction

    // DESTINATIONS THAT KEEP ADDRESSES AND OFFSETS BOUNDED
    static function logic [7:0] safe_dst();
      return pick('{8'h00, 8'h01, 8'h02, 8'h03, 8'h06, 8'h07, 8'h13, 8'h14, 8'h15});
    endfunction

    static function logic [7:0] any_src();
      logic [5:0] idx;
      do idx = 6'($urandom_range(0, 63)); while (!reg_exists(idx));
      return {2'b00, idx};
    endfunction

    static function logic [7:0] acc();
      return 8'($urandom_range(0, 3));
    endfunction

    // Short Smem byte. t0 stays in 0..8, so bit-reversed steps (mode 7) stay near the pointer.
    static function logic [7:0] smem_short();
      return {4'($urandom_range(0, 7)), 3'($urandom_range(0, 7)), 1'($urandom_range(0, 1))};
    endfunction

    // Long Smem byte and its k16
    static function void smem_long(output logic [7:0] s, output logic [15:0] k);
      int mode;
      mode = rand_range(8, 12);
      if (mode <= 10) begin
        s = {4'(mode), 3'($urandom_range(0, 7)), 1'($urandom_range(0, 1))};
        k = 16'(rand_range(-32, 32));
      end else if (mode == 11) begin
        s = 8'hB0;
        if ($urandom_range(0, 9) == 0) k = 16'(rand_range('h8000, 'h8055)) & 16'hFFFF;
        else k = 16'(rand_range(dtcm_at(4), dtcm_at(28) - 1));
        // Some DTCM words move to the external window, chosen by the address already drawn so
        // that the random stream, and every other program of a seed, stays as it was
        if (WindowEvery != 0 && 32'(k) < dtcm_at(28) && 32'(k) % WindowEvery == 5)
          k = 16'hC000 | (k & 16'h00FF);
      end else begin
        s = 8'hC0;
        k = 16'(rand_range(-64, 64));
      end
    endfunction

    // AU number of an address register, c or sp
    static function logic [3:0] au_pointer();
      int n;
      n = $urandom_range(0, 9);
      return 4'((n < 8) ? n : n + 4);
    endfunction

    static function logic [7:0] xmem();
      return {3'($urandom_range(0, 6)), 3'($urandom_range(0, 7)), 1'($urandom_range(0, 1)), 1'b0};
    endfunction

    // One candidate instruction without flow, P clear
    function void candidate(output logic [7:0] b[$]);
      logic [7:0] s;
      logic [15:0] k;
      int choice;
      b.delete();
      choice = $urandom_range(0, 33);
      case (choice)
        0: b = '{8'h08, 8'($urandom())};
        1: b = '{8'h09, {2'($urandom()), 2'($urandom()), 2'($urandom()), 2'b00}};
        2: b = '{8'h0A, {2'($urandom()), 2'($urandom()), 2'($urandom()), 1'($urandom()), 1'b0}};
        3: b = '{8'h0B, {2'($urandom_range(0, 2)), 6'($urandom())}};
        4: b = '{8'h0C, {5'($urandom()), 1'b1, 1'($urandom()), 1'b0}};  // exp/norm into t2, t3
        5: b = '{8'h10, {1'b0, 1'b0, 6'(safe_dst())}, smem_short()};
        6: b = '{8'h10, {1'b1, 1'b0, 6'(acc())}, smem_short()};
        7: b = '{8'h11, {2'b00, 6'(any_src())}, smem_short()};
        8: b = '{8'h12, {2'($urandom()), 1'($urandom()), 5'($urandom())}, smem_short()};
        9: b = '{8'h13, {2'b00, 6'(safe_dst())}, smem_short()};
        10: b = '{8'h14, {2'b00, 6'(any_src())}, smem_short()};
        11: b = '{8'h15, {4'($urandom()), 2'($urandom()), 1'($urandom()), 1'b0}, smem_short()};
        12: b = '{8'h16, {2'($urandom()), 2'($urandom()), 4'h0}, smem_short()};
        13:
        b = '{
            8'h17,
            {2'($urandom_range(0, 2)), 1'($urandom()), 4'($urandom()), 1'b0},
            smem_short()
        };
        14:
        b = '{
            8'h18,
            {2'($urandom_range(0, 2)), 1'($urandom()), 4'($urandom()), 1'b0},
            {2'($urandom()), 6'h00}
        };
        15: b = '{8'h19, {2'($urandom_range(0, 2)), 6'($urandom())}, xmem()};
        16: b = '{8'h1A, {3'($urandom()), 1'b0, 4'($urandom())}, smem_short()};
        17:
        b = '{8'h1B, {2'($urandom_range(0, 2)), 4'($urandom()), 2'b00}, {6'($urandom()), 2'b00}};
        18: b = '{8'h1C, {2'b00, 6'(any_src())}, {2'b00, 6'(safe_dst())}};
        19: b = '{8'h1D, xmem(), xmem()};
        20:
        b = '{
            8'h1E,
            {4'($urandom_range(0, 8)), 4'($urandom_range(10, 11))},
            {4'($urandom_range(0, 13)), 4'h0}
        };
        21: begin
          // address-stage add of a small offset to a pointer
          b = '{8'h1F, {4'($urandom_range(0, 1)), au_pointer()}, {4'($urandom_range(8, 9)), 4'h0}};
        end
        22:
        b = '{8'h23, {2'($urandom()), 1'($urandom()), 5'h00}, {6'($urandom_range(0, 39)), 2'b00}};
        23: begin
          k = 16'(rand_range(dtcm_at(4), dtcm_at(24)));
          b = '{8'(8'h28 + $urandom_range(0, 7)), k[7:0], k[15:8]};
        end
        24: begin
          k = 16'($urandom());
          b = '{8'h30, {2'b00, 6'(safe_dst())}, k[7:0], k[15:8]};
        end
        25: begin
          k = 16'($urandom());
          b = '{8'h31, {4'($urandom()), 2'($urandom()), 1'($urandom()), 1'b0}, k[7:0], k[15:8]};
        end
        26: begin
          // X-stage AU op: any function on t2/t3, a small step on a pointer
          k = 16'($urandom());
          if ($urandom_range(0, 1) == 0) begin
            b = '{8'h32, {4'($urandom_range(0, 8)), 4'($urandom_range(10, 11))}, k[7:0], k[15:8]};
          end else begin
            k = 16'(rand_range(-16, 16));
            b = '{8'h32, {4'($urandom_range(0, 1)), au_pointer()}, k[7:0], k[15:8]};
          end
        end
        27: begin
          k = 16'(rand_range(-16, 16));
          b = '{8'h33, {4'($urandom_range(0, 1)), au_pointer()}, k[7:0], k[15:8]};
        end
        28:
        b = '{
            8'(8'h36 + $urandom_range(0, 2)),
            {1'($urandom()), 4'($urandom()), 3'($urandom())},
            xmem(),
            xmem()
        };
        29: begin
          k = 16'($urandom());
          b = '{8'h3C, smem_short(), k[7:0], k[15:8]};
        end
        30: begin
          // long forms 0x40..0x48
          logic [6:0] op;
          logic [7:0] first;
          op = 7'(8'h40 + $urandom_range(0, 8));
          smem_long(s, k);
          case (op)
            7'h40: first = {2'b00, 6'(safe_dst())};
            7'h41, 7'h44: first = {2'b00, 6'(any_src())};
            7'h42: first = {2'($urandom()), 1'($urandom()), 5'($urandom())};
            7'h43: first = {2'b00, 6'(safe_dst())};
            7'h45: first = {4'($urandom()), 2'($urandom()), 1'($urandom()), 1'b0};
            7'h46: first = {2'($urandom()), 2'($urandom()), 4'h0};
            7'h47: first = {2'($urandom_range(0, 2)), 1'($urandom()), 4'($urandom()), 1'b0};
            default: first = {3'($urandom()), 1'b0, 4'($urandom())};
          endcase
          // stores into the register window only reach DU registers, so pointers stay put
          if ((op == 7'h41 || op == 7'h44 || op == 7'h42 || op == 7'h48) && s == 8'hB0 &&
              k >= 16'h8000 && k < 16'hC000)
            k = 16'h8000 + 16'(2 * pick(
                '{8'h00, 8'h01, 8'h02, 8'h03, 8'h06, 8'h07, 8'h13, 8'h14}
            )) + 16'($urandom_range(
                0, 1
            ));
          b = '{8'(op), first, s, k[7:0], k[15:8]};
        end
        31: begin
          k = 16'($urandom());
          b = '{8'h50, {2'b00, 6'(safe_dst())}, 8'($urandom()), 8'($urandom()), k[7:0], k[15:8]};
        end
        32: begin
          logic [15:0] v;
          smem_long(s, k);
          if (s == 8'hB0 && k >= 16'h8000 && k < 16'hC000) k = 16'(dtcm_at(8));
          v = 16'($urandom());
          b = '{8'h51, s, k[7:0], k[15:8], v[7:0], v[15:8]};
        end
        default: begin
          // push or pop
          if ($urandom_range(0, 1) == 0) b = '{8'h0D, {2'b00, 6'(any_src())}};
          else b = '{8'h0E, {2'b00, 6'(safe_dst())}};
        end
      endcase
    endfunction

    // Decode bytes with the model: legal, not flow, supervisor-safe
    function bit usable(logic [7:0] bytes[$], output info_t info);
      foreach (bytes[i]) checker_model.prog[i] = bytes[i];
      for (int i = bytes.size(); i < 8; i++) checker_model.prog[i] = 8'h00;
      info = checker_model.decode(24'h0);
      return info.legal && !info.flow && !info.priv;
    endfunction

    // One packet: an instruction, paired with a second one when legal
    function void packet();
      logic [7:0] first[$], second[$], both[$];
      info_t info_first, info_second;
      do candidate(first); while (!usable(first, info_first));
      if (info_first.pairable && $urandom_range(0, 99) < 40) begin
        for (int attempt = 0; attempt < 8; attempt++) begin
          candidate(second);
          second[0][7] = 1'b1;
          if (!usable(second, info_second)) continue;
          if (!info_second.pairable) continue;
          both = {first, second};
          foreach (both[i]) checker_model.prog[i] = both[i];
          if (checker_model.pair_ok(
                  checker_model.decode(24'h0), checker_model.decode(24'(first.size()))
              )) begin
            first = both;
            break;
          end
        end
      end
      code = {code, first};
      generated_packets++;
    endfunction

    function void emit(logic [7:0] bytes[]);
      foreach (bytes[i]) code.push_back(bytes[i]);
    endfunction

    function void ld_k(logic [5:0] idx, logic [15:0] k);
      emit('{8'h30, {2'b00, idx}, k[7:0], k[15:8]});
    endfunction

    // Relative branch from the current address to target
    function void branch_to(logic [7:0] opcode, int unsigned target);
      logic [15:0] k;
      k = 16'(target - code.size());
      emit('{opcode, k[7:0], k[15:8]});
    endfunction

    // MPU REGION MAPS
    // Without a map, region 0 grants all execution and region 1 all data access. A map fills
    // regions 0 to 5 at random over the code below the handlers and the data below the entry
    // frames, so that handler code and frame pushes are never denied. An MPU fault enables the
    // catch-all region of its space, 6 (program) or 7 (data), which reruns the packet, and a
    // trap handler disables both again and rewrites one region.
    bit mpu_map;

    function void st_k(logic [15:0] addr, logic [15:0] k);
      emit('{8'h51, 8'hB0, addr[7:0], addr[15:8], k[7:0], k[15:8]});
    endfunction

    function void mpu_region(int r, logic [23:0] first, logic [23:0] last, logic [15:0] attr);
      st_k(MpuBase + 16'(4 * r), first[15:0]);
      st_k(MpuBase + 16'(4 * r + 1), last[15:0]);
      st_k(MpuBase + 16'(4 * r + 2), {last[23:16], first[23:16]});
      st_k(MpuBase + 16'(4 * r + 3), attr);
    endfunction

    // Region edges near code and data that the program uses
    function void random_region(int r);
      logic [23:0] first, last;
      logic [15:0] attr;
      attr = 16'($urandom_range(0, 63));
      if ($urandom_range(0, 99) < 85) attr[15] = 1'b1;
      if ($urandom_range(0, 1) == 0) begin
        // mostly the main code past the prologue, sometimes the subroutine. Queued code may
        // keep the old check until the prologue's isync, so no region covers the prologue.
        if ($urandom_range(0, 3) == 0) first = 24'(rand_range(sub_base - 'h200, sub_base + 'hF0));
        else first = 24'(rand_range('h100, 'h900));
        last = first + 24'(rand_range(0, ($urandom_range(0, 3) == 0) ? 'h1000 : 'h100));
        if (last > 24'(sub_base + 'hFF)) last = 24'(sub_base + 'hFF);
        first += 24'(code_base);
        last += 24'(code_base);
      end else begin
        attr[14] = 1'b1;
        first = 24'(rand_range(dtcm_at(3), dtcm_at(28)));
        last = first + 24'(rand_range(0, ($urandom_range(0, 3) == 0) ? 'h2000 : 'h40));
        if (last > 24'(dtcm_words - 'h301)) last = 24'(dtcm_words - 'h301);
        first[23:16] = 8'($urandom());  // ignored for data
      end
      mpu_region(r, first, last, attr);
    endfunction

    function void mpu_prologue();
      if (mpu_map) begin
        // catch-all bounds first, so that a fault while the map is written is served
        mpu_region(6, 24'h000000, 24'hFFFFFF, 16'h0009);
        mpu_region(7, 24'h000000, 24'h00FFFF, 16'h4036);
        for (int r = 0; r < 6; r++) random_region(r);
      end else begin
        mpu_region(0, 24'h000000, 24'hFFFFFF, 16'h8009);
        mpu_region(1, 24'h000000, 24'h00FFFF, 16'hC036);
      end
      emit('{8'h05});  // isync: queued code keeps the old check until then
    endfunction

    function void prologue();
      logic [15:0] ptr;
      int bk;
      ld_k(RegSsp, 16'(dtcm_words - 'h200));
      ld_k(RegVbr, 16'(vector_base));
      mpu_prologue();
      ld_k(RegSp, 16'(dtcm_at(28)));
      for (int n = 0; n < 9; n++) begin
        ptr = 16'(rand_range(dtcm_at(4), dtcm_at(24)));
        bk  = rand_range(0, 48);
        if (n < 8) emit('{8'(8'h28 + n), ptr[7:0], ptr[15:8]});
        else ld_k(RegC, ptr);
        ld_k(6'((n < 8) ? (int'(RegBk0) + n) : int'(RegBkc)), 16'(bk));
        ld_k(6'((n < 8) ? (int'(RegBsa0) + n) : int'(RegBsac)), ptr - 16'(rand_range(0, bk)));
      end
      ld_k(RegSt2, 16'($urandom_range(0, 'h1FF)));
      ld_k(RegT0, 16'(rand_range(0, 8)));
      ld_k(RegT1, 16'(rand_range(-8, 8)));
      ld_k(RegT2, 16'($urandom()));
      ld_k(RegT3, 16'($urandom()));
      for (int n = 0; n < 4; n++)
      emit('{8'h50, 8'(n), 8'($urandom()), 8'($urandom()), 8'($urandom()), 8'($urandom())});
      ld_k(RegSt1, 16'h4000 | 16'($urandom_range(0, 63)));
    endfunction

    // Forward branch over one to three packets
    function void skip_construct();
      int unsigned at, skip_from;
      bit long_branch;
      logic [7:0] cond;
      logic [15:0] k;
      at = code.size();
      long_branch = 0;
      if ($urandom_range(0, 7) == 0) begin
        emit('{8'h3A, 8'h00, 8'h00, 8'h00});
        long_branch = 1;
      end else if ($urandom_range(0, 3) == 0) begin
        emit('{8'h20, 8'h00, 8'h00});
      end else begin
        do cond = 8'($urandom()); while (!hii_iss::cond_legal(cond) || cond[7:3] > 5'd16);
        emit('{8'h34, cond, 8'h00, 8'h00});
      end
      skip_from = code.size();
      for (int n = 0; n < rand_range(1, 3); n++) packet();
      if (long_branch) begin
        code[skip_from-3] = 8'(code_base + code.size());
        code[skip_from-2] = 8'((code_base + code.size()) >> 8);
        code[skip_from-1] = 8'((code_base + code.size()) >> 16);
      end else begin
        k = 16'(code.size() - at);
        code[skip_from-2] = k[7:0];
        code[skip_from-1] = k[15:8];
      end
    endfunction

    // call, call.l or ccall of the subroutine
    function void call_construct();
      logic [ 7:0] cond;
      logic [15:0] k;
      case ($urandom_range(
          0, 2
      ))
        0: branch_to(8'h21, sub_base);
        1:
        emit('{8'h3B, 8'(code_base + sub_base), 8'((code_base + sub_base) >> 8),
             8'((code_base + sub_base) >> 16)});
        default: begin
          do cond = 8'($urandom()); while (!hii_iss::cond_legal(cond) || cond[7:3] > 5'd16);
          k = 16'(sub_base - code.size());
          emit('{8'h35, cond, k[7:0], k[15:8]});
        end
      endcase
    endfunction

    // Block repeat whose body is a block of its own, ended by a plain packet
    function void rptb_construct(int depth);
      int unsigned body_start, last;
      bit long_form;
      long_form = $urandom_range(0, 3) == 0;
      if (long_form) emit('{8'h49, 8'($urandom_range(0, 3)), 8'h00, 8'h00, 8'h00});
      else emit('{8'h22, 8'($urandom_range(0, 3)), 8'h00});
      body_start = code.size();
      block(depth + 1, rand_range(0, 3));
      if ($urandom_range(0, 3) == 0) emit('{8'h0F, 8'($urandom_range(0, 2))});
      last = code.size();
      packet();
      if (long_form) begin
        code[body_start-2] = 8'(last - body_start);
        code[body_start-1] = 8'((last - body_start) >> 8);
      end else begin
        code[body_start-1] = 8'(last - body_start);
      end
    endfunction

    // REGISTER WRITTEN TWICE IN ONE PACKET
    // Every SameRegisterEvery-th packet of the supervisor main code is followed by a packet
    // that writes one register twice (a move beside a window store, two window stores, or a
    // load into the pointer that it steps) and by a packet that reads that register at once.
    // The construct draws no random number, so every other draw of a seed stays as it was.
    localparam int unsigned SameRegisterEvery = 25;
    localparam logic [5:0] SameRegisterTargets[8] = '{
        6'h00,
        6'h01,
        6'h02,
        6'h03,
        6'h06,
        6'h07,
        6'h13,
        6'h14
    };
    localparam logic [7:0] WindowPointer = 8'h0E;  // Smem *r7
    int unsigned same_register_count;

    function void same_register_construct();
      logic [5:0] target;
      logic [2:0] pointer;
      logic [15:0] window;
      logic [15:0] restore;
      int unsigned n;
      int unsigned k;
      n = same_register_count++;
      k = n / 4 * 2 + n % 2;  // counts the window constructs
      target = SameRegisterTargets[k%8];
      window = MmrCoreBase + 16'(2 * target) + 16'(target < 6'h04 && (k / 8) % 2 == 1);
      restore = 16'(dtcm_at(8) + n % 64);
      pointer = 3'(n % 7);
      case (n % 4)
        0: begin
          emit('{8'h2F, window[7:0], window[15:8]});  // lda r7, #window
          emit('{8'h1C, 8'h13, {2'b00, target}, 8'h91, 8'h06, WindowPointer});
          emit('{8'h11, {2'b00, target}, WindowPointer});
          emit('{8'h2F, restore[7:0], restore[15:8]});
        end
        1: begin
          emit('{8'h2F, window[7:0], window[15:8]});
          emit('{8'h11, 8'h13, WindowPointer, 8'h91, 8'h06, WindowPointer});
          emit('{8'h11, {2'b00, target}, WindowPointer});
          emit('{8'h2F, restore[7:0], restore[15:8]});
        end
        2: begin
          // ld *rN+, rN or ld *rN-, rN, then a load through rN
          emit('{8'h10, {5'b00001, pointer}, {4'((n / 4) % 2 + 1), pointer, 1'b0}});
          emit('{8'h10, 8'h07, {4'h0, pointer, 1'b0}});
        end
        default: begin
          // ldl *rN+, rN or ldl *rN-, rN
          emit('{8'h13, {5'b00001, pointer}, {4'((n / 4) % 2 + 1), pointer, 1'b0}});
          emit('{8'h10, 8'h07, {4'h0, pointer, 1'b0}});
        end
      endcase
    endfunction

    // A sequence of constructs; nested block repeats use level 1
    function void block(int depth, int count);
      int kind;
      for (int n = 0; n < count; n++) begin
        kind = $urandom_range(0, 99);
        if (kind < 70) begin
          packet();
          if (depth == 0 && !user_tail && generated_packets % SameRegisterEvery == 0)
            same_register_construct();
        end else if (kind < 75) begin
          emit('{8'h0F, 8'($urandom_range(0, 4))});
          packet();
        end else if (kind < 81) begin
          skip_construct();
        end else if (kind < 85) begin
          call_construct();
        end else if (kind < 87) begin
          emit('{8'h04});  // trap
        end else if (kind < 89) begin
          emit('{8'h24, 8'h00, 8'h00});  // reserved opcode: illegal, skipped by the handler
        end else if (kind < 96 && depth < 2) begin
          rptb_construct(depth);
        end else if (depth == 0 && !user_tail && kind < 98) begin
          emit('{8'(pick('{8'h05, 8'h06, 8'h07}))});  // isync, ei, di
        end else if (depth == 0) begin
          ld_k(RegSt1, 16'h4000 | 16'($urandom_range(0, 63)));
        end else begin
          packet();
        end
      end
    endfunction

    function void handler_code(int unsigned base, logic [7:0] bytes[$]);
      foreach (bytes[i]) image_prog[base+i] = bytes[i];
    endfunction

    logic [7:0] image_prog[int unsigned];
    bit user_tail;
    bit user_allowed;

    // Program of about `count` packets into image
    function void make(int count, tb_image image);
      logic [7:0] part[$];
      int map_every;
      int map_seed;
      code.delete();
      image_prog.delete();
      generated_packets = 0;

      // +mpu_map=N gives a region map to every seed that N divides
      if (!$value$plusargs("mpu_map=%d", map_every)) map_every = MpuMapEvery;
      if (!$value$plusargs("seed=%d", map_seed)) map_seed = 1;
      mpu_map   = map_every > 0 && map_seed % map_every == 0;

      // +random_ext moves the main code and the subroutine to external program memory, and
      // handlers stay in the ITCM
      code_base = $test$plusargs("random_ext") ? ExtCodeBase : 0;

      // subroutine
      for (int n = 0; n < 3; n++) packet();
      emit('{8'h01});
      handler_code(code_base + sub_base, code);

      // trap handler: a few packets, then reti
      code.delete();
      for (int n = 0; n < 2; n++) packet();
      if (mpu_map) begin
        int r;
        r = $urandom_range(0, 5);
        st_k(MpuBase + 16'd27, 16'h0000);
        st_k(MpuBase + 16'd31, 16'h0000);
        // disabled while rewritten, so that no mix of old and new fields covers this handler
        st_k(MpuBase + 16'(4 * r + 3), 16'h0000);
        random_region(r);
        emit('{8'h05});
      end
      emit('{8'h02});
      handler_code(trap_base, code);

      // MPU fault handlers: enable the catch-all region of the space and run the packet again
      code.delete();
      st_k(MpuBase + 16'd27, 16'h8009);
      emit('{8'h05, 8'h02});
      handler_code(mpu_fix_base, code);
      code.delete();
      st_k(MpuBase + 16'd31, 16'hC036);
      emit('{8'h02});
      handler_code(mpu_fix_base + MpuFixDataOffset, code);

      // illegal-instruction handler: return past the three-byte reserved opcode. A 16-bit t2
      // cannot hold an external return address, so external code uses a3 for it.
      code.delete();
      if (code_base == 0) begin
        emit('{8'h1C, 8'h18, 8'h06});  // mov reta, t2
        emit('{8'h32, 8'h0A, 8'h03, 8'h00});  // add #3, t2
        emit('{8'h1C, 8'h06, 8'h18});  // mov t2, reta
      end else begin
        emit('{8'h1C, 8'h18, 8'h03});  // mov reta, a3
        emit('{8'h31, 8'h0C, 8'h03, 8'h00});  // add #3, a3
        emit('{8'h1C, 8'h03, 8'h18});  // mov a3, reta
      end
      emit('{8'h02});  // reti
      handler_code(illegal_base, code);

      code.delete();
      generated_packets   = 0;
      same_register_count = 0;
      prologue();
      user_tail = 0;
      user_allowed = 1'($urandom_range(0, 1)) || mpu_map;
      while (generated_packets < count) begin
        // the last part of some programs runs in user mode
        if (!user_tail && generated_packets > (count * 7) / 10 && user_allowed) begin
          ld_k(RegSt1, 16'hC000 | 16'($urandom_range(0, 63)));
          user_tail = 1;
        end
        block(0, 1);
        if (mpu_map && user_tail && $urandom_range(0, 7) == 0) emit('{8'h04});
      end
      emit('{8'h20, 8'h00, 8'h00});  // halt
      if (code.size() >= sub_base) $fatal(1, "random program does not fit below %0h", sub_base);
      foreach (code[i]) image_prog[code_base+i] = code[i];

      // external code: the ITCM at 0 sets ICCTRL (enabled, enabled and locked, or disabled) and
      // jumps there
      if (code_base != 0) begin
        logic [15:0] icctrl;
        icctrl = 16'(pick('{8'h02, 8'h02, 8'h02, 8'h03, 8'h03, 8'h00}));
        code.delete();
        st_k(IcctrlAddr, icctrl);
        emit('{8'h3A, 8'(code_base), 8'(code_base >> 8), 8'(code_base >> 16)});
        foreach (code[i]) image_prog[i] = code[i];
      end

      // vectors: trap and illegal go to their handlers, every other slot halts
      image_prog[fault_halt]   = 8'h20;
      image_prog[fault_halt+1] = 8'h00;
      image_prog[fault_halt+2] = 8'h00;
      for (int slot = 1; slot < 16; slot++) begin
        int unsigned target;
        logic [15:0] k;
        if (slot == 11) target = trap_base;
        else if (slot == 2) target = illegal_base;
        else if (slot == 4) target = mpu_fix_base;
        else if (slot == 5 || slot == 6) target = mpu_fix_base + MpuFixDataOffset;
        else target = fault_halt;
        k = 16'(target - (vector_base + 8 * slot));
        image_prog[vector_base+8*slot] = 8'h20;
        image_prog[vector_base+8*slot+1] = k[7:0];
        image_prog[vector_base+8*slot+2] = k[15:8];
      end

      image.prog.delete();
      foreach (image_prog[a]) image.prog[a] = image_prog[a];
      image.data.delete();
      for (int unsigned a = dtcm_at(3); a < dtcm_at(28); a++) image.data[a] = 16'($urandom());
    endfunction
  endclass

endpackage
