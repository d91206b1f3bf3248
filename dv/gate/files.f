+incdir+../../rtl
../../rtl/hii_pkg.sv
../../rtl/hii_dbg_pkg.sv
../../rtl/hii_axi_pkg.sv
../../rtl/hii_arith_pkg.sv
../../rtl/hii_decode_pkg.sv
../../rtl/hii_core_pkg.sv
../../rtl/hii_secded_pkg.sv
../../rtl/hii_secded_enc.sv
../model/hii_iss.sv
../tb/tb_image_pkg.sv
../tb/tb_random_pkg.sv
../tb/tb_share_pkg.sv
../tb/axi_checker.sv
../tb/axi_mem_model.sv
../tb/xmem_fifo_pkg.sv
../tb/xmem_dev_pkg.sv
../tb/xmem_monitor.sv
../tb/axi_dma_host.sv
../tb/adc_model.sv
../tb/irq_source_model.sv
../tb/tb_irq_check.sv
../tb/tb_cache_reset.sv
../dma/tb_dma_cases.sv
../tb/jtag_host.sv
../jtag/tb_jtag_cases.sv
tb_gate_tcm.sv
../tb/tb_top.sv
