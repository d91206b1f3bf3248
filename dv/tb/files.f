lint.vlt
-F ../../rtl/hii_dsp_top.f
../model/hii_iss.sv
tb_image_pkg.sv
tb_random_pkg.sv
tb_reg_upset.sv
tb_upset.sv
tb_cover.sv
axi_checker.sv
axi_mem_model.sv
axi_dma_host.sv
adc_model.sv
../dma/tb_dma_cases.sv
tb_top.sv
