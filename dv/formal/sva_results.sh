#!/usr/bin/env bash
# Usage: sva_results.sh OUT_DIR NAME...
# Reports each concurrent-property bench run into OUT_DIR/NAME.log with its exit code in
# OUT_DIR/NAME.code, then the pass and fail counts. A bench passes when it exits 0 with
# passes and no failures. A failing bench listed in dv/known_issues.txt as formal-sva/NAME is
# reported as KNOWN and not counted.
set -uo pipefail

out="$1"
shift
known_issues="$(cd "$(dirname "$0")" && pwd)/../known_issues.txt"

known_reason() {
  [[ -f "$known_issues" ]] || return 0
  awk -v name="formal-sva/$1" '$1 == name { $1 = ""; sub(/^ +/, ""); print; exit }' "$known_issues"
}

passed=0
failed=0
known=0
for name in "$@"; do
  log="$out/$name.log"
  code=none
  [[ -f "$out/$name.code" ]] && read -r code <"$out/$name.code"
  line=""
  [[ -f "$log" ]] && line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  failures=$(grep -E '^ERROR' "$log" 2>/dev/null | grep -E -o '\b[A-Z][A-Za-z0-9]*_A\b' |
    sort | uniq -c | awk '{ $1 = $1 "x"; print }' | paste -sd, -)
  if [[ "$code" == 0 && "$line" =~ ^[1-9][0-9]*\ passed,\ 0\ failed$ ]]; then
    verdict=PASS
    detail="$line"
  else
    verdict=FAIL
    detail="exit code $code, ${line:-no pass/fail line}${failures:+; $failures}"
  fi
  reason=$(known_reason "$name")
  if [[ -n "$reason" ]]; then
    if [[ "$verdict" == FAIL ]]; then
      verdict=KNOWN
      detail="$detail; known issue: $reason"
    else
      verdict=FIXED
      detail="$detail; listed in dv/known_issues.txt, remove its line"
    fi
  fi
  printf '%-14s %-6s %s\n' "$name" "$verdict" "$detail"
  case "$verdict" in
    PASS | FIXED) passed=$((passed + 1)) ;;
    KNOWN) known=$((known + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done

if ((known > 0)); then
  echo "$known known failing bench(es) listed in dv/known_issues.txt, not counted"
fi
echo "$passed passed, $failed failed"
((failed == 0 && passed > 0))
