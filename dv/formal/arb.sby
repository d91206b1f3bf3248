[tasks]
banks8
banks16

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
banks8: read_slang -D SYNTHESIS -D FORMAL hii_pkg.sv hii_dmem_arb.sv formal_arb.sv --top formal_arb -G BANKS=8
banks16: read_slang -D SYNTHESIS -D FORMAL hii_pkg.sv hii_dmem_arb.sv formal_arb.sv --top formal_arb -G BANKS=16
prep -top formal_arb

[files]
../../rtl/hii_assert.svh
../../rtl/hii_pkg.sv
../../rtl/hii_dmem_arb.sv
formal_arb.sv
