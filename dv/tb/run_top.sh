#!/usr/bin/env bash
# Usage: run_top.sh TESTBENCH OUT_DIR [PLUSARGS...]
# RANDOM_SEEDS random programs of RANDOM_PACKETS packets run after the listed programs.
set -uo pipefail

bench="$1"
out="$2"
shift 2
known_issues="dv/known_issues.txt"
random_seeds="${RANDOM_SEEDS:-20}"
random_packets="${RANDOM_PACKETS:-300}"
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
shopt -s nullglob
cases=(dv/tests/cases/*.s)
if ((${#cases[@]} == 0)); then
  echo "no programs in dv/tests/cases"
  echo "0 passed, 1 failed"
  exit 1
fi

# Verdict of one run from its exit code and log
judge() {
  local name="$1" code="$2" log="$3"
  if [[ "$code" == 0 ]] && grep -qx "1 passed, 0 failed" "$log"; then
    verdict=PASS
    detail=$(grep -m1 '^PASS ' "$log" | sed 's/^PASS [^:]*: //')
  else
    verdict=FAIL
    detail=$(grep -m1 -E '^(MISMATCH|FAIL)' "$log" || echo "exit code $code, no verdict")
  fi
  report "$name"
}

report() {
  local reason
  reason=$(known_reason "$1")
  if [[ -n "$reason" ]]; then
    if [[ "$verdict" == FAIL ]]; then
      verdict=KNOWN
      detail="$detail; known issue: $reason"
    else
      verdict=FIXED
      detail="$detail; listed in $known_issues, remove its line"
    fi
  fi
  printf '%-44s %-6s %s\n' "$1" "$verdict" "$detail"
  case "$verdict" in
    PASS | FIXED) passed=$((passed + 1)) ;;
    KNOWN) known=$((known + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
}

for source in "${cases[@]}"; do
  name=$(basename "$source" .s)
  image="$out/$name.img"
  log="$out/$name.log"
  if ! python3 dv/asm/hiias.py "$source" -o "$image" -l "$out/$name.lst" >"$log" 2>&1; then
    verdict=FAIL
    detail="assembler error"
    report "$name"
    continue
  fi
  code=0
  timeout 300 "$bench" +prog="$image" "$@" >>"$log" 2>&1 || code=$?
  judge "$name" "$code" "$log"
done

for ((seed = 1; seed <= random_seeds; seed++)); do
  name="random_$seed"
  log="$out/$name.log"
  code=0
  timeout 300 "$bench" +random="$random_packets" +seed="$seed" "$@" >"$log" 2>&1 || code=$?
  judge "$name" "$code" "$log"
done

if ((known > 0)); then
  echo "$known known failing program(s) listed in $known_issues, not counted"
fi
echo "$passed passed, $failed failed"
((failed == 0 && passed > 0))
