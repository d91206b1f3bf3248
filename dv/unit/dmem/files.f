tb_lint.vlt
-F ../../../rtl/prim.f
../../../rtl/hii_pkg.sv
../../../rtl/hii_ecc_queue.sv
../../../rtl/hii_dmem_arb.sv
../../../rtl/hii_dmem_port.sv
../../../rtl/hii_dmem_wb.sv
../../../rtl/hii_dmem_scrub.sv
../../../rtl/hii_dmem_dma.sv
../../../rtl/hii_dmem_events.sv
../../../rtl/hii_dmem.sv
tb_dmem.sv
../../../rtl/hii_dmem_cross.sv
dmem_model.sv
tb_dmem_cluster.sv
tb_dmem_reset.sv
