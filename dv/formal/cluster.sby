[tasks]
prove
covers

[options]
prove: mode prove
prove: depth 4
covers: mode cover
covers: depth 12

[engines]
prove: abc pdr
covers: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FORMAL hii_pkg.sv hii_cfg_check.sv hii_cluster_regs.sv formal_cluster.sv --top formal_cluster
covers: read_slang -D SYNTHESIS -D FORMAL -D COVER hii_pkg.sv hii_cfg_check.sv hii_cluster_regs.sv formal_cluster.sv --top formal_cluster
prep -top formal_cluster

[files]
../../rtl/hii_assert.svh
../../rtl/hii_pkg.sv
../../rtl/hii_cfg_check.sv
../../rtl/hii_cluster_regs.sv
formal_cluster.sv
