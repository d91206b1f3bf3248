#!/usr/bin/env bash
set -euo pipefail

known_issues="dv/known_issues.txt"

# Reason a test is listed as a known failure, empty if it is not listed
known_reason() {
  local name="$1"
  [[ -f "$known_issues" ]] || return 0
  awk -v name="$name" '$1 == name || $1 == "test-" name {
    $1 = ""; sub(/^ +/, ""); print; exit }' "$known_issues"
}

# Seconds since the recipe shell that ran the test started: the oldest ancestor of this
# script below make. A recipe of several lines is timed from its last line.
recipe_seconds() {
  local pid=$$ parent
  while parent=$(ps -o ppid= -p "$pid" 2>/dev/null) && parent=${parent// /} &&
    [[ -n "$parent" && "$parent" != 1 ]] && [[ "$(ps -o comm= -p "$parent")" != make ]]; do
    pid=$parent
  done
  ps -o etimes= -p "$pid" | tr -d ' '
}

record() {
  local name="$1" code="$2" log="$3" status_file="$4"
  local line="" passed=0 failed=0 verdict detail reason seconds

  if [[ -f "$log" ]]; then
    line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1 || true)
  fi
  if [[ -n "$line" ]]; then
    passed=${line%% passed*}
    failed=${line#*, }
    failed=${failed%% failed*}
  fi

  if [[ "$code" == 0 && -n "$line" && "$passed" -gt 0 && "$failed" == 0 ]]; then
    verdict=PASS
    detail="$line"
  elif [[ -z "$line" ]]; then
    verdict=FAIL
    detail="exit code $code, no pass/fail line"
  else
    verdict=FAIL
    detail="exit code $code, $line"
  fi

  seconds=$(recipe_seconds)
  detail="$detail, ${seconds:-?} s"

  reason=$(known_reason "$name")
  if [[ -n "$reason" ]]; then
    if [[ "$verdict" == FAIL ]]; then
      verdict=KNOWN
      detail="$detail; known issue: $reason"
    else
      verdict=FIXED
      detail="$detail; passes but is listed in $known_issues, remove its line"
    fi
  fi

  # The printed result is kept beside the status for the summary of a parallel run
  {
    if [[ "$verdict" == FAIL && -f "$log" ]]; then
      tail -n 30 "$log"
    fi
    printf 'test-%-24s %-6s %s\n' "$name" "$verdict" "$detail"
  } | tee "$status_file.txt"
  printf '%s %s\n' "$verdict" "$detail" >"$status_file"
  [[ "$verdict" != FAIL ]]
}

summary() {
  local build="$1"
  shift
  local passed=0 failed=0 known=0 name status verdict detail

  # Failure details first, in the order of the summary
  for name in "$@"; do
    status="$build/$name/status"
    if [[ -f "$status" && -f "$status.txt" ]] && grep -q '^FAIL ' "$status"; then
      cat "$status.txt"
      echo
    fi
  done

  echo "TEST SUMMARY"
  for name in "$@"; do
    status="$build/$name/status"
    if [[ -f "$status" ]]; then
      read -r verdict detail <"$status"
    else
      verdict=FAIL
      detail="no result (build or run did not finish)"
    fi
    printf 'test-%-24s %-6s %s\n' "$name" "$verdict" "$detail"
    case "$verdict" in
      PASS | FIXED) passed=$((passed + 1)) ;;
      KNOWN) known=$((known + 1)) ;;
      *) failed=$((failed + 1)) ;;
    esac
  done
  if ((known > 0)); then
    echo "$known known failing test(s) listed in $known_issues, not counted"
  fi
  echo "$passed passed, $failed failed"
  ((failed == 0 && passed > 0))
}

case "${1:-}" in
  record) shift; record "$@" ;;
  summary) shift; summary "$@" ;;
  *)
    echo "usage: $0 record NAME EXIT_CODE LOG STATUS_FILE" >&2
    echo "       $0 summary BUILD_DIR NAME.." >&2
    exit 2
    ;;
esac
