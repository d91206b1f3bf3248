#!/usr/bin/env bash
# Usage: holds_dmem.sh OUT_DIR [RTL_DIR]
# Checks with yosys that no combinational path runs from one core's request ports of hii_dmem
# (CORES = 2, 8 banks) into the other core's AC1 or W hold: the flops are cut (their outputs
# become free values), every net is
# split into bits, and the input cone of each hold bit must hold no bit of the other core's
# rd_b_i, rd_c_i, rd_d_i, wr_e_i, wr_f_i, ac1_valid_i, ac1_advance_i, ac2_advance_i,
# r_advance_i or flush_i.
set -euo pipefail

out="$1"
rtl="$(cd "${2:-$(dirname "$0")/../../rtl}" && pwd)"
yosys="${YOSYS:-yosys}"
mkdir -p "$out"

files=(hii_pkg.sv hii_secded_pkg.sv hii_secded_enc.sv hii_secded_dec.sv hii_sram_sp.sv
  hii_cfg_check.sv hii_ecc_queue.sv hii_dmem_arb.sv hii_dmem_port.sv hii_dmem_wb.sv
  hii_dmem_scrub.sv hii_dmem_dma.sv hii_dmem_cross.sv hii_dmem_events.sv hii_dmem.sv)

{
  echo "read_slang -D SYNTHESIS --blackboxed-module hii_sram_sp -I $rtl ${files[*]/#/$rtl/} --top hii_dmem -G DTCM_WORDS=8192 -G BANKS=8 -G CORES=2"
  cat <<'EOF'
hierarchy -top hii_dmem
prep -flatten -top hii_dmem
expose -input w:sram_rdata
delete t:hii_sram_sp
cutpoint t:$dff t:$adff t:$aldff t:$dffe t:$adffe
select -assert-none t:$*dff*
techmap
opt_clean
splitnets -ports -format _
splitnets -format _
opt_clean
EOF
  for hold in ac1_hold_o w_hold_o; do
    for core in 0 1; do
      echo "log CONE ${hold} ${core}"
      echo "select -list w:${hold}_${core} %ci* i:* %i"
    done
  done
} >"$out/holds.ys"

"$yosys" -q -l "$out/holds.log" "$out/holds.ys" >/dev/null

# The cones follow the select lines in the log, one name a line
python3 - "$out/holds.log" <<'EOF'
import re
import sys

widths = {"rd_b_i": 18, "rd_c_i": 18, "rd_d_i": 18, "wr_e_i": 50, "wr_f_i": 50}
singles = ["ac1_valid_i", "ac1_advance_i", "ac2_advance_i", "r_advance_i", "flush_i"]
cones = []
for line in open(sys.argv[1]):
    if line.startswith("CONE "):
        cones.append([])
    elif cones and line.startswith("hii_dmem/"):
        cones[-1].append(line.strip().split("/", 1)[1])

def core_of(name):
    match = re.match(r"\\?(\w+?)_(\d+)$", name)
    if not match:
        return None
    port, bit = match.group(1), int(match.group(2))
    if port in widths:
        return bit // widths[port]
    if port in singles:
        return bit
    return None

failed = 0
index = 0
for hold in ("ac1_hold_o", "w_hold_o"):
    for core in (0, 1):
        cone = cones[index] if index < len(cones) else None
        index += 1
        if cone is None:
            print(f"{hold}[{core}]: no cone in the log")
            failed += 1
            continue
        other = sorted(name for name in cone if core_of(name) == 1 - core)
        own = sum(1 for name in cone if core_of(name) == core)
        if other:
            failed += 1
            print(f"{hold}[{core}]: FAIL, {len(other)} bits of core {1 - core}: {' '.join(other[:8])}")
        else:
            print(f"{hold}[{core}]: no bit of core {1 - core} ({own} of its own core, {len(cone)} inputs)")
sys.exit(1 if failed else 0)
EOF
