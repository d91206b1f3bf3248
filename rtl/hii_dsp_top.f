+incdir+.
hii_pkg.sv
hii_dbg_pkg.sv
hii_axi_pkg.sv
-F prim.f
hii_arith_pkg.sv
hii_decode_pkg.sv
hii_core_pkg.sv
hii_cfg_check.sv
hii_ecc_queue.sv
hii_dmem_arb.sv
hii_dmem_port.sv
hii_dmem_wb.sv
hii_dmem_scrub.sv
hii_dmem_dma.sv
hii_dmem_cross.sv
hii_dmem_events.sv
hii_dmem.sv
hii_itcm_scrub.sv
hii_itcm.sv
hii_btb.sv
hii_iq.sv
hii_fetch.sv
hii_decode_flow.sv
hii_decode_insn.sv
hii_decode.sv
hii_agu_addr.sv
hii_agu_adop.sv
hii_agu.sv
hii_du_regs.sv
hii_du_mac.sv
hii_du_alu.sv
hii_du_shift.sv
hii_du.sv
hii_hazard.sv
hii_pfu_dispatch.sv
hii_pfu_alt.sv
hii_pfu_irq.sv
hii_pfu_commit.sv
hii_pfu_resolve.sv
hii_pfu_check.sv
hii_pfu.sv
hii_core_regs.sv
hii_mpu_check.sv
hii_core_xload.sv
hii_core_run.sv
hii_core.sv
hii_sys_slave_pkg.sv
hii_sys_slave_addr.sv
hii_sys_slave_rd.sv
hii_sys_slave_wr.sv
hii_sys_slave.sv
hii_err_unit.sv
hii_mpu.sv
hii_icache_check.sv
hii_icache.sv
hii_axi_master.sv
hii_jtag_tap.sv
hii_dbg_cdc.sv
hii_dbg_arb.sv
hii_dbg.sv
hii_xmem.sv
hii_intc.sv
hii_cluster_regs.sv
hii_tile.sv
hii_dsp_top.sv
