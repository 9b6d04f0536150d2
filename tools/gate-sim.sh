#!/usr/bin/env bash
# Run a testbench on synthesized netlists in Poppy with the ASAP7 cell models
#
# usage: gate-sim.sh OUTDIR TOP FILES...
# Cells are functional only (-nospecify) and every register starts at X. GATE_SIM_THREADS caps
# the threads of the build and the run (2 unless given).
set -euo pipefail
out=$1
top=$2
shift 2
mkdir -p "$out"

cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
threads=${GATE_SIM_THREADS:-2}
args=(sim --top "$top" --seed 1 --cache "$out/cache" -nospecify --timescale 1ps/1ps
  --threads "$threads" --build-threads "$threads")
for model in "$cells"/asap7sc7p5t_*_RVT_*.v "$cells"/empty.v; do
  args+=(-v "$model")
done

start=$(date +%s)
status=0
poppy "${args[@]}" "$@" >"$out/log" 2>&1 || status=$?
cat "$out/log"
echo "gate simulation: $top ended with status $status after $(($(date +%s) - start)) s" | tee -a "$out/log"
exit "$status"
