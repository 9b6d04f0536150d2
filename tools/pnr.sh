#!/usr/bin/env bash
# Lay out units with gatesyn and laypnr under the stock flow, then report them
#
# usage: pnr.sh BUILD_DIR UNIT..
set -euo pipefail
build=$(realpath -m "$1")
shift
config=$PWD/syn/pnr/config.mk
jobs=${PNR_JOBS:-1}
cores=${NUM_CORES:-3}
laypnr=$(command -v laypnr)

# Synthesize one unit, then place and route it from the netlist
run_unit() {
  local unit=$1
  local work=$build/pnr/$unit
  local results=$work/results/asap7/$unit/base
  local logs=$work/logs/asap7/$unit/base
  local netlist=$work/gatesyn/$unit.v
  local flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" UNIT="$unit"
    WORK_HOME="$work" NUM_CORES="$cores" OPENROAD_EXE="$laypnr" SYNTH_NETLIST_FILES="$netlist")
  rm -rf "$work"
  mkdir -p "$work/gatesyn" "$results" "$logs"
  echo "pnr: $unit synthesis"
  "${flow[@]}" -f tools/pnr-synth.mk gatesyn-netlist > "$work/gatesyn/gatesyn.log" 2>&1 || {
    echo "pnr: $unit synthesis failed, see $work/gatesyn/gatesyn.log"
    return 1
  }

  # The netlist and constraints stand in for the flow's own synthesis step
  cp "$netlist" "$results/1_2_yosys.v"
  cp syn/pnr/rbt_pnr.sdc "$results/1_2_yosys.sdc"
  echo "pnr: $unit layout"
  "${flow[@]}" -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish \
    > "$work/flow.log" 2>&1 || {
    echo "pnr: $unit layout failed, see $work/flow.log"
    return 1
  }

  # Check the routed wiring by metal
  local reports=$work/reports/asap7/$unit/base
  rm -f "$reports/6_wiring.rpt"
  ODB=$results/6_final.odb METRICS=$logs/5_2_route.json REPORT=$reports/6_wiring.rpt \
    "$laypnr" -exit -no_splash tools/wiring-check.tcl > "$work/wiring.log" 2>&1 || {
    echo "pnr: $unit wiring check failed, see $work/wiring.log"
    return 1
  }
  echo "pnr: $unit done"
}

export -f run_unit
export build config cores laypnr
status=0
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_unit {}' || status=1
python3 syn/pnr/report_units.py "$build/pnr" "$@" || status=1
exit $status
