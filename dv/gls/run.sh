#!/usr/bin/env bash
# Usage: dv/gls/run.sh BUILD TOP_BIN TEST RUN_US SEED NETLIST MAX_CYCLES
set -euo pipefail

build=$1
top_bin=$2
test_name=$3
run_us=$4
seed=$5
netlist=$6
max_cycles=$7
out=$build/gls

fail() {
  echo "gls: $*"
  echo "0 passed, 1 failed"
  exit 1
}

# INPUTS
[ -f "$netlist" ] || fail "no netlist at $netlist (make synth writes it)"
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
stdcell=$FLOW_HOME/platforms/asap7/verilog/stdcell
cells=$(ls "$stdcell"/*RVT*.v "$stdcell"/empty.v 2> /dev/null) || fail "no ASAP7 cell models in $stdcell"
macros=$(sed -e 's|//.*||' dv/macros/macros.f | grep -v '^ *$')
rm -rf "$out"
mkdir -p "$out/rtl"

# RTL RUN WITH THE PORT TRACE
# The trace counts only if the test passes on the RTL.
"$top_bin" +verilator+rand+reset+2 +verilator+seed+"$seed" +test="$test_name" +run_us="$run_us" \
  +out="$out/rtl" +port_trace="$out/ports.trace" > "$out/rtl/sim.log" 2>&1 \
  || { tail -20 "$out/rtl/sim.log"; fail "test $test_name failed on the RTL, no trace to replay"; }
grep -Eq '^[1-9][0-9]* passed, 0 failed' "$out/rtl/sim.log" \
  || fail "test $test_name did not pass on the RTL, see $out/rtl/sim.log"
echo "gls: RTL run of $test_name passed, $(grep -c '^O ' "$out/ports.trace") processing cycles traced"

# NETLIST REPLAY
# The cell models carry specify blocks that Icarus reports and ignores.
iverilog -g2012 -s tb_gls -o "$out/tb_gls.vvp" $cells $macros "$netlist" dv/gls/tb_gls.v \
  > "$out/iverilog.log" 2>&1 || { grep -v 'sorry: ifnone' "$out/iverilog.log" | head -20; fail "netlist does not compile"; }
vvp -n "$out/tb_gls.vvp" +trace="$out/ports.trace" +max_cycles="$max_cycles" 2>&1 | tee "$out/replay.log"
