tb_lint.vlt
-F ../../../rtl/prim.f
../../../rtl/hii_pkg.sv
../../../rtl/hii_dbg_pkg.sv
../../../rtl/hii_ecc_queue.sv
../../../rtl/hii_itcm_scrub.sv
../../../rtl/hii_itcm.sv
../../../rtl/hii_dmem_arb.sv
../../../rtl/hii_dmem_port.sv
../../../rtl/hii_dmem_wb.sv
../../../rtl/hii_dmem_scrub.sv
../../../rtl/hii_dmem.sv
../../../rtl/hii_jtag_tap.sv
../../../rtl/hii_dbg_cdc.sv
../../../rtl/hii_dbg_arb.sv
../../../rtl/hii_dbg.sv
tb_dbg_tcm.sv
tb_dbg_dma.sv
tb_dbg_mem.sv
tb_dbg.sv
