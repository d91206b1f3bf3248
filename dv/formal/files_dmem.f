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
formal_dmem.sv
sva_dmem.sv
tb_sva_dmem.sv
