#!/usr/bin/env bash
# Run one testbench in Poppy
#
# usage: run-test.sh NAME FILELIST TOP SEED DUT_MODULE [plusargs...]
# DUT_MODULE starts from a random two-state initial state; '-' keeps plain X. A test runs on
# one thread unless SIM_THREADS says otherwise, because the runs share the cores and extra
# threads cost more processor time than they save.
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
args=(sim -F "$filelist" --top "$top" --seed "$seed" --cache "$build/cache"
  --threads "${SIM_THREADS:-1}" --build-threads "${SIM_THREADS:-1}")
if [ "$dut" != "-" ]; then
  args+=("--two-state=random:$seed" --two-state-module "$dut")
fi

# Keep the head and the last lines of a long log. A failing test can print an error on
# every cycle until its watchdog, gigabytes in a mutant run, and the verdict is the exit
# status, which the filter keeps.
poppy "${args[@]}" "$@" 2>&1 | awk -v limit="${LOG_LIMIT_BYTES:-4000000}" -v keep=400 '
  written < limit { print; written += length($0) + 1; next }
  { dropped++; tail[dropped % keep] = $0 }
  END {
    if (!dropped) exit
    first = dropped > keep ? dropped - keep + 1 : 1
    if (first > 1) print "[" first - 1 " lines of this log left out]"
    for (line = first; line <= dropped; line++) print tail[line % keep]
  }' >"$build/log"
