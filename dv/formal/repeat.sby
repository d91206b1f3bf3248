[tasks]
pfu
dispatch
covers
inductive

[options]
pfu: mode bmc
pfu: depth 12
dispatch: mode bmc
dispatch: depth 10
covers: mode cover
covers: depth 14
inductive: mode prove
inductive: depth 6

[engines]
smtbmc yices

[script]
pfu: read_slang -D SYNTHESIS -D FORMAL hii_pkg.sv hii_dbg_pkg.sv hii_core_pkg.sv hii_pfu_dispatch.sv hii_pfu_alt.sv hii_pfu_irq.sv hii_pfu_commit.sv hii_pfu_resolve.sv hii_pfu_check.sv hii_pfu.sv repeat_program.sv repeat_reference.sv formal_repeat.sv --top formal_repeat -G SLOTS=4
covers: read_slang -D SYNTHESIS -D FORMAL hii_pkg.sv hii_dbg_pkg.sv hii_core_pkg.sv hii_pfu_dispatch.sv hii_pfu_alt.sv hii_pfu_irq.sv hii_pfu_commit.sv hii_pfu_resolve.sv hii_pfu_check.sv hii_pfu.sv repeat_program.sv repeat_reference.sv formal_repeat.sv --top formal_repeat -G SLOTS=4 -G COVER=1
pfu: prep -top formal_repeat
covers: prep -top formal_repeat
dispatch: read_slang -D SYNTHESIS -D FORMAL hii_pkg.sv hii_dbg_pkg.sv hii_core_pkg.sv hii_pfu_dispatch.sv repeat_program.sv repeat_reference.sv formal_dispatch.sv --top formal_dispatch -G SLOTS=4
inductive: read_slang -D SYNTHESIS -D FORMAL hii_pkg.sv hii_dbg_pkg.sv hii_core_pkg.sv hii_pfu_dispatch.sv repeat_program.sv repeat_reference.sv formal_dispatch.sv --top formal_dispatch -G SLOTS=8 -G COUNT_WIDTH=8 -G INDUCTIVE=1
dispatch: prep -top formal_dispatch
inductive: prep -top formal_dispatch

[files]
../../rtl/hii_assert.svh
../../rtl/hii_pkg.sv
../../rtl/hii_dbg_pkg.sv
../../rtl/hii_core_pkg.sv
../../rtl/hii_pfu_dispatch.sv
../../rtl/hii_pfu_alt.sv
../../rtl/hii_pfu_irq.sv
../../rtl/hii_pfu_commit.sv
../../rtl/hii_pfu_resolve.sv
../../rtl/hii_pfu_check.sv
../../rtl/hii_pfu.sv
repeat_program.sv
repeat_reference.sv
formal_repeat.sv
formal_dispatch.sv
