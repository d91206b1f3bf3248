#!/usr/bin/env bash
# Usage: run_proofs.sh OUT_DIR [NAME...]
# Runs the proofs below (all of them when no name is given) with SymbiYosys, PROOF_JOBS at a
# time, each in OUT_DIR/NAME, and prints each result with its depth, then the pass and fail
# counts. A proof that fails, errors or does not finish within PROOF_TIMEOUT seconds fails.
# A failing proof listed in dv/known_issues.txt as formal/NAME is reported as KNOWN and not
# counted.
set -uo pipefail

out="$1"
shift
here="$(cd "$(dirname "$0")" && pwd)"
known_issues="$here/../known_issues.txt"
export TMPDIR="${TMPDIR:-/tmp}"
export SBY="${SBY:-sby}"
export PROOF_TIMEOUT="${PROOF_TIMEOUT:-600}"
jobs="${PROOF_JOBS:-2}"

# NAME SBY_FILE TASK DEPTH, slowest first. A bounded proof split by the cycle of its checks
# gives its range of cycles (bounded:FIRST-LAST); its parts together check every cycle up to
# the depth of the unsplit proof.
proofs=(
  "restore_flush_15 repeat.sby restore_flush_15 bounded:15-15"
  "dmem_progress_ecc dmem.sby progress_ecc bounded:40"
  "restore_flush_14 repeat.sby restore_flush_14 bounded:14-14"
  "restore_return_12 repeat.sby restore_return_12 bounded:12-12"
  "restore_return_0_10 repeat.sby restore_return_0_10 bounded:0-10"
  "restore_entry_11 repeat.sby restore_entry_11 bounded:11-11"
  "restore_entry_0_10 repeat.sby restore_entry_0_10 bounded:0-10"
  "restore_flush_0_13 repeat.sby restore_flush_0_13 bounded:0-13"
  "restore_entry_12 repeat.sby restore_entry_12 bounded:12-12"
  "restore_return_11 repeat.sby restore_return_11 bounded:11-11"
  "repeat_dispatch repeat.sby dispatch bounded:10"
  "repeat_pfu repeat.sby pfu bounded:12"
  "restore_mispredict repeat.sby restore_mispredict bounded:13"
  "restore_covers repeat.sby restore_covers cover:16"
  "arb_banks16 arb.sby banks16 unbounded"
  "arb_banks8 arb.sby banks8 unbounded"
  "repeat_unbounded repeat.sby inductive unbounded"
  "repeat_covers repeat.sby covers cover:14"
  "hazard hazard.sby prove unbounded"
  "hazard_covers hazard.sby covers cover:16"
  "dmem_progress dmem.sby progress bounded:24"
  "dmem_progress_reads dmem.sby progress_reads unbounded"
  "dmem_store_order dmem.sby store_order bounded:24"
  "dmem_responses dmem.sby responses unbounded"
  "dmem_split dmem.sby split unbounded"
  "dmem_covers dmem.sby covers cover:20"
  "dmem_cluster_grants dmem_cluster.sby grants unbounded"
  "dmem_cluster_dma dmem_cluster.sby dma_bound bounded:24"
  "dmem_cluster_rwait dmem_cluster.sby read_wait bounded:14"
  "dmem_cluster_swait dmem_cluster.sby store_wait bounded:14"
  "dmem_cluster_covers dmem_cluster.sby covers cover:16"
  "dbg_order dbg.sby order unbounded"
  "dbg_bounds dbg.sby bounds unbounded"
  "dbg_covers dbg.sby covers cover:24"
  "cluster cluster.sby prove unbounded"
  "cluster_covers cluster.sby covers cover:12"
)

known_reason() {
  [[ -f "$known_issues" ]] || return 0
  awk -v name="formal/$1" '$1 == name { $1 = ""; sub(/^ +/, ""); print; exit }' "$known_issues"
}

run_one() {
  local name file task depth code status what detail seconds start=$SECONDS
  read -r name file task depth <<<"$1"
  (cd "$here" && timeout "$PROOF_TIMEOUT" "$SBY" -f -d "$out/$name" "$file" "$task") \
    >"$out/$name.log" 2>&1
  code=$?
  seconds=$((SECONDS - start))
  status=""
  [[ -f "$out/$name/status" ]] && read -r status _ <"$out/$name/status"
  case "$depth" in
    unbounded) what="unbounded" ;;
    bounded:*-*)
      what="${depth#bounded:}"
      what="bounded, cycles ${what%-*} to ${what#*-}"
      ;;
    bounded:*) what="bounded, depth ${depth#bounded:}" ;;
    cover:*) what="covers within ${depth#cover:} cycles" ;;
  esac
  if [[ "$code" == 0 && "$status" == PASS ]]; then
    printf 'PASS %s, %s s\n' "$what" "$seconds" >"$out/$name.result"
  elif [[ "$code" == 124 ]]; then
    printf 'FAIL %s, not finished in %s s, undecided\n' "$what" "$PROOF_TIMEOUT" \
      >"$out/$name.result"
  else
    detail=$(grep -m1 -o -E '(failed assertion|unreached cover statement) .*' "$out/$name.log")
    printf 'FAIL %s, %s, %s s; %s\n' "$what" "${status:-ERROR}" "$seconds" \
      "${detail:-see $name.log}" >"$out/$name.result"
  fi
}

mkdir -p "$out"
out="$(cd "$out" && pwd)"
export out here
export -f run_one

selected=()
for entry in "${proofs[@]}"; do
  read -r name _ <<<"$entry"
  if (($# == 0)) || [[ " $* " == *" $name "* ]]; then
    rm -f "$out/$name.result"
    selected+=("$entry")
  fi
done
printf '%s\0' "${selected[@]}" | xargs -0 -n 1 -P "$jobs" bash -c 'run_one "$1"' run_one

passed=0
failed=0
known=0
for entry in "${selected[@]}"; do
  read -r name _ <<<"$entry"
  verdict=FAIL
  detail="no result"
  [[ -f "$out/$name.result" ]] && read -r verdict detail <"$out/$name.result"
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
  printf '%-20s %-6s %s\n' "$name" "$verdict" "$detail"
  case "$verdict" in
    PASS | FIXED) passed=$((passed + 1)) ;;
    KNOWN) known=$((known + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done

if ((known > 0)); then
  echo "$known known failing proof(s) listed in dv/known_issues.txt, not counted"
fi
echo "$passed passed, $failed failed"
((failed == 0 && passed > 0))
