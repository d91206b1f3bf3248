#!/usr/bin/env bash
# Usage: run_end.sh TESTBENCH OUT_DIR [OPTIONS] [-- PLUSARGS...]
# Runs a bench built at other parameters of the top: the directed programs that fit it and
# random programs (run_top.sh), the kernels (run_kernels.py) and upset trials (campaign.py).
# Options: --cases "PATTERN..." (every program by default), --seeds N and --ext-seeds N random
# programs from the ITCM and from external memory, --packets N, --upset "CAMPAIGN OPTIONS".
# Each step runs RUN_JOBS at a time (every core by default) and prints its own verdict line.
set -uo pipefail

bench="$1"
out="$2"
shift 2
cases="*"
seeds=4
ext_seeds=2
packets=300
upset=""
while (($# > 0)); do
  case "$1" in
    --cases) cases="$2"; shift 2 ;;
    --seeds) seeds="$2"; shift 2 ;;
    --ext-seeds) ext_seeds="$2"; shift 2 ;;
    --packets) packets="$2"; shift 2 ;;
    --upset) upset="$2"; shift 2 ;;
    --) shift; break ;;
    *) echo "unknown option $1"; echo "0 passed, 1 failed"; exit 1 ;;
  esac
done
jobs="${RUN_JOBS:-$(nproc)}"
iss="${ISS_BENCH:-build/iss/obj/Vtest_iss}"
total_passed=0
total_failed=0
mkdir -p "$out"

# Adds a step's verdict line to the totals; a step without one counts as a failure
count_step() {
  local name="$1" log="$2" code="$3" line
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  if [[ -z "$line" ]]; then
    echo "step $name: exit code $code, no verdict line (log $log)"
    total_failed=$((total_failed + 1))
    return
  fi
  echo "step $name: $line (log $log)"
  total_passed=$((total_passed + ${line%% passed*}))
  line=${line#*, }
  total_failed=$((total_failed + ${line%% failed*}))
  if [[ "$code" != 0 && "$line" == "0 failed" ]]; then
    echo "step $name: exit code $code with no failure counted"
    total_failed=$((total_failed + 1))
  fi
}

# PROGRAMS
code=0
CASES="$cases" RANDOM_SEEDS="$seeds" RANDOM_EXT_SEEDS="$ext_seeds" RANDOM_PACKETS="$packets" \
  RUN_JOBS="$jobs" dv/tb/run_top.sh "$bench" "$out/programs" "$@" >"$out/programs.log" 2>&1 ||
  code=$?
grep -E '^testbench ' "$out/programs.log"
grep -E '^[a-z0-9_]+ +(FAIL|KNOWN) ' "$out/programs.log"
count_step programs "$out/programs.log" "$code"

# KERNELS
code=0
python3 dv/kernels/run_kernels.py --tb "$bench" --iss "$iss" --out "$out/kernels" "$@" \
  >"$out/kernels.log" 2>&1 || code=$?
grep -E '^[a-z0-9-]+ +(PASS|FAIL) ' "$out/kernels.log" | grep -E 'FAIL|^fir64-rate'
count_step kernels "$out/kernels.log" "$code"

# UPSETS
if [[ -n "$upset" ]]; then
  code=0
  # shellcheck disable=SC2086 # the campaign options are split on purpose
  python3 dv/upset/campaign.py --seed 1 --jobs "$jobs" --tb "$bench" --out "$out/upset" $upset \
    "$@" >"$out/upset.log" 2>&1 || code=$?
  grep -E '^(MISS|single-bit|double-bit|register|error unit|campaign not run)' "$out/upset.log"
  count_step upset "$out/upset.log" "$code"
fi

echo "$total_passed passed, $total_failed failed"
((total_failed == 0 && total_passed > 0))
