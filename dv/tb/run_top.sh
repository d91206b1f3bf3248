#!/usr/bin/env bash
# Usage: run_top.sh TESTBENCH OUT_DIR [PLUSARGS...]
# RANDOM_SEEDS random programs of RANDOM_PACKETS packets run after the listed programs, then
# RANDOM_EXT_SEEDS more whose code runs from external program memory through the cache.
# CASES picks the listed programs by name patterns (every program by default). Programs are
# assembled with the sizes that the bench reports (+params), and a program that does not fit
# them is left out and listed as SKIP with its reason.
# Programs run RUN_JOBS at a time (every core by default) and are reported in a fixed order.
# RUN_TIMEOUT bounds each run in seconds (300 by default).
# FAIL_FAST=1 starts no run after the first failure. COVERAGE_DIR collects one coverage
# file per run from a coverage build of the testbench.
# CASE_DIR is the folder of the programs (dv/tests/cases/top by default), and known issues are
# looked up as NAME or FOLDER/NAME. PROGRAM_SEEDS runs every program once at each listed seed
# (as NAME_sSEED) instead of once without a seed.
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
case_dir="${CASE_DIR:-dv/tests/cases/top}"
case_group="$(basename "$case_dir")"
read -r -a program_seeds <<<"${PROGRAM_SEEDS:-}"
passed=0
failed=0
known=0
skipped=0

# Reason a program is listed as a known failure (as NAME or top/NAME), empty if not listed
known_reason() {
  [[ -f "$known_issues" ]] || return 0
  awk -v name="$1" -v group="$case_group" '$1 == name || $1 == group "/" name {
    $1 = ""; sub(/^ +/, ""); print; exit }' "$known_issues"
}

