lint.vlt
-F ../../rtl/hii_dsp_top.f
../model/hii_iss.sv
tb_image_pkg.sv
tb_random_pkg.sv
tb_share_pkg.sv
tb_reg_upset.sv
tb_upset.sv
tb_cover.sv
axi_checker.sv
axi_mem_model.sv
xmem_fifo_pkg.sv
xmem_dev_pkg.sv
xmem_monitor.sv
axi_dma_host.sv
adc_model.sv
irq_source_model.sv
tb_irq_check.sv
tb_core_check.sv
tb_cache_reset.sv
../dma/tb_dma_cases.sv
jtag_host.sv
../jtag/tb_jtag_cases.sv
tb_top.sv
../cycles/fetch_monitor.sv
../cycles/itcm_dma.sv
../latency/dispatch_monitor.sv
../latency/dtcm_dma.sv
../latency/whold_force.sv
