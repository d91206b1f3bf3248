-F ../../../rtl/prim.f
tb_secded_width.sv
tb_secded.sv
