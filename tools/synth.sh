#!/usr/bin/env bash
# Synthesize a build with gatesyn
#
# usage: synth.sh TOP FILELIST OUTDIR
set -euo pipefail
top=$1
filelist=$2
out=$3
mkdir -p "$out"
gatesyn tools/synth.tcl "$top" "$filelist" "${SDC:-syn/rbt_top.sdc}" "$out" 2>&1 | tee "$out/synth.log"
