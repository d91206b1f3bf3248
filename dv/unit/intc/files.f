tb_lint.vlt
-F ../../../rtl/hii_dsp_top.f
tb_intc.sv
tb_irq_top.sv
../../tb/axi_mem_model.sv
../../tb/axi_checker.sv
../../tb/axi_dma_host.sv
tb_irq_xmem.sv