mkdir -p "$out"
rm -f "$out"/*.result "$out"/*.img "$out"/*.skip

# SIZES OF THE BENCH
params=$(timeout 60 "$bench" +params +verilator+coverage+file+/dev/null 2>&1 | grep -m1 '^PARAMS ')
if [[ -z "$params" ]]; then
  echo "the testbench $bench reports no parameters (+params)"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "testbench ${params#PARAMS }"
sizes=$(echo "$params" | awk '{
  for (i = 2; i <= NF; i++) { split($i, kv, "="); p[kv[1]] = kv[2] }
  printf "ITCM_BYTES=%d DTCM_WORDS=%d DTCM_BANKS=%d ICACHE_KB=%d IRQ_LINES=%d",
    p["ITCM_KB"] * 1024, p["DTCM_KB"] * 512, p["DTCM_BANKS"], p["ICACHE_KB"], p["IRQ_LINES"] }')
shopt -s nullglob
cases=()
read -r -a patterns <<<"${CASES:-*}"
for pattern in "${patterns[@]}"; do
  cases+=("$case_dir"/$pattern.s)
done
if ((${#cases[@]} == 0)); then
  echo "no programs in $case_dir"
  echo "0 passed, 1 failed"
  exit 1
fi

# ASSEMBLY
# One interpreter assembles a batch of programs, because starting Python costs more than
# assembling. A program that does not assemble has no image, and its log holds the error.
# A program is left out (NAME.skip holds the reason) when it uses TCM addresses that the top has
# at its default parameters and this build has not: when its image puts a program byte or a data
# word there, or when an .equ value, an absolute operand, an lda address or a constant loaded
# into r0 to r7, sp, ssp, c, bsa or bsac (also through the register window) is such a DTCM
# address, or a constant loaded into vbr such an ITCM address. Bytes past the default ITCM are a
# program's own fetch faults and stay.
assemble_batch() {
  python3 - "$out" "$sizes" "$@" <<'EOF'
import contextlib
import os
import re
import sys

sys.path.insert(0, "dv/asm")
import hiias  # noqa: E402

ABSOLUTE = re.compile(r"\*\(\s*#?([^)]+)\)")
LDA = re.compile(r"\blda\s+\w+\s*,\s*#(.+?)(?:\|\||$)")
POINTER = re.compile(r"\bld\s+#(.+?),\s*(r[0-7]|sp|ssp|c|bsac|bsa[0-7]|vbr)\s*(?:\|\||$)")
WINDOW_STORE = re.compile(r"\bst\s+#(.+?),\s*\*\(\s*#?([^)]+)\)")
# low halves of r0 to r7, c, sp, ssp, bsa0 to bsa7 and bsac in the register window, and of vbr
POINTER_WORDS = {0x8000 + 2 * index for index in list(range(8, 19)) + list(range(0x30, 0x39))}
VBR_WORD = 0x8000 + 2 * 0x29


def misfit(assembler, image, source, sizes):
    itcm, dtcm = sizes["ITCM_BYTES"], sizes["DTCM_WORDS"]
    itcm_top, dtcm_top = hiias.TOP_SIZES["ITCM_BYTES"], hiias.TOP_SIZES["DTCM_WORDS"]
    for line in image.splitlines():
        fields = line.split()
        first = int(fields[0][1:], 16)
        last = first + len(fields) - 2
        if fields[0][0] == "@" and max(first, itcm) <= min(last, itcm_top - 1):
            return "program bytes at %06x past the ITCM" % max(first, itcm)
        if fields[0][0] == "D" and max(first, dtcm) <= min(last, dtcm_top - 1):
            return "data words at %04x past the DTCM" % max(first, dtcm)
    for name in assembler.equs:
        value = assembler.lookup(name, True)
        if name not in hiias.TOP_SIZES and dtcm <= value < dtcm_top:
            return ".equ %s is %04x, past the DTCM" % (name, value)
    for line in source.splitlines():
        code = line.split(";", 1)[0]
        found = [(m.group(1), "data") for m in ABSOLUTE.finditer(code)]
        found += [(m.group(1), "data") for m in LDA.finditer(code)]
        found += [(m.group(1), "program" if m.group(2) == "vbr" else "data")
                  for m in POINTER.finditer(code)]
        for match in WINDOW_STORE.finditer(code):
            try:
                target = assembler.evaluate(match.group(2), True)
            except hiias.AsmError:
                continue
            if target in POINTER_WORDS:
                found.append((match.group(1), "data"))
            elif target == VBR_WORD:
                found.append((match.group(1), "program"))
        for expr, space in found:
            try:
                value = assembler.evaluate(expr, True) & 0xFFFFFF
            except hiias.AsmError:
                continue
            if space == "data" and dtcm <= value < dtcm_top:
                return "address %04x past the DTCM in '%s'" % (value, code.strip())
            if space == "program" and itcm <= value < itcm_top:
                return "vbr %06x past the ITCM in '%s'" % (value, code.strip())
    return ""


out = sys.argv[1]
sizes = {key: int(value) for key, value in (item.split("=") for item in sys.argv[2].split())}
for source in sys.argv[3:]:
    name = os.path.splitext(os.path.basename(source))[0]
    stem = os.path.join(out, name)
    with open(stem + ".log", "w", encoding="utf-8") as log:
        with contextlib.redirect_stdout(log), contextlib.redirect_stderr(log):
            try:
                with open(source, encoding="utf-8") as handle:
                    text = handle.read()
                assembler, image = hiias.assemble(text, source, sizes)
                with open(stem + ".img", "w", encoding="utf-8") as handle:
                    handle.write(image)
                with open(stem + ".lst", "w", encoding="utf-8") as handle:
                    handle.write(assembler.listing())
                reason = misfit(assembler, image, text, sizes)
                if reason:
                    with open(stem + ".skip", "w", encoding="utf-8") as handle:
                        handle.write(reason + "\n")
            except hiias.AsmError as exc:
                print(exc)
            except Exception as exc:  # a crash is reported as that program's error
                print("assembler crashed: %r" % exc)
EOF
}

export out sizes
export -f assemble_batch
printf '%s\0' "${cases[@]}" | xargs -0 -n 16 -P "$run_jobs" bash -c 'assemble_batch "$@"' batch

# ONE RUN
# Writes OUT/NAME.result with the verdict and detail. Under FAIL_FAST a failure that is not
# a known issue returns 255, which makes xargs start no further runs.
run_one() {
  local name="$1" kind="$2"
  local log="$out/$name.log" image="$out/$name.img" code=0 verdict detail reason
  local coverage=() program="$1" seed_args=()

  if [[ "$kind" == seed:* ]]; then
    program="${name%_s*}"
    image="$out/$program.img"
    seed_args=("+seed=${kind#seed:}")
    [[ -f "$image" ]] || cp "$out/$program.log" "$log" 2>/dev/null
  fi

  if [[ -n "${COVERAGE_DIR:-}" ]]; then
    coverage=("+verilator+coverage+file+$COVERAGE_DIR/top-$name.part")
  fi

  if [[ -f "$out/$program.skip" ]]; then
    printf 'SKIP left out at this build, %s\n' "$(cat "$out/$program.skip")" >"$out/$name.result"
    return 0
  fi
  if [[ "$kind" == random ]]; then
    timeout "$run_timeout" "$bench" +random="$random_packets" +seed="${name#random_}" "${coverage[@]}" \
      "${plusargs[@]}" >"$log" 2>&1 || code=$?
  elif [[ "$kind" == random_ext ]]; then
    timeout "$run_timeout" "$bench" +random="$random_packets" +random_ext +seed="${name#random_ext_}" \
      "${coverage[@]}" "${plusargs[@]}" >"$log" 2>&1 || code=$?
  elif [[ -f "$image" ]]; then
    timeout "$run_timeout" "$bench" +prog="$image" "${seed_args[@]}" "${coverage[@]}" "${plusargs[@]}" \
      >>"$log" 2>&1 || code=$?
  else
    code=assembler
  fi
  if [[ -n "${COVERAGE_DIR:-}" && -f "$COVERAGE_DIR/top-$name.part" ]]; then
    mv "$COVERAGE_DIR/top-$name.part" "$COVERAGE_DIR/top-$name.dat"
    dv/coverage/fold.sh "$COVERAGE_DIR" top
  fi

  if [[ "$code" == 0 ]] && grep -qx "1 passed, 0 failed" "$log"; then
    verdict=PASS
    detail=$(grep -m1 '^PASS ' "$log" | sed 's/^PASS [^:]*: //')
  elif [[ "$code" == assembler ]]; then
    verdict=FAIL
    detail="assembler error"
  else
    verdict=FAIL
    detail=$(grep -m1 -E '^(MISMATCH|FAIL)|Assertion failed' "$log" || echo "exit code $code, no verdict")
  fi

  reason=$(known_reason "$name")
  [[ -n "$reason" ]] || reason=$(known_reason "$program")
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
  if ((${#program_seeds[@]} == 0)); then
    names+=("$(basename "$source" .s)")
    kinds+=(program)
  fi
  for seed in "${program_seeds[@]}"; do
    names+=("$(basename "$source" .s)_s$seed")
    kinds+=("seed:$seed")
  done
done
for ((seed = 1; seed <= random_seeds; seed++)); do
  names+=("random_$seed")
  kinds+=(random)
done
for ((seed = 1; seed <= random_ext_seeds; seed++)); do
  names+=("random_ext_$seed")
  kinds+=(random_ext)
done

export bench random_packets run_timeout known_issues case_group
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
    SKIP) skipped=$((skipped + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done

if ((known > 0)); then
  echo "$known known failing program(s) listed in $known_issues, not counted"
fi
if ((skipped > 0)); then
  echo "$skipped program(s) left out because they do not fit the TCMs of this build, not counted"
fi
echo "$passed passed, $failed failed"
((failed == 0 && passed > 0))
