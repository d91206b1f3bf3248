#!/usr/bin/env bash
# Usage: COVER_BENCH=BINARY COVER_DATA=FOLDER COVER_NAME=NAME cover_bench.sh [PLUSARGS...]
# Stands in for the top-level bench in scripts that run it many times, so that each run of
# the coverage build writes a coverage file of its own, FOLDER/NAME-XXXXXX.dat.
set -uo pipefail

# The bench writes into a .part file, renamed once the run has ended, so that a fold never
# reads a file still being written
part=$(mktemp "$COVER_DATA/$COVER_NAME-XXXXXX.part")
code=0
"$COVER_BENCH" "$@" "+verilator+coverage+file+$part" || code=$?
mv "$part" "${part%.part}.dat"
"$(dirname "$0")/fold.sh" "$COVER_DATA" "$COVER_NAME"
exit "$code"
