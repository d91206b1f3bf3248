[tasks]
pfu
dispatch
covers
inductive
restore_flush_0_13 restore_flush
restore_flush_14 restore_flush
restore_flush_15 restore_flush
restore_mispredict
restore_entry_0_10 restore_entry
restore_entry_11 restore_entry
restore_entry_12 restore_entry
restore_return_0_10 restore_return
restore_return_11 restore_return
restore_return_12 restore_return
restore_covers

[options]
pfu: mode bmc
pfu: depth 12
dispatch: mode bmc
dispatch: depth 10
covers: mode cover
covers: depth 14
inductive: mode prove
inductive: depth 6
restore_flush: mode bmc
restore_flush_0_13: depth 14
restore_flush_14: depth 15
restore_flush_14: skip 14
restore_flush_15: depth 16
restore_flush_15: skip 15
restore_flush: vcd off
restore_mispredict: mode bmc
restore_mispredict: depth 13
restore_entry: mode bmc
restore_entry_0_10: depth 11
restore_entry_11: depth 12
restore_entry_11: skip 11
restore_entry_12: depth 13
restore_entry_12: skip 12
restore_entry: vcd off
restore_return: mode bmc
restore_return_0_10: depth 11
restore_return_11: depth 12
restore_return_11: skip 11
restore_return_12: depth 13
restore_return_12: skip 12
restore_return: vcd off
restore_covers: mode cover
restore_covers: depth 16
restore_covers: vcd off

[engines]
pfu: smtbmc yices
dispatch: smtbmc yices
covers: smtbmc yices
inductive: smtbmc yices
restore_flush: smtbmc bitwuzla
restore_mispredict: smtbmc bitwuzla
restore_entry: smtbmc bitwuzla
restore_return: smtbmc bitwuzla
restore_covers: smtbmc bitwuzla

[script]
pfu: read_slang -D SYNTHESIS -D FORMAL hii_pkg.sv hii_dbg_pkg.sv hii_core_pkg.sv hii_pfu_dispatch.sv hii_pfu_alt.sv hii_pfu_irq.sv hii_pfu_commit.sv hii_pfu_resolve.sv hii_pfu_check.sv hii_pfu.sv repeat_program.sv repeat_reference.sv formal_repeat.sv --top formal_repeat -G SLOTS=4
covers: read_slang -D SYNTHESIS -D FORMAL hii_pkg.sv hii_dbg_pkg.sv hii_core_pkg.sv hii_pfu_dispatch.sv hii_pfu_alt.sv hii_pfu_irq.sv hii_pfu_commit.sv hii_pfu_resolve.sv hii_pfu_check.sv hii_pfu.sv repeat_program.sv repeat_reference.sv formal_repeat.sv --top formal_repeat -G SLOTS=4 -G COVER=1
pfu: prep -top formal_repeat
covers: prep -top formal_repeat
dispatch: read_slang -D SYNTHESIS -D FORMAL hii_pkg.sv hii_dbg_pkg.sv hii_core_pkg.sv hii_pfu_dispatch.sv repeat_program.sv repeat_reference.sv formal_dispatch.sv --top formal_dispatch -G SLOTS=4
inductive: read_slang -D SYNTHESIS -D FORMAL hii_pkg.sv hii_dbg_pkg.sv hii_core_pkg.sv hii_pfu_dispatch.sv repeat_program.sv repeat_reference.sv formal_dispatch.sv --top formal_dispatch -G SLOTS=8 -G COUNT_WIDTH=8 -G INDUCTIVE=1
dispatch: prep -top formal_dispatch
inductive: prep -top formal_dispatch
restore_flush: read_slang -D SYNTHESIS -D FORMAL hii_pkg.sv hii_dbg_pkg.sv hii_core_pkg.sv hii_pfu_dispatch.sv hii_pfu_alt.sv hii_pfu_irq.sv hii_pfu_commit.sv hii_pfu_resolve.sv hii_pfu_check.sv hii_pfu.sv hii_hazard.sv repeat_reference.sv formal_restore.sv --top formal_restore -G MISPREDICTS=0 -G IRQS=0 -G RETURNS=0
restore_mispredict: read_slang -D SYNTHESIS -D FORMAL hii_pkg.sv hii_dbg_pkg.sv hii_core_pkg.sv hii_pfu_dispatch.sv hii_pfu_alt.sv hii_pfu_irq.sv hii_pfu_commit.sv hii_pfu_resolve.sv hii_pfu_check.sv hii_pfu.sv hii_hazard.sv repeat_reference.sv formal_restore.sv --top formal_restore -G FAULTS=0 -G IRQS=0 -G RETURNS=0
restore_entry: read_slang -D SYNTHESIS -D FORMAL hii_pkg.sv hii_dbg_pkg.sv hii_core_pkg.sv hii_pfu_dispatch.sv hii_pfu_alt.sv hii_pfu_irq.sv hii_pfu_commit.sv hii_pfu_resolve.sv hii_pfu_check.sv hii_pfu.sv hii_hazard.sv repeat_reference.sv formal_restore.sv --top formal_restore -G FAULTS=0 -G MISPREDICTS=0 -G RETURNS=0
restore_return: read_slang -D SYNTHESIS -D FORMAL hii_pkg.sv hii_dbg_pkg.sv hii_core_pkg.sv hii_pfu_dispatch.sv hii_pfu_alt.sv hii_pfu_irq.sv hii_pfu_commit.sv hii_pfu_resolve.sv hii_pfu_check.sv hii_pfu.sv hii_hazard.sv repeat_reference.sv formal_restore.sv --top formal_restore -G FAULTS=0 -G MISPREDICTS=0
restore_covers: read_slang -D SYNTHESIS -D FORMAL hii_pkg.sv hii_dbg_pkg.sv hii_core_pkg.sv hii_pfu_dispatch.sv hii_pfu_alt.sv hii_pfu_irq.sv hii_pfu_commit.sv hii_pfu_resolve.sv hii_pfu_check.sv hii_pfu.sv hii_hazard.sv repeat_reference.sv formal_restore.sv --top formal_restore -G COVER=1
restore_flush: prep -top formal_restore
restore_mispredict: prep -top formal_restore
restore_entry: prep -top formal_restore
restore_return: prep -top formal_restore
restore_covers: prep -top formal_restore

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
../../rtl/hii_hazard.sv
repeat_program.sv
repeat_reference.sv
formal_repeat.sv
formal_dispatch.sv
formal_restore.sv
