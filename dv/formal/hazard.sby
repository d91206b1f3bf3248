[tasks]
prove
covers

[options]
prove: mode prove
prove: depth 8
covers: mode cover
covers: depth 16

[engines]
prove: abc pdr
covers: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FORMAL hii_pkg.sv hii_dbg_pkg.sv hii_core_pkg.sv hii_hazard.sv formal_hazard.sv --top formal_hazard
covers: read_slang -D SYNTHESIS -D FORMAL hii_pkg.sv hii_dbg_pkg.sv hii_core_pkg.sv hii_hazard.sv formal_hazard.sv --top formal_hazard -G COVER=1
prep -top formal_hazard

[files]
../../rtl/hii_assert.svh
../../rtl/hii_pkg.sv
../../rtl/hii_dbg_pkg.sv
../../rtl/hii_core_pkg.sv
../../rtl/hii_hazard.sv
formal_hazard.sv
