tb_lint.vlt
+incdir+../../../rtl
../../../rtl/hii_pkg.sv
../../../rtl/hii_cfg_check.sv
../../../rtl/hii_axi_pkg.sv
../../../rtl/hii_secded_pkg.sv
../../../rtl/hii_secded_enc.sv
../../../rtl/hii_sram_sp.sv
../../../rtl/hii_icache_check.sv
../../../rtl/hii_icache.sv
../../../rtl/hii_axi_master.sv
../../tb/axi_mem_model.sv
tb_icache.sv
