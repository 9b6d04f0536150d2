#!/usr/bin/env bash
# Synthesize a build with gatesyn and check that no triplicated copy was merged
#
# usage: synth.sh TOP FILELIST OUTDIR
set -euo pipefail
top=$1
filelist=$2
out=$3
mkdir -p "$out"

# The whole design is placed roughly in its floorplan
floorplan=""
if [ "$top" = rbt_top ]; then
  floorplan=$out/rbt_top.def
  python3 syn/rbt_top_floorplan.py "$(dirname "$filelist")" >"$floorplan"
fi
sdc=${SDC:-syn/rbt_top.sdc}
gatesyn tools/synth.tcl "$top" "$filelist" "$sdc" "$out" "$floorplan" 2>&1 |
  tee "$out/synth.log"

# Every constraint must have been applied
if grep -E '\[SDC-[0-9]+\]' "$out/synth.log"; then
  echo "synth: a constraint was refused or did not apply"
  exit 1
fi

# Every copy of a triplicated register must keep a flip-flop of its own
[ -s "$out/removed.txt" ] || {
  echo "synth: no register report"
  exit 1
}
copies=$(grep -cE 'copy[012]_q' "$out/removed.txt" || true)
merged=$(grep -E 'copy[012]_q' "$out/removed.txt" | grep -cw spare || true)
echo "synth: $copies triplicated register bits, $merged merged"

# Every clock must be timed, and met in the tool's own timing
slack=$(awk '$1 == "worst" && $2 == "slack" { print $3; exit }' "$out/synth.log")
[[ "$slack" =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || {
  echo "synth: no worst slack in the log (${slack:-missing})"
  exit 1
}
for clock in $(awk '$1 == "create_clock" { for (i = 2; i < NF; i++) if ($i == "-name") print $(i + 1) }' "$sdc"); do
  grep -A1 "^worst endpoints captured by $clock\$" "$out/synth.log" | grep -q '^Endpoint ' || {
    echo "synth: no endpoint captured by $clock"
    exit 1
  }
done
met=$(awk -v s="$slack" 'BEGIN { print (s + 0 >= 0) ? 1 : 0 }')
echo "synth: worst setup slack $slack ps"

# The estimate of the layout must meet the clocks as well
estimate=$(grep -m1 -oE '\[FLOW-040\].*the clock of [0-9]+ ps is (met|missed)[^,]*' "$out/synth.log" || true)
[ -n "$estimate" ] || {
  echo "synth: no layout estimate in the log"
  exit 1
}
echo "synth: layout estimate: ${estimate#*ps is }"
estimate_met=0
case "$estimate" in *" is met"*) estimate_met=1 ;; esac
[ "$copies" -gt 0 ] && [ "$merged" -eq 0 ] && [ "$met" -eq 1 ] && [ "$estimate_met" -eq 1 ]
