#!/usr/bin/env bash
# Usage: run_programs.sh TESTBENCH OUT_DIR PROGRAM.s... -- [PLUSARGS...]
# Assembles each program and runs it on the top-level bench against the reference model.
set -uo pipefail

bench="$1"
out="$2"
shift 2
programs=()
while (($# > 0)) && [[ "$1" != "--" ]]; do
  programs+=("$1")
  shift
done
shift
passed=0
failed=0

mkdir -p "$out"
for source in "${programs[@]}"; do
  name=$(basename "$source" .s)
  log="$out/$name.log"
  code=0
  { python3 dv/asm/hiias.py "$source" -o "$out/$name.img" &&
    timeout 300 "$bench" +prog="$out/$name.img" "$@"; } >"$log" 2>&1 || code=$?
  if [[ "$code" == 0 ]] && grep -qx "1 passed, 0 failed" "$log"; then
    passed=$((passed + 1))
    printf '%-24s PASS\n' "$name"
  else
    failed=$((failed + 1))
    printf '%-24s FAIL %s\n' "$name" \
      "$(grep -m1 -E '^(MISMATCH|FAIL)' "$log" || echo "exit code $code, no verdict")"
  fi
done
echo "$passed passed, $failed failed"
((failed == 0 && passed > 0))
