// With +dtcm_dma=WORD, writes AreaBursts bursts through the slave port into DTCM words from WORD
// on, which the program leaves alone, so that the data memory's starvation bound forces DMA
// cycles into W's stores. The program must run long enough after them for the bench's model to
// take the writes before the final sweep.

module dtcm_dma_traffic;

  localparam int unsigned AreaBursts = 16;
  localparam int unsigned Beats = 16;  // two words each
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] SizeWord = 3'd2;

  logic [31:0] data[$];
  logic [3:0] strb[$];
  int unsigned area;
  int unsigned tag;
  int unsigned bursts = 0;

  initial begin
    if ($value$plusargs("dtcm_dma=%h", area)) begin
      for (int unsigned beat = 0; beat < Beats; beat++) begin
        data.push_back(32'hA5A5_0000 + beat);
        strb.push_back(4'hF);
      end
      wait (tb_top.running);
      tb_top.u_dma.configure(0, 0, 0, 1'b0);
      while (!tb_top.finished && bursts < AreaBursts) begin
        tag = tb_top.u_dma.start_write(
            '0, hii_pkg::SlvDtcmBase + 32'(2 * (area + 2 * Beats * bursts)), SizeWord, BurstIncr,
            data, strb);
        tb_top.u_dma.wait_tag(tag);
        bursts++;
      end
      $display("dtcm dma: %0d bursts of %0d words written", bursts, 2 * Beats);
    end
  end

endmodule

bind tb_top dtcm_dma_traffic u_dtcm_dma_traffic ();
