-F ../../../rtl/hii_dsp_top.f
tb_intc.sv
tb_irq_top.sv
