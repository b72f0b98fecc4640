#!/usr/bin/env bash
set -euo pipefail

# Usage: syn/pnr.sh BUILD JOBS UNIT...
# Lays out each unit alone from syn/config.mk and syn/constraint.sdc, up to
# JOBS at a time, and checks every layout with syn/signoff_check.py. Fails if
# any unit fails its flow or a sign-off check.
#
# A parent, a unit with blocks in syn/config.mk, is laid out after every
# block it has among the given units, and only if each of its blocks has a
# passing layout in BUILD, from this run or an earlier one. The abstract of a
# block (its LEF and one timing model per corner) is written from its final
# layout.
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
# detailed router takes memory for every thread it starts. NUM_CORES, if
# set, is the number of cores to share out instead of the machine's.
cores=$((${NUM_CORES:-$(nproc)} / jobs))
[ "$cores" -ge 1 ] || cores=1

# ONE UNIT
orfs() {
  local unit=$1
  shift
  make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$build/$unit/orfs" \
    REPO_ROOT="$root" SGN_UNIT="$unit" SGN_PNR=1 SGN_PNR_BUILD="$build" NUM_CORES="$cores" "$@"
}

blocks_of() {
  printf 'sgn-blocks:\n\t@echo $(SGN_BLOCKS)\n' \
    | make -s --no-print-directory -f "$root/syn/config.mk" -f - REPO_ROOT="$root" \
      SGN_UNIT="$1" SGN_PNR=1 SGN_PNR_BUILD="$build" sgn-blocks
}

passed() {
  grep -q "^$1: pass," "$build/$1/result" 2> /dev/null
}

# The abstract is written by do-generate_abstract from the final layout as it
# stands. The generate_abstract target would first remake every stage older
# than a source file, which lays out again a block kept from an earlier run.
abstract() {
  local unit=$1
  local results="$build/$unit/orfs/results/asap7/$unit/base"
  local views=("$results/$unit.lef" "$results/${unit}_WC.lib" "$results/${unit}_BC.lib")
  local view current=1
  for view in "${views[@]}"; do
    [ -s "$view" ] && [ "$view" -nt "$results/6_final.odb" ] || current=0
  done
  [ "$current" -eq 1 ] && return 0
  rm -f "${views[@]}"
  orfs "$unit" do-generate_abstract > "$build/$unit/abstract.log" 2>&1 || return 1
  for view in "${views[@]}"; do
    [ -s "$view" ] || return 1
  done
}

layout() {
  local unit=$1
  local work="$build/$unit"
  local logs="$work/orfs/logs/asap7/$unit/base"
  local stat="$work/orfs/reports/asap7/$unit/base/synth_stat.txt"
  local block
  rm -rf "$work"
  mkdir -p "$work"
  for block in $(blocks_of "$unit"); do
    if ! passed "$block"; then
      echo "$unit: block $block has no passing layout in $build" > "$work/result"
      return 0
    fi
    if ! abstract "$block"; then
      echo "$unit: no abstract of block $block, see $build/$block/abstract.log" > "$work/result"
      return 0
    fi
  done
  if ! orfs "$unit" finish > "$work/flow.log" 2>&1; then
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
export -f orfs blocks_of passed abstract layout
export root build python cores

# ORDER
# Each round lays out the units none of whose blocks is still waiting.
declare -A blocks
for unit in "$@"; do
  blocks[$unit]=$(blocks_of "$unit")
done
waiting=("$@")
while [ ${#waiting[@]} -gt 0 ]; do
  ready=()
  later=()
  for unit in "${waiting[@]}"; do
    held=0
    for block in ${blocks[$unit]}; do
      [[ " ${waiting[*]} " == *" $block "* ]] && held=1
    done
    if [ "$held" -eq 1 ]; then
      later+=("$unit")
    else
      ready+=("$unit")
    fi
  done
  if [ ${#ready[@]} -eq 0 ]; then
    echo "pnr: the blocks of ${later[*]} form a loop"
    exit 1
  fi
  printf '%s\n' "${ready[@]}" | xargs -P "$jobs" -I{} bash -c 'layout "$1"' _ {}
  waiting=(${later[@]+"${later[@]}"})
done

# SUMMARY
failed=0
for unit in "$@"; do
  if [ ! -f "$build/$unit/result" ]; then
    echo "$unit: no result"
    failed=$((failed + 1))
    continue
  fi
  cat "$build/$unit/result"
  passed "$unit" || failed=$((failed + 1))
done
echo "pnr: $(($# - failed)) of $# units passed"
[ "$failed" -eq 0 ]
