-F ../../../rtl/prim.f
tb_sram_shape.sv
tb_sram.sv
