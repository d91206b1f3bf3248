# Run from the top folder: mutate.py apply 72 --dir build/mutants/eqy, then
# MUTANTS=build/mutants/eqy sby -f -d build/mutants/eqy/m72 dv/mutants/eqy/mutant-72.sby

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I . hii_pkg.sv hii_dbg_pkg.sv hii_core_pkg.sv hii_pfu_dispatch.sv hii_pfu_alt.sv hii_pfu_irq.sv hii_pfu_commit.sv hii_pfu_resolve.sv hii_pfu_check.sv hii_pfu.sv hii_iq.sv miter_pfu_iq.sv -v mutant=mutant/hii_iq.sv --top miter_pfu_iq_mutant
prep -top miter_pfu_iq
memory_map

[files]
rtl/hii_assert.svh
rtl/hii_pkg.sv
rtl/hii_dbg_pkg.sv
rtl/hii_core_pkg.sv
rtl/hii_pfu_dispatch.sv
rtl/hii_pfu_alt.sv
rtl/hii_pfu_irq.sv
rtl/hii_pfu_commit.sv
rtl/hii_pfu_resolve.sv
rtl/hii_pfu_check.sv
rtl/hii_pfu.sv
rtl/hii_iq.sv
dv/mutants/eqy/miter_pfu_iq.sv
mutant/hii_iq.sv $MUTANTS/hii_iq.sv
