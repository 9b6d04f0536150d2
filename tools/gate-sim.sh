#!/usr/bin/env bash
# Run a testbench on synthesized netlists in Poppy with the ASAP7 cell models
#
# usage: gate-sim.sh OUTDIR TOP FILES...
# Cells are functional only (-nospecify) and every register starts at X.
set -euo pipefail
out=$1
top=$2
shift 2
mkdir -p "$out"

cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
args=(sim --top "$top" --seed 1 --cache "$out/cache" -nospecify --timescale 1ps/1ps)
for model in "$cells"/asap7sc7p5t_*_RVT_*.v "$cells"/empty.v; do
  args+=(-v "$model")
done

poppy "${args[@]}" "$@" 2>&1 | tee "$out/log"
