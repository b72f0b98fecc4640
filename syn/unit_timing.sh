#!/usr/bin/env bash
set -euo pipefail

# Usage: syn/unit_timing.sh UNIT BUILD [STAGE]
# Synthesizes one unit alone at full size from syn/config.mk and times it at
# the slow corner. STAGE "place" also places the netlist and times it with
# placement parasitics.
root=$(cd "$(dirname "$0")/.." && pwd)
unit=$1
mkdir -p "$2"
build=$(cd "$2" && pwd)
stage=${3:-synth}
config="$root/syn/config.mk"

if [ -z "${FLOW_HOME:-}" ]; then
  echo "$unit timing: FLOW_HOME is not set"
  exit 1
fi
if [ "$stage" != synth ] && [ "$stage" != place ]; then
  echo "$unit timing: unknown stage $stage"
  exit 1
fi
command -v sta > /dev/null || { echo "$unit timing: sta is not on PATH"; exit 1; }
command -v openroad > /dev/null || { echo "$unit timing: openroad is not on PATH"; exit 1; }

orfs=(make -C "$FLOW_HOME" DESIGN_CONFIG="$config" WORK_HOME="$build/orfs" REPO_ROOT="$root" SGN_UNIT="$unit")
design=$("${orfs[@]}" -s print-DESIGN_NAME | sed -n 's/^DESIGN_NAME: *//p')
[ -n "$design" ] || { echo "$unit timing: no DESIGN_NAME in $config"; exit 1; }
results="$build/orfs/results/asap7/$design/base"

# SYNTHESIS AND PLACEMENT
"${orfs[@]}" "$stage" > "$build/$stage.log" 2>&1 || {
  tail -40 "$build/$stage.log"
  echo "$unit timing: $stage failed, see $build/$stage.log"
  exit 1
}

# STATIC TIMING
libs=$("${orfs[@]}" -s print-LIB_FILES | sed -n 's/^LIB_FILES: *//p')
[ -n "$libs" ] || { echo "$unit timing: no liberty file for the WC corner"; exit 1; }
export SGN_LIBS="$libs" SGN_SDC="$root/syn/constraint.sdc" SGN_TOP="$design"
log="$build/sta_$stage.log"
if [ "$stage" = synth ]; then
  SGN_NETLIST="$results/1_2_yosys.v" sta -no_splash -exit "$root/syn/unit_sta.tcl" > "$log" 2>&1 \
    || { tail -40 "$log"; echo "$unit timing: sta failed, see $log"; exit 1; }
else
  SGN_ODB="$results/3_place.odb" SGN_RC="$FLOW_HOME/platforms/asap7/setRC.tcl" \
    openroad -no_splash -exit "$root/syn/unit_sta.tcl" > "$log" 2>&1 \
    || { tail -40 "$log"; echo "$unit timing: openroad failed, see $log"; exit 1; }
fi

# RESULT
cells=$(awk '$NF == "cells" { print $1; exit }' "$build/orfs/reports/asap7/$design/base/synth_stat.txt")
worst=$(sed -n 's/^worst slack max //p' "$log")
reg=$(awk '/^Endpoint .*Slack$/ { getline; getline; print $(NF - 1); exit }' "$log")
if [ -z "$cells" ] || [ -z "$worst" ] || [ -z "$reg" ]; then
  echo "$unit timing: cell count or slack missing, see $log"
  exit 1
fi
echo "$unit timing ($stage, WC, ideal clock): $cells cells after synthesis," \
  "worst register-to-register slack $reg ps, worst slack $worst ps"
awk -v slack="$worst" 'BEGIN { exit !(slack >= 0) }' || {
  echo "$unit timing: negative slack"
  exit 1
}
