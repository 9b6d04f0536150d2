#!/usr/bin/env bash
# Run one testbench in Poppy
#
# usage: run-test.sh NAME FILELIST TOP SEED DUT_MODULE [plusargs...]
# DUT_MODULE starts from a random two-state initial state; '-' keeps plain X.
set -euo pipefail

name=$1
filelist=$2
top=$3
seed=$4
dut=$5
shift 5

build=${BUILD_DIR:-build}/sim/$name
mkdir -p "$build"

# Build the argument list
args=(sim -F "$filelist" --top "$top" --seed "$seed" --cache "$build/cache")
if [ "$dut" != "-" ]; then
  args+=("--two-state=random:$seed" --two-state-module "$dut")
fi

poppy "${args[@]}" "$@" >"$build/log" 2>&1
