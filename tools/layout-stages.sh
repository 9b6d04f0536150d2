#!/usr/bin/env bash
# Repeat the layout's synthesis of a unit with its inner stages
#
# usage: layout-stages.sh UNIT OUTDIR
# Runs the layout flow's synthesis step (syn/pnr/config.mk, tools/pnr-synth.mk under LAYOUT_ROOT,
# the repository unless given) into OUTDIR with SYNTH_GATESYN_STAGES set. The same inputs give
# the same netlist, so the stages guide the proof of the routed netlist. The netlist must match
# the one that was laid out byte for byte: LAYOUT_NETLIST where given, otherwise
# LAYOUT_BUILD/pnr/UNIT/gatesyn/UNIT.v where it exists.
set -euo pipefail
unit=$1
out=$(realpath -m "$2")
root=$(realpath "${LAYOUT_ROOT:-.}")
layout_build=${LAYOUT_BUILD:-$root/build}
mkdir -p "$out/gatesyn"

echo "layout stages: $unit"
rm -rf "$out/stages"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" UNIT="$unit" \
  WORK_HOME="$out" NUM_CORES="${UNIT_THREADS:-2}" SYNTH_NETLIST_FILES="$out/gatesyn/$unit.v" \
  SYNTH_GATESYN_STAGES="$out/stages" -f "$root/tools/pnr-synth.mk" gatesyn-netlist \
  >"$out/gatesyn.log" 2>&1 || {
  tail -n 20 "$out/gatesyn.log"
  echo "layout stages: synthesis of $unit FAILED"
  exit 1
}

# The stages must belong to the netlist that was laid out
theirs=${LAYOUT_NETLIST:-$layout_build/pnr/$unit/gatesyn/$unit.v}
if [ -s "$theirs" ]; then
  if cmp -s "$out/gatesyn/$unit.v" "$theirs"; then
    echo "layout stages: netlist identical to $theirs"
  else
    echo "layout stages: netlist differs from $theirs, so its stages do not belong to it"
    exit 1
  fi
elif [ -n "${LAYOUT_NETLIST:-}" ]; then
  echo "layout stages: the laid-out netlist $theirs is missing"
  exit 1
else
  echo "layout stages: no laid-out netlist at $theirs, so the netlist is not compared"
fi
echo "layout stages: $out/stages"
