// rst_ni placed by the refill beats on the master port, and a log of that port.
module tb_cache_reset;
  import hii_axi_pkg::AxiProgBase;

  // +bus_log prints every read address and read beat of the master port with the bench cycle.
  // Bench option of a program, hexadecimal:
  //   refill_reset=N:DELAY[:SRC:DST:LEN]  rst_ni DELAY cycles after the first beat of the N-th
  //                                       refill is taken, at once for a DELAY of 0 (between
  //                                       the two beats). LEN program bytes are first copied
  //                                       from SRC to DST in external memory and in the model.
  localparam logic [3:0] RefillId = 4'd0;

  bit armed = 0;
  bit bus_log = 0;
  int unsigned refill_number;
  int unsigned reset_delay;
  int unsigned copy_source;
  int unsigned copy_dest;
  int unsigned copy_length = 0;
  int unsigned first_beats = 0;

  // OPTION
  initial begin
    string value;
    int fields;
    bus_log = $test$plusargs("bus_log");
    wait (tb_top.running);
    if (tb_top.bench_option("refill_reset", value)) begin
      fields = $sscanf(value, "%h:%h:%h:%h:%h", refill_number, reset_delay, copy_source, copy_dest,
                       copy_length);
      if ((fields != 2 && fields != 5) || refill_number == 0)
        tb_top.finish_test(0, {"refill_reset does not parse: ", value});
      else armed = 1;
    end
  end

  // COPY AND RESET
  task automatic fire();
    logic [7:0] value;
    for (int unsigned i = 0; i < copy_length; i++) begin
      value = tb_top.iss.pbyte(24'(copy_source + i));
      tb_top.u_axi_mem.write_byte(AxiProgBase + copy_dest + i, value);
      tb_top.iss.load_byte(copy_dest + i, value);
    end
    $display("refill_reset: rst_ni %0d cycles after the first beat of refill %0d at cycle %0d",
             reset_delay, refill_number, tb_top.cycle);
    if (reset_delay == 0) tb_top.rst_n = 1'b0;
    else repeat (reset_delay - 1) @(negedge tb_top.clk);
    tb_top.core_reset(4);
  endtask

  // Sampled one step after the falling edge, as the other bus monitors do
  initial begin
    forever begin
      @(negedge tb_top.clk);
      #1;
      if (bus_log && tb_top.rst_n && tb_top.m_axi_arvalid && tb_top.m_axi_arready)
        $display(
            "%0d: AR id=%0d addr=%08h len=%0d prot=%03b",
            tb_top.cycle,
            tb_top.m_axi_arid,
            tb_top.m_axi_araddr,
            tb_top.m_axi_arlen,
            tb_top.m_axi_arprot
        );
      if (bus_log && tb_top.rst_n && tb_top.m_axi_rvalid && tb_top.m_axi_rready)
        $display(
            "%0d: R id=%0d resp=%0d last=%0d",
            tb_top.cycle,
            tb_top.m_axi_rid,
            tb_top.m_axi_rresp,
            tb_top.m_axi_rlast
        );
      if (armed && tb_top.rst_n && tb_top.m_axi_rvalid && tb_top.m_axi_rready &&
          tb_top.m_axi_rid == RefillId && !tb_top.m_axi_rlast) begin
        first_beats++;
        if (first_beats == refill_number) begin
          armed = 0;
          fork
            fire();
          join_none
        end
      end
    end
  end

  // Empty when the reset was placed
  function automatic string verdict();
    if (!armed) return "";
    return $sformatf("refill_reset: refill %0d never started, %0d did", refill_number, first_beats);
  endfunction
endmodule
