# Run from the top folder: mutate.py apply 80 --dir build/mutants/eqy, then
# yosys -q -l build/mutants/eqy/m80.log dv/mutants/eqy/mutant-80.ys

read_slang -D SYNTHESIS -I rtl rtl/hii_pkg.sv rtl/hii_dbg_pkg.sv rtl/hii_core_pkg.sv rtl/hii_core_regs.sv --top hii_core_regs
prep -flatten -top hii_core_regs
rename hii_core_regs gold
design -stash gold

read_slang -D SYNTHESIS -I rtl rtl/hii_pkg.sv rtl/hii_dbg_pkg.sv rtl/hii_core_pkg.sv build/mutants/eqy/hii_core_regs.sv --top hii_core_regs
prep -flatten -top hii_core_regs
rename hii_core_regs gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# The SAT passes have no model of an asynchronous reset, so it is made synchronous in both copies
async2sync

# Fold the constant index arithmetic before the cells are matched
opt -full
wreduce
opt_clean

equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct -icells
equiv_simple
equiv_status -assert
