// With +whold_force, raises the DTCM's forced-cycle flag in three cycles of every four, so that W
// writes nothing and holds in those cycles, as the stores of a second core on the same bank hold
// it in the cluster build. No DMA or debug request may run meanwhile.

module whold_force;

  bit on;
  int unsigned phase = 0;

  initial on = $test$plusargs("whold_force");

  // Changed one time unit after the rising edge, as the interrupt sources change their lines,
  // so that the next rising edge and the monitors on the falling edge see one value
  always @(posedge tb_top.clk) begin
    #1;
    if (on && tb_top.running && !tb_top.finished) begin
      phase = (phase + 1) % 4;
      if (phase != 0) force tb_top.u_dut.u_dmem.ext_force = 1'b1;
      else release tb_top.u_dut.u_dmem.ext_force;
    end else if (on) begin
      release tb_top.u_dut.u_dmem.ext_force;
    end
  end

endmodule

bind tb_top whold_force u_whold_force ();
