# Run from the top folder: mutate.py apply 60 --dir build/mutants/eqy, then
# MUTANTS=build/mutants/eqy sby -f -d build/mutants/eqy/m60 dv/mutants/eqy/mutant-60.sby

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -I . hii_pkg.sv hii_pfu_alt.sv miter_pfu_alt.sv -v mutant=mutant/hii_pfu_alt.sv --top miter_pfu_alt_mutant
prep -top miter_pfu_alt

[files]
rtl/hii_assert.svh
rtl/hii_pkg.sv
rtl/hii_pfu_alt.sv
dv/mutants/eqy/miter_pfu_alt.sv
mutant/hii_pfu_alt.sv $MUTANTS/hii_pfu_alt.sv
