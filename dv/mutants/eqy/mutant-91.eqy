# Run from the top folder: mutate.py apply 91 --dir build/mutants/eqy, then
# eqy -f dv/mutants/eqy/mutant-91.eqy -d build/mutants/eqy/m91

[gold]
read_slang -D SYNTHESIS -I rtl rtl/hii_pkg.sv rtl/hii_cfg_check.sv rtl/hii_mpu_check.sv rtl/hii_mpu.sv --top hii_mpu
prep -top hii_mpu

[gate]
read_slang -D SYNTHESIS -I rtl rtl/hii_pkg.sv rtl/hii_cfg_check.sv rtl/hii_mpu_check.sv build/mutants/eqy/hii_mpu.sv --top hii_mpu
prep -top hii_mpu

# One partition, because the two netlists are the same once the assertion logic is gone
[partition *]
merge *

[strategy sby]
use sby
depth 2
engine smtbmc yices
