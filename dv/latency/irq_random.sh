#!/usr/bin/env bash
# Usage: irq_random.sh TESTBENCH OUT_DIR SEEDS PACKETS RATE [PLUSARGS...]
# Runs random programs of PACKETS packets for seeds 1 to SEEDS, with random interrupt lines
# started at RATE per 1000 cycles, and reports each run and the total.
set -uo pipefail

bench="$1"
out="$2"
seeds="$3"
packets="$4"
rate="$5"
shift 5
passed=0
failed=0

mkdir -p "$out"
for ((seed = 1; seed <= seeds; seed++)); do
  log="$out/random_$seed.log"
  code=0
  timeout 300 "$bench" +random="$packets" +seed="$seed" +irq_random="$rate" "$@" >"$log" 2>&1 ||
    code=$?
  if [[ "$code" == 0 ]] && grep -qx "1 passed, 0 failed" "$log"; then
    passed=$((passed + 1))
    printf 'random_%-4s PASS %s\n' "$seed" "$(grep -m1 '^interrupts:' "$log" || echo "no line entries")"
  else
    failed=$((failed + 1))
    printf 'random_%-4s FAIL %s\n' "$seed" \
      "$(grep -m1 -E '^(MISMATCH|FAIL)' "$log" || echo "exit code $code, no verdict")"
  fi
done
echo "$passed passed, $failed failed"
((failed == 0 && passed > 0))
