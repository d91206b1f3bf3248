-I../../rtl
../../rtl/hii_pkg.sv
../../rtl/hii_dmem_arb.sv
formal_arb.sv
sva_arb.sv
tb_sva_arb.sv
