#!/usr/bin/env bash
# Usage: equiv_dmem.sh OUT_DIR WORDS BANKS [RTL_DIR]
# Proves hii_dmem of RTL_DIR (default rtl/) at CORES = 1 equal to the single-core hii_dmem of
# GOLD_REF with yosys, at DTCM_WORDS = WORDS and BANKS = BANKS. Both are read with SYNTHESIS
# defined. The RAM wrappers are taken out of both, so their read data is one shared input and
# their request, write enable, row and write data are compared as outputs. Both are made
# synchronous, and every output, flop and signal with a name on both sides must be proven.
set -euo pipefail

out="$1"
words="$2"
banks="$3"
top="$(cd "$(dirname "$0")/../.." && pwd)"
rtl="$(cd "${4:-$top/rtl}" && pwd)"
gold_ref="${GOLD_REF:-ba2f3a2}"  # last commit with the single-core hii_dmem
yosys="${YOSYS:-yosys}"

common=(hii_pkg.sv hii_secded_pkg.sv hii_secded_enc.sv hii_secded_dec.sv hii_sram_sp.sv
  hii_cfg_check.sv hii_ecc_queue.sv hii_dmem_arb.sv hii_dmem_port.sv hii_dmem_wb.sv
  hii_dmem_scrub.sv hii_dmem_dma.sv)

mkdir -p "$out/gold"
for file in "${common[@]}" hii_dmem.sv hii_assert.svh; do
  git -C "$top" show "$gold_ref:rtl/$file" >"$out/gold/$file"
done

gold_files=()
gate_files=()
for file in "${common[@]}"; do
  gold_files+=("$out/gold/$file")
  gate_files+=("$rtl/$file")
done
gold_files+=("$out/gold/hii_dmem.sv")
gate_files+=("$rtl/hii_dmem_cross.sv" "$rtl/hii_dmem_events.sv" "$rtl/hii_dmem.sv")

# $1 design name, $2 include folder, $3 extra command, rest the files
read_side() {
  local name="$1" include="$2" extra="$3"
  shift 3
  cat <<EOF
read_slang -D SYNTHESIS --blackboxed-module hii_sram_sp -I $include $* --top hii_dmem -G DTCM_WORDS=$words -G BANKS=$banks
hierarchy -top hii_dmem
prep -flatten -top hii_dmem
expose -input w:sram_rdata
expose w:sram_req w:sram_we w:sram_addr w:sram_wdata
delete t:hii_sram_sp
$extra
opt_clean
rename hii_dmem $name
design -stash $name
EOF
}

{
  read_side gold "$out/gold" "" "${gold_files[@]}"
  # The registered bank vectors of the cluster build are unused with one core, the RAM gate
  # reset reaches only the RAM wrappers, and core 0's event queue now sits in hii_dmem_events:
  # its flops take their old names
  read_side gate "$rtl" "delete -port w:banks_i
delete -port w:ram_rst_ni
cd hii_dmem
rename u_events.u_queue.count_q u_events.count_q
rename u_events.u_queue.entry_q u_events.entry_q
cd .." "${gate_files[@]}"
  cat <<EOF
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
opt -full
wreduce
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
EOF
} >"$out/equiv.ys"

"$yosys" -q -l "$out/equiv.log" "$out/equiv.ys" >/dev/null
grep -E 'Found [0-9]+ \$equiv cells|Of those cells [0-9]+ are proven' "$out/equiv.log" | tail -n 2
