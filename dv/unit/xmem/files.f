tb_lint.vlt
+incdir+../../../rtl
../../../rtl/hii_pkg.sv
../../../rtl/hii_cfg_check.sv
../../../rtl/hii_axi_pkg.sv
../../../rtl/hii_axi_master.sv
../../../rtl/hii_xmem.sv
../../tb/axi_mem_model.sv
refill_source_model.sv
tb_xmem.sv
