#!/usr/bin/env bash
# Usage: run_top.sh TESTBENCH OUT_DIR [PLUSARGS...]
# RANDOM_SEEDS random programs of RANDOM_PACKETS packets run after the listed programs, then
# RANDOM_EXT_SEEDS more whose code runs from external program memory through the cache.
# CASES picks the listed programs by a name pattern (every program by default).
# Programs run RUN_JOBS at a time (every core by default) and are reported in a fixed order.
# RUN_TIMEOUT bounds each run in seconds (300 by default).
# FAIL_FAST=1 starts no run after the first failure. COVERAGE_DIR collects one coverage
# file per run from a coverage build of the testbench.
set -uo pipefail

bench="$1"
out="$2"
shift 2
known_issues="dv/known_issues.txt"
random_seeds="${RANDOM_SEEDS:-20}"
random_packets="${RANDOM_PACKETS:-300}"
random_ext_seeds="${RANDOM_EXT_SEEDS:-8}"
run_jobs="${RUN_JOBS:-$(nproc)}"
run_timeout="${RUN_TIMEOUT:-300}"
passed=0
failed=0
known=0

# Reason a program is listed as a known failure (as NAME or top/NAME), empty if not listed
known_reason() {
  [[ -f "$known_issues" ]] || return 0
  awk -v name="$1" '$1 == name || $1 == "top/" name {
    $1 = ""; sub(/^ +/, ""); print; exit }' "$known_issues"
}

mkdir -p "$out"
rm -f "$out"/*.result "$out"/*.img
shopt -s nullglob
cases=(dv/tests/cases/top/${CASES:-*}.s)
if ((${#cases[@]} == 0)); then
  echo "no programs in dv/tests/cases/top"
  echo "0 passed, 1 failed"
  exit 1
fi

# ASSEMBLY
# One interpreter assembles a batch of programs, because starting Python costs more than
# assembling. A program that does not assemble has no image, and its log holds the error.
assemble_batch() {
  python3 - "$out" "$@" <<'EOF'
import contextlib
import os
import sys

sys.path.insert(0, "dv/asm")
import hiias  # noqa: E402

out = sys.argv[1]
for source in sys.argv[2:]:
    name = os.path.splitext(os.path.basename(source))[0]
    stem = os.path.join(out, name)
    with open(stem + ".log", "w", encoding="utf-8") as log:
        with contextlib.redirect_stdout(log), contextlib.redirect_stderr(log):
            try:
                hiias.main([source, "-o", stem + ".img", "-l", stem + ".lst"])
            except Exception as exc:  # a crash is reported as that program's error
                print("assembler crashed: %r" % exc)
EOF
}

export out
export -f assemble_batch
printf '%s\0' "${cases[@]}" | xargs -0 -n 16 -P "$run_jobs" bash -c 'assemble_batch "$@"' batch

# ONE RUN
# Writes OUT/NAME.result with the verdict and detail. Under FAIL_FAST a failure that is not
# a known issue returns 255, which makes xargs start no further runs.
run_one() {
  local name="$1" kind="$2"
  local log="$out/$name.log" image="$out/$name.img" code=0 verdict detail reason
  local coverage=()

  if [[ -n "${COVERAGE_DIR:-}" ]]; then
    coverage=("+verilator+coverage+file+$COVERAGE_DIR/top-$name.dat")
  fi

  if [[ "$kind" == random ]]; then
    timeout "$run_timeout" "$bench" +random="$random_packets" +seed="${name#random_}" "${coverage[@]}" \
      "${plusargs[@]}" >"$log" 2>&1 || code=$?
  elif [[ "$kind" == random_ext ]]; then
    timeout "$run_timeout" "$bench" +random="$random_packets" +random_ext +seed="${name#random_ext_}" \
      "${coverage[@]}" "${plusargs[@]}" >"$log" 2>&1 || code=$?
  elif [[ -f "$image" ]]; then
    timeout "$run_timeout" "$bench" +prog="$image" "${coverage[@]}" "${plusargs[@]}" >>"$log" 2>&1 ||
      code=$?
  else
    code=assembler
  fi

  if [[ "$code" == 0 ]] && grep -qx "1 passed, 0 failed" "$log"; then
    verdict=PASS
    detail=$(grep -m1 '^PASS ' "$log" | sed 's/^PASS [^:]*: //')
  elif [[ "$code" == assembler ]]; then
    verdict=FAIL
    detail="assembler error"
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
  printf '%s %s\n' "$verdict" "$detail" >"$out/$name.result"
  if [[ "$verdict" == FAIL && "${FAIL_FAST:-0}" == 1 ]]; then
    return 255
  fi
  return 0
}

# RUNS
names=()
kinds=()
for source in "${cases[@]}"; do
  names+=("$(basename "$source" .s)")
  kinds+=(program)
done
for ((seed = 1; seed <= random_seeds; seed++)); do
  names+=("random_$seed")
  kinds+=(random)
done
for ((seed = 1; seed <= random_ext_seeds; seed++)); do
  names+=("random_ext_$seed")
  kinds+=(random_ext)
done

export bench random_packets run_timeout known_issues
export -f run_one known_reason
for index in "${!names[@]}"; do
  printf '%s\0%s\0' "${names[$index]}" "${kinds[$index]}"
done | xargs -0 -n 2 -P "$run_jobs" bash -c \
  'plusargs=("${@:1:$#-2}"); run_one "${@: -2:1}" "${@: -1}"' run_one "$@" 2>/dev/null

# REPORT IN ORDER
for name in "${names[@]}"; do
  if [[ -f "$out/$name.result" ]]; then
    read -r verdict detail <"$out/$name.result"
  else
    verdict=FAIL
    detail="not run, an earlier run failed (FAIL_FAST)"
  fi
  printf '%-44s %-6s %s\n' "$name" "$verdict" "$detail"
  case "$verdict" in
    PASS | FIXED) passed=$((passed + 1)) ;;
    KNOWN) known=$((known + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done

if ((known > 0)); then
  echo "$known known failing program(s) listed in $known_issues, not counted"
fi
echo "$passed passed, $failed failed"
((failed == 0 && passed > 0))
