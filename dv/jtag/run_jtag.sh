#!/usr/bin/env bash
# Usage: run_jtag.sh TESTBENCH OUT_DIR [PLUSARGS...]
# Runs every program of dv/tests/cases/jtag/ with its JTAG case, then RANDOM_SEEDS random programs of
# RANDOM_PACKETS packets stepped over JTAG, RUN_JOBS at a time, and reports them in order.
# RUN_TIMEOUT bounds each run in seconds (900 by default). CASES picks the programs by a name
# pattern (every program by default). BENCH_SEEDS, a list of bench seeds, runs each program once
# at every seed of the list (as NAME@SEED) instead of at the seed derived from its name.
set -uo pipefail

bench="$1"
out="$2"
shift 2
known_issues="dv/known_issues.txt"
random_seeds="${RANDOM_SEEDS:-4}"
random_packets="${RANDOM_PACKETS:-200}"
run_jobs="${RUN_JOBS:-2}"
max_cycles=4000000
run_timeout="${RUN_TIMEOUT:-900}"
bench_seeds="${BENCH_SEEDS:-}"

mkdir -p "$out"
rm -f "$out"/*.result "$out"/seed*/*.result

# Reason a run is listed as a known failure (as NAME or jtag/NAME), empty if not listed
known_reason() {
  [[ -f "$known_issues" ]] || return 0
  awk -v name="$1" '$1 == name || $1 == "jtag/" name {
    $1 = ""; sub(/^ +/, ""); print; exit }' "$known_issues"
}

run_one() {
  local run="$1" name="${1%@*}" stem="$out/$1" code=0 seed verdict detail reason
  local log
  # the bench takes the case name from the image name, so a seed run has a folder of its own
  [[ "$run" == *@* ]] && stem="$out/seed${run#*@}/$name"
  log="$stem.log"
  mkdir -p "$(dirname "$stem")"
  # the seed sets the TCK period and phase, so each program runs at its own unless told
  seed=$(cksum <<<"$name" | cut -c1-4)
  [[ "$run" == *@* ]] && seed="${run#*@}"
  if [[ "$name" == jtag_step_* ]]; then
    timeout "$run_timeout" "$bench" +random="$random_packets" +seed="${name#jtag_step_}" +dma=jtag_step \
      +max_cycles="$max_cycles" "${plusargs[@]}" >"$log" 2>&1 || code=$?
  elif python3 dv/asm/hiias.py "dv/tests/cases/jtag/$name.s" -o "$stem.img" -l "$stem.lst" \
    >"$log" 2>&1; then
    timeout "$run_timeout" "$bench" +prog="$stem.img" +seed="$seed" +max_cycles="$max_cycles" \
      "${plusargs[@]}" >>"$log" 2>&1 || code=$?
  else
    code=assembler
  fi
  if [[ "$code" == 0 ]] && grep -qx "1 passed, 0 failed" "$log"; then
    verdict=PASS
    detail=$(grep -m1 '^JTAG case .*commands' "$log" || echo passed)
  else
    verdict=FAIL
    detail=$(grep -m1 -E '^(MISMATCH|FAIL)' "$log" || echo "exit code $code, no verdict")
  fi
  reason=$(known_reason "$name")
  if [[ -n "$reason" ]]; then
    if [[ "$verdict" == FAIL ]]; then
      verdict=KNOWN
      detail="$detail; known issue: $reason"
    else
      verdict=FIXED
      detail="$detail; listed in $known_issues, remove its line"
    fi
  fi
  printf '%s %s\n' "$verdict" "$detail" >"$stem.result"
}

names=()
for source in dv/tests/cases/jtag/${CASES:-*}.s; do
  if [[ -n "$bench_seeds" ]]; then
    for seed in $bench_seeds; do
      names+=("$(basename "$source" .s)@$seed")
    done
  else
    names+=("$(basename "$source" .s)")
  fi
done
for ((seed = 1; seed <= random_seeds; seed++)); do
  names+=("jtag_step_$seed")
done

export bench out random_packets max_cycles run_timeout known_issues
export -f run_one known_reason
printf '%s\0' "${names[@]}" | xargs -0 -n 1 -P "$run_jobs" bash -c \
  'plusargs=("${@:1:$#-1}"); run_one "${@: -1}"' run_one "$@"

passed=0
failed=0
known=0
for name in "${names[@]}"; do
  verdict=FAIL
  detail="no result"
  result="$out/$name.result"
  [[ "$name" == *@* ]] && result="$out/seed${name#*@}/${name%@*}.result"
  [[ -f "$result" ]] && read -r verdict detail <"$result"
  printf '%-24s %-6s %s\n' "$name" "$verdict" "$detail"
  case "$verdict" in
    PASS | FIXED) passed=$((passed + 1)) ;;
    KNOWN) known=$((known + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done
if ((known > 0)); then
  echo "$known known failing run(s) listed in $known_issues, not counted"
fi
echo "$passed passed, $failed failed"
((failed == 0 && passed > 0))
