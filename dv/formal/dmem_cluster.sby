[tasks]
grants
read_wait
store_wait
dma_bound
covers

[options]
grants: mode prove
grants: depth 12
read_wait: mode bmc
read_wait: depth 14
store_wait: mode bmc
store_wait: depth 14
dma_bound: mode bmc
dma_bound: depth 24
covers: mode cover
covers: depth 16

[engines]
grants: abc pdr
read_wait: abc bmc3
store_wait: abc bmc3
dma_bound: abc bmc3
covers: smtbmc yices

[script]
grants: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module hii_sram_sp hii_pkg.sv hii_secded_pkg.sv hii_secded_enc.sv hii_secded_dec.sv hii_sram_sp.sv hii_ecc_queue.sv hii_dmem_arb.sv hii_dmem_port.sv hii_dmem_wb.sv hii_cfg_check.sv hii_dmem_scrub.sv hii_dmem_dma.sv hii_dmem_events.sv hii_dmem_cross.sv hii_dmem.sv formal_dmem_cluster.sv --top formal_dmem_cluster -G CHECK=0
read_wait: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module hii_sram_sp hii_pkg.sv hii_secded_pkg.sv hii_secded_enc.sv hii_secded_dec.sv hii_sram_sp.sv hii_ecc_queue.sv hii_dmem_arb.sv hii_dmem_port.sv hii_dmem_wb.sv hii_cfg_check.sv hii_dmem_scrub.sv hii_dmem_dma.sv hii_dmem_events.sv hii_dmem_cross.sv hii_dmem.sv formal_dmem_cluster.sv --top formal_dmem_cluster -G CHECK=1 -G DMA=0
store_wait: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module hii_sram_sp hii_pkg.sv hii_secded_pkg.sv hii_secded_enc.sv hii_secded_dec.sv hii_sram_sp.sv hii_ecc_queue.sv hii_dmem_arb.sv hii_dmem_port.sv hii_dmem_wb.sv hii_cfg_check.sv hii_dmem_scrub.sv hii_dmem_dma.sv hii_dmem_events.sv hii_dmem_cross.sv hii_dmem.sv formal_dmem_cluster.sv --top formal_dmem_cluster -G CHECK=2 -G DMA=0
dma_bound: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module hii_sram_sp hii_pkg.sv hii_secded_pkg.sv hii_secded_enc.sv hii_secded_dec.sv hii_sram_sp.sv hii_ecc_queue.sv hii_dmem_arb.sv hii_dmem_port.sv hii_dmem_wb.sv hii_cfg_check.sv hii_dmem_scrub.sv hii_dmem_dma.sv hii_dmem_events.sv hii_dmem_cross.sv hii_dmem.sv formal_dmem_cluster.sv --top formal_dmem_cluster -G CHECK=3
covers: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module hii_sram_sp hii_pkg.sv hii_secded_pkg.sv hii_secded_enc.sv hii_secded_dec.sv hii_sram_sp.sv hii_ecc_queue.sv hii_dmem_arb.sv hii_dmem_port.sv hii_dmem_wb.sv hii_cfg_check.sv hii_dmem_scrub.sv hii_dmem_dma.sv hii_dmem_events.sv hii_dmem_cross.sv hii_dmem.sv formal_dmem_cluster.sv --top formal_dmem_cluster -G CHECK=4
hierarchy -top formal_dmem_cluster
cutpoint -blackbox
prep -top formal_dmem_cluster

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
../../rtl/hii_dmem_cross.sv
../../rtl/hii_dmem.sv
formal_dmem_cluster.sv
../../rtl/hii_assert.svh
