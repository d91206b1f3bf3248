-F ../../../rtl/prim.f
tb_sync.sv
