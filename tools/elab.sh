#!/usr/bin/env bash
# Elaborate a build in gatesyn and refuse latches, loops, undriven and multiply driven nets
#
# usage: elab.sh TOP FILELIST OUTDIR
set -euo pipefail

top=$1
filelist=$2
out=$3
mkdir -p "$out"

# Collect the macro port declarations the RAM wrapper instantiates
ours=()
for model in dv/models/*.sv; do
  [ -e "$model" ] && ours+=(--ours "$model")
done

echo "elab: $top from $filelist"
gatesyn lint --top "$top" --rules chip --no-latches --check-all \
  "${ours[@]}" -F "$filelist" >"$out/elab.log" 2>&1 || {
  cat "$out/elab.log"
  echo "elab: FAILED"
  exit 1
}
tail -n 5 "$out/elab.log"
echo "elab: passed"
