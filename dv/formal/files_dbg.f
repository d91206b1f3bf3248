-I../../rtl
../../rtl/hii_pkg.sv
../../rtl/hii_secded_pkg.sv
../../rtl/hii_secded_enc.sv
../../rtl/hii_sram_sp.sv
../../rtl/hii_ecc_queue.sv
../../rtl/hii_dmem_arb.sv
../../rtl/hii_dmem_port.sv
../../rtl/hii_dmem_wb.sv
../../rtl/hii_cfg_check.sv
../../rtl/hii_dmem_scrub.sv
../../rtl/hii_dmem_dma.sv
../../rtl/hii_dmem_events.sv
../../rtl/hii_dmem.sv
../../rtl/hii_secded_dec.sv
../../rtl/hii_dbg_arb.sv
formal_dbg.sv
sva_dbg.sv
tb_sva_dbg.sv
