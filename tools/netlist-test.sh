#!/usr/bin/env bash
# Top-level scenario on the synthesized netlist of the whole design
#
# usage: netlist-test.sh OUTDIR [SCENARIO] [EVENTS]
# NETLIST names a netlist of rbt_top; without it the design is synthesized into OUTDIR/synth
# (about 15 GB). Cells run from the kit's functional models, every register starting at X.
set -euo pipefail
out=$1
scenario=${2:-target_rated}
events=${3:-20}
watchdog_us=${WATCHDOG_US:-3000}
mkdir -p "$out"
start=$(date +%s)

# Synthesize the whole design unless a netlist is given
netlist=${NETLIST:-}
if [ -z "$netlist" ]; then
  echo "netlist test: synthesizing rbt_top"
  UNIT_STAGES=0 tools/unit-synth.sh rbt_top "$out/synth"
  netlist=$out/synth/synth.v
fi
[ -s "$netlist" ] || {
  echo "netlist test: netlist $netlist is missing"
  exit 1
}
echo "netlist test: $netlist, $(grep -c '_ASAP7_75t_' "$netlist") cells"

# Rename the top so the testbench's wrapper can take its place
sed -E 's/^module rbt_top\(/module rbt_top_netlist(/' "$netlist" >"$out/rbt_top_netlist.v"
[ "$(grep -c '^module rbt_top_netlist(' "$out/rbt_top_netlist.v")" -eq 1 ] || {
  echo "netlist test: no module rbt_top in $netlist"
  exit 1
}

# Run the scenario; the simulator exits 1 on an error or a failed assertion
echo "netlist test: scenario $scenario, $events events"
status=0
tools/gate-sim.sh "$out/sim" tb_top -F dv/gate/rbt_gate_top.f "$out/rbt_top_netlist.v" \
  "+scenario=$scenario" "+events=$events" "+watchdog_us=$watchdog_us" >/dev/null || status=$?
log=$out/sim/log
grep -E 'reset check|^TARGET|^PASS|^FAIL|check failed' "$log" | head -n 20 || true
grep -q "^PASS $scenario" "$log" || status=1
grep -q 'reset check: .* core edges checked, reset left' "$log" || status=1
if grep -qE 'reset check: (a control|stream data|APB read data)' "$log"; then
  status=1
fi
wall=$(($(date +%s) - start))
if [ "$status" -eq 0 ]; then
  echo "netlist test: passed in $wall s"
else
  echo "netlist test: FAILED in $wall s, see $log"
fi
exit "$status"
