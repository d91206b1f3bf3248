#!/usr/bin/env bash
# Usage: fold.sh FOLDER NAME
# A top-level coverage file is several MB and a campaign makes hundreds, so each run calls
# this once its file FOLDER/NAME-*.dat is complete, and whichever run finds 16 finished files
# folds them into one. The lock lets one run fold at a time, and a run that finds it taken
# leaves the fold to a later run. The counts of a folded file are the sums of its parts.
set -uo pipefail

folder="$1"
name="$2"
(
  flock -n 9 || exit 0
  shopt -s nullglob
  finished=("$folder/$name"-*.dat)
  if ((${#finished[@]} >= 16)); then
    merged=$(mktemp "$folder/$name-XXXXXX.part")
    "${VERILATOR_COVERAGE:-verilator_coverage}" --write "$merged" "${finished[@]}" &&
      rm -f "${finished[@]}" && mv "$merged" "${merged%.part}.dat"
  fi
) 9>"$folder/$name.lock"
