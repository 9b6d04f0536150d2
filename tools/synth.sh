#!/usr/bin/env bash
# Synthesize a build with gatesyn and check that no triplicated copy was merged
#
# usage: synth.sh TOP FILELIST OUTDIR
set -euo pipefail
top=$1
filelist=$2
out=$3
mkdir -p "$out"
gatesyn tools/synth.tcl "$top" "$filelist" "${SDC:-syn/rbt_top.sdc}" "$out" 2>&1 | tee "$out/synth.log"

# Every copy of a triplicated register must keep a flip-flop of its own
[ -s "$out/removed.txt" ] || {
  echo "synth: no register report"
  exit 1
}
copies=$(grep -cE 'copy[012]_q' "$out/removed.txt" || true)
merged=$(grep -E 'copy[012]_q' "$out/removed.txt" | grep -cw spare || true)
echo "synth: $copies triplicated register bits, $merged merged"
[ "$copies" -gt 0 ] && [ "$merged" -eq 0 ]
