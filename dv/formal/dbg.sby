[tasks]
order
bounds
covers

[options]
order: mode prove
order: depth 4
bounds: mode prove
bounds: depth 4
covers: mode cover
covers: depth 24

[engines]
order: abc pdr
bounds: abc pdr
covers: smtbmc yices

[script]
order: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module hii_sram_sp hii_pkg.sv hii_secded_pkg.sv hii_secded_enc.sv hii_secded_dec.sv hii_sram_sp.sv hii_ecc_queue.sv hii_dmem_arb.sv hii_dmem_port.sv hii_dmem_wb.sv hii_cfg_check.sv hii_dmem_scrub.sv hii_dmem_dma.sv hii_dmem_events.sv hii_dmem.sv hii_dbg_arb.sv formal_dbg.sv --top formal_dbg -G DTCM_WORDS=64 -G CHECK=0
bounds: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module hii_sram_sp hii_pkg.sv hii_secded_pkg.sv hii_secded_enc.sv hii_secded_dec.sv hii_sram_sp.sv hii_ecc_queue.sv hii_dmem_arb.sv hii_dmem_port.sv hii_dmem_wb.sv hii_cfg_check.sv hii_dmem_scrub.sv hii_dmem_dma.sv hii_dmem_events.sv hii_dmem.sv hii_dbg_arb.sv formal_dbg.sv --top formal_dbg -G DTCM_WORDS=64 -G CHECK=1 -G CORE_STORES=0
covers: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module hii_sram_sp hii_pkg.sv hii_secded_pkg.sv hii_secded_enc.sv hii_secded_dec.sv hii_sram_sp.sv hii_ecc_queue.sv hii_dmem_arb.sv hii_dmem_port.sv hii_dmem_wb.sv hii_cfg_check.sv hii_dmem_scrub.sv hii_dmem_dma.sv hii_dmem_events.sv hii_dmem.sv hii_dbg_arb.sv formal_dbg.sv --top formal_dbg -G DTCM_WORDS=64 -G CHECK=2
hierarchy -top formal_dbg
cutpoint -blackbox
prep -top formal_dbg

[files]
../../rtl/hii_assert.svh
../../rtl/hii_pkg.sv
../../rtl/hii_secded_pkg.sv
../../rtl/hii_secded_enc.sv
../../rtl/hii_secded_dec.sv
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
../../rtl/hii_dbg_arb.sv
formal_dbg.sv
