// TCM words of the gate-level netlist, reached through the PDK's SRAM macro models.
module tb_gate_tcm;

  import hii_pkg::*;

  localparam int unsigned DtcmWidth = 16 + DmemCheckWidth;
  localparam int unsigned ItcmWidth = 32 + ImemCheckWidth;
  localparam int unsigned BankRows = 1024;  // one 1024x64 macro a DTCM bank
  localparam int unsigned ItcmWords = 8192;
  localparam int unsigned HalfWords = 4096;  // each 4096x8 macro of the ITCM check bits

  typedef logic [63:0] row_t;
  typedef logic [DtcmWidth-1:0] dtcm_code_t;
  typedef logic [ItcmWidth-1:0] itcm_code_t;

  // ---------------------------------------------------------------------------
  // DTCM MACRO ROWS
  // ---------------------------------------------------------------------------
  // Instance names are those of the flat netlist, one for each bank
  function automatic row_t bank_row(int unsigned bank, int unsigned row);
    case (bank)
      0: return tb_top.u_dut.\u_dmem.gen_bank[0].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row];
      1: return tb_top.u_dut.\u_dmem.gen_bank[1].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row];
      2: return tb_top.u_dut.\u_dmem.gen_bank[2].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row];
      3: return tb_top.u_dut.\u_dmem.gen_bank[3].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row];
      4: return tb_top.u_dut.\u_dmem.gen_bank[4].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row];
      5: return tb_top.u_dut.\u_dmem.gen_bank[5].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row];
      6: return tb_top.u_dut.\u_dmem.gen_bank[6].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row];
      7: return tb_top.u_dut.\u_dmem.gen_bank[7].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row];
      8: return tb_top.u_dut.\u_dmem.gen_bank[8].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row];
      9: return tb_top.u_dut.\u_dmem.gen_bank[9].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row];
      10: return tb_top.u_dut.\u_dmem.gen_bank[10].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row];
      11: return tb_top.u_dut.\u_dmem.gen_bank[11].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row];
      12: return tb_top.u_dut.\u_dmem.gen_bank[12].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row];
      13: return tb_top.u_dut.\u_dmem.gen_bank[13].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row];
      14: return tb_top.u_dut.\u_dmem.gen_bank[14].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row];
      15: return tb_top.u_dut.\u_dmem.gen_bank[15].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row];
      default: $fatal(1, "no DTCM bank %0d", bank);
    endcase
    return 'x;
  endfunction

  task automatic set_bank_row(int unsigned bank, int unsigned row, row_t value);
    case (bank)
      0: tb_top.u_dut.\u_dmem.gen_bank[0].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row] = value;
      1: tb_top.u_dut.\u_dmem.gen_bank[1].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row] = value;
      2: tb_top.u_dut.\u_dmem.gen_bank[2].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row] = value;
      3: tb_top.u_dut.\u_dmem.gen_bank[3].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row] = value;
      4: tb_top.u_dut.\u_dmem.gen_bank[4].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row] = value;
      5: tb_top.u_dut.\u_dmem.gen_bank[5].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row] = value;
      6: tb_top.u_dut.\u_dmem.gen_bank[6].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row] = value;
      7: tb_top.u_dut.\u_dmem.gen_bank[7].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row] = value;
      8: tb_top.u_dut.\u_dmem.gen_bank[8].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row] = value;
      9: tb_top.u_dut.\u_dmem.gen_bank[9].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row] = value;
      10: tb_top.u_dut.\u_dmem.gen_bank[10].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row] = value;
      11: tb_top.u_dut.\u_dmem.gen_bank[11].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row] = value;
      12: tb_top.u_dut.\u_dmem.gen_bank[12].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row] = value;
      13: tb_top.u_dut.\u_dmem.gen_bank[13].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row] = value;
      14: tb_top.u_dut.\u_dmem.gen_bank[14].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row] = value;
      15: tb_top.u_dut.\u_dmem.gen_bank[15].u_sram.gen_pair.u_macro.gen_1024x64.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[row] = value;
      default: $fatal(1, "no DTCM bank %0d", bank);
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // DTCM WORDS
  // ---------------------------------------------------------------------------
  // A bank row holds two words, the even one in the low half. Bits above the code are
  // masked on every write and never read, and are kept at zero here.
  function automatic dtcm_code_t dtcm_peek(int unsigned bank, int unsigned word);
    row_t row;
    row = bank_row(bank, word >> 1);
    return word[0] ? row[32+:DtcmWidth] : row[0+:DtcmWidth];
  endfunction

  task automatic dtcm_poke(int unsigned bank, int unsigned word, dtcm_code_t code);
    row_t row;
    row = bank_row(bank, word >> 1);
    if (word[0]) row[63:32] = 32'(code);
    else row[31:0] = 32'(code);
    set_bank_row(bank, word >> 1, row);
  endtask

  task automatic dtcm_fill(int unsigned bank, dtcm_code_t code);
    for (int unsigned row = 0; row < BankRows; row++) begin
      set_bank_row(bank, row, {32'(code), 32'(code)});
    end
  endtask

  // ---------------------------------------------------------------------------
  // ITCM WORDS
  // ---------------------------------------------------------------------------
  // The data bits sit on one 8192x32 macro and the check bits on two 4096x8 macros, the
  // lower half of the words on the first
  task automatic itcm_poke(int unsigned word, itcm_code_t code);
    logic [7:0] high;
    high = 8'(code[ItcmWidth-1:32]);
    tb_top.u_dut.\gen_tile[0].u_tile.u_itcm.u_sram.gen_split.gen_banks[0].u_low.gen_8192x32.u_macro .i_SRAM_1P_behavioral.memory[word] = code[31:0];
    if (word < HalfWords)
      tb_top.u_dut.\gen_tile[0].u_tile.u_itcm.u_sram.gen_split.gen_banks[0].gen_high[0].u_high.gen_4096x8.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[word] = high;
    else
      tb_top.u_dut.\gen_tile[0].u_tile.u_itcm.u_sram.gen_split.gen_banks[0].gen_high[1].u_high.gen_4096x8.u_macro .i_SRAM_1P_behavioral_bm_bist.memory[word - HalfWords] = high;
  endtask

  task automatic itcm_fill(itcm_code_t code);
    for (int unsigned word = 0; word < ItcmWords; word++) itcm_poke(word, code);
  endtask

endmodule
