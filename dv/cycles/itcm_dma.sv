// With +itcm_dma, keeps the slave port writing ITCM words that no program uses.

module itcm_dma_traffic;

  localparam logic [31:0] Area = 32'h0000_6000;  // ITCM bytes written, above every program
  localparam int unsigned AreaBursts = 64;
  localparam int unsigned Beats = 16;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] SizeWord = 3'd2;

  logic [31:0] data[$];
  logic [3:0] strb[$];
  int unsigned tag;
  int unsigned bursts = 0;

  initial begin
    if ($test$plusargs("itcm_dma")) begin
      for (int unsigned beat = 0; beat < Beats; beat++) begin
        data.push_back('0);
        strb.push_back(4'hF);
      end
      wait (tb_top.running);
      tb_top.u_dma.configure(0, 0, 0, 1'b0);
      while (!tb_top.finished) begin
        tag = tb_top.u_dma.start_write(
            '0, Area + 32'(4 * Beats * (bursts % AreaBursts)), SizeWord, BurstIncr, data, strb);
        tb_top.u_dma.wait_tag(tag);
        bursts++;
        $display("itcm dma %0d: burst %0d of %0d words written", tb_top.cycle, bursts, Beats);
      end
    end
  end

endmodule

bind tb_top itcm_dma_traffic u_itcm_dma_traffic ();
