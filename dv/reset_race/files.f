../tb/lint.vlt
+define+HII_SRAM_MACRO
-F ../../rtl/hii_dsp_top.f
../tb/tb_image_pkg.sv
../tb/sram_macro_model.sv
../tb/axi_mem_model.sv
../tb/axi_dma_host.sv
tb_reset_race.sv
