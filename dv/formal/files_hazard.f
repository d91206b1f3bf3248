-I../../rtl
../../rtl/hii_pkg.sv
../../rtl/hii_dbg_pkg.sv
../../rtl/hii_core_pkg.sv
../../rtl/hii_hazard.sv
formal_hazard.sv
sva_hazard.sv
tb_sva_hazard.sv
