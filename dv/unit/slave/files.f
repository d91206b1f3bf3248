tb_lint.vlt
-F ../../../rtl/prim.f
../../../rtl/hii_pkg.sv
../../../rtl/hii_ecc_queue.sv
../../../rtl/hii_itcm_scrub.sv
../../../rtl/hii_itcm.sv
../../../rtl/hii_dmem_arb.sv
../../../rtl/hii_dmem_port.sv
../../../rtl/hii_dmem_wb.sv
../../../rtl/hii_dmem_scrub.sv
../../../rtl/hii_dmem_dma.sv
../../../rtl/hii_dmem_events.sv
../../../rtl/hii_dmem.sv
../../../rtl/hii_axi_pkg.sv
../../../rtl/hii_sys_slave_pkg.sv
../../../rtl/hii_sys_slave_addr.sv
../../../rtl/hii_sys_slave_rd.sv
../../../rtl/hii_sys_slave_wr.sv
../../../rtl/hii_sys_slave.sv
tb_slave_regs.sv
tb_slave_tcm.sv
tb_slave_cluster.sv
tb_sys_slave.sv
