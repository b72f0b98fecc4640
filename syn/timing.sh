#!/usr/bin/env bash
set -euo pipefail

# The argument is the build folder of make synth. The synthesized netlist of
# the whole block is timed at the slow corner with ideal clocks.
root=$(cd "$(dirname "$0")/.." && pwd)
build=$(cd "${1:-$root/build}" && pwd)
results="$build/orfs/results/asap7/sgn_top/base"
stat="$build/orfs/reports/asap7/sgn_top/base/synth_stat.txt"
netlist="$results/1_2_yosys.v"

if [ -z "${FLOW_HOME:-}" ]; then
  echo "timing: FLOW_HOME is not set"
  exit 1
fi
command -v sta > /dev/null || { echo "timing: sta is not on PATH"; exit 1; }
[ -f "$netlist" ] || { echo "timing: no netlist at $netlist, run make synth first"; exit 1; }

# STATIC TIMING
libs=$(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$build/orfs" \
  REPO_ROOT="$root" -s print-LIB_FILES | sed -n 's/^LIB_FILES: *//p')
[ -n "$libs" ] || { echo "timing: no liberty file for the WC corner"; exit 1; }
mkdir -p "$build/timing"
log="$build/timing/sta.log"
SGN_LIBS="$libs" SGN_NETLIST="$netlist" SGN_SDC="$root/syn/constraint.sdc" \
  sta -no_splash -exit "$root/syn/sta.tcl" > "$log" 2>&1 \
  || { tail -40 "$log"; echo "timing: sta failed, see $log"; exit 1; }

# RESULT
bash "$root/syn/synth_report.sh" "$stat"
proc=$(sed -n 's/^worst setup slack clk //p' "$log")
sample=$(sed -n 's/^worst setup slack fe_clk //p' "$log")
flops=$(sed -n 's/^worst setup slack flip-flops //p' "$log")
number='^-?[0-9]+(\.[0-9]+)?$'
if ! [[ $proc =~ $number && $sample =~ $number && $flops =~ $number ]]; then
  echo "timing: a clock or the flip-flops have no timed path or no slack, see $log"
  exit 1
fi
echo "timing (synth, WC, ideal clocks): worst setup slack ${proc} ps at 368.28 MHz (clk)," \
  "${sample} ps at 61.38 MHz (fe_clk), ${flops} ps into flip-flops"

# Both directions of the crossing must have paths, every one of them under
# the max delay and into the FIFO synchronizers or the conditioner.
crossing=()
for direction in "fe_clk clk" "clk fe_clk"; do
  read -r paths bounded stray worst < <(sed -n "s/^crossing $direction paths \([0-9]*\) bounded \([0-9]*\) stray \([0-9]*\) worst \(.*\)$/\1 \2 \3 \4/p" "$log") || true
  if [ -z "${paths:-}" ] || [ "$paths" = 0 ] || ! [[ $worst =~ $number ]]; then
    echo "timing: no timed crossing path from ${direction% *} to ${direction#* }, see $log"
    exit 1
  fi
  if [ "$bounded" != "$paths" ] || [ "$stray" != 0 ]; then
    echo "timing: $((paths - bounded)) crossing paths from ${direction% *} to ${direction#* } outside" \
      "the max delay and $stray ending outside the FIFO, see $log"
    exit 1
  fi
  crossing+=("$worst" "$paths")
  unset paths bounded stray worst
done
echo "timing (synth, WC, ideal clocks): clock crossing under the 2715 ps max delay, worst slack" \
  "${crossing[0]} ps over ${crossing[1]} endpoints from fe_clk to clk and ${crossing[2]} ps over" \
  "${crossing[3]} endpoints from clk to fe_clk"
awk -v proc="$proc" -v sample="$sample" -v forward="${crossing[0]}" -v backward="${crossing[2]}" \
  'BEGIN { exit !(proc >= 0 && sample >= 0 && forward >= 0 && backward >= 0) }' || {
  echo "timing: negative slack"
  exit 1
}
