-F ../../../rtl/prim.f
tb_clock_gate.sv
