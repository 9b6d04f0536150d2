#!/usr/bin/env bash
# Top-level scenario on synthesized netlists
#
# usage: netlist-test.sh OUTDIR [SCENARIO] [EVENTS]
# By default group 0 and every shared unit are synthesized alone and run as netlists in the RTL
# top level, and the other seven groups stay RTL (NETLIST_UNITS lists the units). NETLIST names a
# netlist of the whole design instead. Cells run from the kit's functional models, every
# register starting at X.
set -euo pipefail
out=$1
scenario=${2:-target_rated}
events=${3:-100}
watchdog_us=${WATCHDOG_US:-3000}
units=${NETLIST_UNITS:-rbt_group rbt_reset_ctrl rbt_time_base rbt_trigger_unit rbt_event_builder rbt_readout rbt_throttle rbt_regs}
mkdir -p "$out"
start=$(date +%s)
plusargs=("+scenario=$scenario" "+events=$events" "+watchdog_us=$watchdog_us")

if [ -n "${NETLIST:-}" ]; then
  # Whole design: the wrapper takes the top's name and the netlist is renamed
  [ -s "$NETLIST" ] || {
    echo "netlist test: netlist $NETLIST is missing"
    exit 1
  }
  echo "netlist test: whole design from $NETLIST, $(grep -c '_ASAP7_75t_' "$NETLIST") cells"
  sed -E 's/^module rbt_top\(/module rbt_top_netlist(/' "$NETLIST" >"$out/rbt_top_netlist.v"
  [ "$(grep -c '^module rbt_top_netlist(' "$out/rbt_top_netlist.v")" -eq 1 ] || {
    echo "netlist test: no module rbt_top in $NETLIST"
    exit 1
  }
  top=tb_top
  sources=(-F dv/gate/rbt_gate_top.f "$out/rbt_top_netlist.v")
else
  # Units: synthesize each alone, then wrap it to take the place of its RTL
  pairs=()
  cells=0
  for unit in $units; do
    UNIT_STAGES=0 tools/unit-synth.sh "$unit" "$out/units/$unit"
    pairs+=("$unit=$out/units/$unit/synth.v")
    cells=$((cells + $(grep -c '_ASAP7_75t_' "$out/units/$unit/synth.v")))
  done
  python3 dv/gate/netlist_wrappers.py "$out/netlists.sv" "$out/config.sv" "${pairs[@]}"
  echo "netlist test: $cells cells in the netlists of $units"
  top=rbt_gate_mixed
  sources=(-work rtllib -F dv/gate/rbt_gate_netlist.f -F dv/top/top.f dv/gate/rbt_gate_reset_check.sv "$out/config.sv"
    -work gatelib dv/gate/rbt_gate_stand_ins.sv "$out/netlists.sv")
fi

# Run the scenario; the simulator exits 1 on an error or a failed assertion
echo "netlist test: scenario $scenario, $events events"
status=0
tools/gate-sim.sh "$out/sim" "$top" "${sources[@]}" "${plusargs[@]}" >/dev/null || status=$?
log=$out/sim/log
grep -E 'reset check|^TARGET|^PASS|^FAIL|check failed|rror' "$log" | head -n 30 || true
tail -n 1 "$log"
grep -q "^PASS $scenario" "$log" || status=1
grep -q 'reset check: .* core edges checked, reset left' "$log" || status=1
if grep -qE 'reset check: (a control|stream data|APB read data|the reset was never)' "$log"; then
  status=1
fi
wall=$(($(date +%s) - start))
if [ "$status" -eq 0 ]; then
  echo "netlist test: passed in $wall s"
else
  echo "netlist test: FAILED in $wall s, see $log"
fi
exit "$status"
