#!/usr/bin/env bash
set -euo pipefail

# Usage: syn/pnr.sh BUILD JOBS UNIT...
# Lays out each unit alone from syn/config.mk and syn/constraint.sdc, up to
# JOBS at a time, and checks every layout with syn/signoff_check.py. Fails if
# any unit fails its flow or a sign-off check.
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$1"
build=$(cd "$1" && pwd)
jobs=$2
shift 2
[ $# -gt 0 ] || { echo "pnr: no unit given"; exit 1; }

if [ -z "${FLOW_HOME:-}" ]; then
  echo "pnr: FLOW_HOME is not set"
  exit 1
fi
for tool in openroad yosys; do
  command -v "$tool" > /dev/null || { echo "pnr: $tool is not on PATH"; exit 1; }
done
python=${PYTHON:-python3}

# The cores are shared out among the units that run at once, because the
# detailed router takes memory for every thread it starts.
cores=$(($(nproc) / jobs))
[ "$cores" -ge 1 ] || cores=1

# ONE UNIT
layout() {
  local unit=$1
  local work="$build/$unit"
  local orfs=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work/orfs"
    REPO_ROOT="$root" SGN_UNIT="$unit" SGN_PNR=1 NUM_CORES="$cores")
  local logs="$work/orfs/logs/asap7/$unit/base"
  local stat="$work/orfs/reports/asap7/$unit/base/synth_stat.txt"
  rm -rf "$work"
  mkdir -p "$work"
  if ! "${orfs[@]}" finish > "$work/flow.log" 2>&1; then
    echo "$unit: flow failed, see $work/flow.log: $(grep -m1 -E '^\[ERROR|^Error' "$work/flow.log" || tail -1 "$work/flow.log")" \
      > "$work/result"
    return 0
  fi
  local cells
  cells=$(awk '$NF == "cells" { print $1; exit }' "$stat" 2> /dev/null || true)
  if "$python" "$root/syn/signoff_check.py" "$logs" > "$work/signoff.log" 2>&1; then
    echo "$unit: pass, ${cells:-unknown} cells after synthesis" > "$work/result"
  else
    echo "$unit: sign-off failed, see $work/signoff.log: $(grep -E 'FAIL' "$work/signoff.log" | tr '\n' ' ')" \
      > "$work/result"
  fi
}
export -f layout
export root build python cores

printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'layout "$1"' _ {}

# SUMMARY
failed=0
for unit in "$@"; do
  if [ ! -f "$build/$unit/result" ]; then
    echo "$unit: no result"
    failed=$((failed + 1))
    continue
  fi
  cat "$build/$unit/result"
  grep -q "^$unit: pass," "$build/$unit/result" || failed=$((failed + 1))
done
echo "pnr: $(($# - failed)) of $# units passed"
[ "$failed" -eq 0 ]
