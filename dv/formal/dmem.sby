[tasks]
progress
progress_reads
progress_ecc
store_order
responses
split
covers

[options]
progress: mode bmc
progress: depth 24
store_order: mode bmc
store_order: depth 24
progress_reads: mode prove
progress_ecc: mode bmc
progress_ecc: depth 40
progress_reads: depth 16
responses: mode prove
responses: depth 16
split: mode prove
split: depth 8
covers: mode cover
covers: depth 20

[engines]
progress: abc bmc3
store_order: abc bmc3
progress_reads: abc pdr
progress_ecc: abc scleanup; dc2; scorr -F 2; dc2; scorr -F 4; dc2; bmc3
responses: abc pdr
covers: smtbmc yices
split: abc pdr

[script]
progress: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module hii_sram_sp hii_pkg.sv hii_secded_pkg.sv hii_secded_enc.sv hii_secded_dec.sv hii_sram_sp.sv hii_ecc_queue.sv hii_dmem_arb.sv hii_dmem_port.sv hii_dmem_wb.sv hii_cfg_check.sv hii_dmem_scrub.sv hii_dmem_dma.sv hii_dmem_events.sv hii_dmem.sv formal_dmem.sv --top formal_dmem -G DTCM_WORDS=64 -G CHECK=0
progress_reads: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module hii_sram_sp hii_pkg.sv hii_secded_pkg.sv hii_secded_enc.sv hii_secded_dec.sv hii_sram_sp.sv hii_ecc_queue.sv hii_dmem_arb.sv hii_dmem_port.sv hii_dmem_wb.sv hii_cfg_check.sv hii_dmem_scrub.sv hii_dmem_dma.sv hii_dmem_events.sv hii_dmem.sv formal_dmem.sv --top formal_dmem -G DTCM_WORDS=64 -G CHECK=0 -G CORE_STORES=0
progress_ecc: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module hii_sram_sp hii_pkg.sv hii_secded_pkg.sv hii_secded_enc.sv hii_secded_dec.sv hii_sram_sp.sv hii_ecc_queue.sv hii_dmem_arb.sv hii_dmem_port.sv hii_dmem_wb.sv hii_cfg_check.sv hii_dmem_scrub.sv hii_dmem_dma.sv hii_dmem_events.sv hii_dmem.sv formal_dmem.sv --top formal_dmem -G DTCM_WORDS=64 -G CHECK=0 -G CORE_STORES=0 -G UPSETS=1
store_order: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module hii_sram_sp hii_pkg.sv hii_secded_pkg.sv hii_secded_enc.sv hii_secded_dec.sv hii_sram_sp.sv hii_ecc_queue.sv hii_dmem_arb.sv hii_dmem_port.sv hii_dmem_wb.sv hii_cfg_check.sv hii_dmem_scrub.sv hii_dmem_dma.sv hii_dmem_events.sv hii_dmem.sv formal_dmem.sv --top formal_dmem -G DTCM_WORDS=64 -G CHECK=1
responses: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module hii_sram_sp hii_pkg.sv hii_secded_pkg.sv hii_secded_enc.sv hii_secded_dec.sv hii_sram_sp.sv hii_ecc_queue.sv hii_dmem_arb.sv hii_dmem_port.sv hii_dmem_wb.sv hii_cfg_check.sv hii_dmem_scrub.sv hii_dmem_dma.sv hii_dmem_events.sv hii_dmem.sv formal_dmem.sv --top formal_dmem -G DTCM_WORDS=64 -G CHECK=2
split: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module hii_sram_sp hii_pkg.sv hii_secded_pkg.sv hii_secded_enc.sv hii_secded_dec.sv hii_sram_sp.sv hii_ecc_queue.sv hii_dmem_arb.sv hii_dmem_port.sv hii_dmem_wb.sv hii_cfg_check.sv hii_dmem_scrub.sv hii_dmem_dma.sv hii_dmem_events.sv hii_dmem.sv formal_dmem.sv --top formal_dmem -G DTCM_WORDS=64 -G CHECK=4
covers: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module hii_sram_sp hii_pkg.sv hii_secded_pkg.sv hii_secded_enc.sv hii_secded_dec.sv hii_sram_sp.sv hii_ecc_queue.sv hii_dmem_arb.sv hii_dmem_port.sv hii_dmem_wb.sv hii_cfg_check.sv hii_dmem_scrub.sv hii_dmem_dma.sv hii_dmem_events.sv hii_dmem.sv formal_dmem.sv --top formal_dmem -G DTCM_WORDS=64 -G CHECK=3
hierarchy -top formal_dmem
cutpoint -blackbox
prep -top formal_dmem

[files]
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
formal_dmem.sv
../../rtl/hii_assert.svh
