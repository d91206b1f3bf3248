#!/usr/bin/env bash
# Usage: COVER_BENCH=BINARY COVER_DATA=FOLDER COVER_NAME=NAME cover_bench.sh [PLUSARGS...]
# Stands in for the top-level bench in scripts that run it many times, so that each run of
# the coverage build writes a coverage file of its own, FOLDER/NAME-XXXXXX.dat.
set -euo pipefail

file=$(mktemp "$COVER_DATA/$COVER_NAME-XXXXXX.dat")
exec "$COVER_BENCH" "$@" "+verilator+coverage+file+$file"
