#!/usr/bin/env bash
# Synthesize one unit with its inner stages and register report
#
# usage: unit-synth.sh UNIT OUTDIR
# Writes OUTDIR/synth.v, OUTDIR/stages and OUTDIR/removed.txt, and reuses them while the RTL,
# the constraints and the parameters (UNIT_PARAMS, name=value words) are unchanged.
# UNIT_STAGES=0 leaves the stages out.
set -euo pipefail

unit=$1
out=$2
filelist=${FILELIST:-rtl/rbt_top.f}
threads=${UNIT_THREADS:-2}
mkdir -p "$out"

params=()
for param in ${UNIT_PARAMS:-}; do
  params+=(-G "$param")
done

stages=()
if [ "${UNIT_STAGES:-1}" != 0 ]; then
  stages=(--stages "$out/stages")
fi

# Choose the constraints by the unit's clock pins
if [ "$unit" = rbt_top ]; then
  sdc=${SDC:-syn/rbt_top.sdc}
elif grep -qE 'input\s+logic\s+clk_fast_i' "rtl/$unit.sv" 2>/dev/null; then
  sdc=${SDC:-syn/rbt_group.sdc}
else
  sdc=${SDC:-syn/rbt_gate_check.sdc}
fi

# Reuse an earlier run of the same settings
settings="$unit $sdc ${UNIT_PARAMS:-} ${stages[*]}"
if [ -s "$out/synth.v" ] && [ -s "$out/removed.txt" ] &&
  [ "$(cat "$out/settings.txt" 2>/dev/null)" = "$settings" ] &&
  [ -z "$(find rtl "$sdc" -newer "$out/synth.v" -print -quit)" ]; then
  echo "unit synthesis: $unit is up to date in $out"
  exit 0
fi

# Read the slow-corner RVT cells and the RAM macros
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
lib_args=()
for lib in "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_2*.lib.gz \
  "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib "$lib_dir"/fakeram*.lib; do
  lib_args+=(--lib "$lib")
done

echo "unit synthesis: $unit with $sdc on $threads threads"
rm -rf "$out/stages" "$out/settings.txt"
start=$(date +%s)
gatesyn --top "$unit" "${lib_args[@]}" --sdc "$sdc" --same-polarity \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --threads "$threads" "${stages[@]}" --removed "$out/removed.txt" \
  "${params[@]}" -o "$out/synth.v" -F "$filelist" >"$out/synth.log" 2>&1 || {
  tail -n 20 "$out/synth.log"
  echo "unit synthesis: $unit FAILED, see $out/synth.log"
  exit 1
}
echo "$settings" >"$out/settings.txt"
grep -m 1 'FLOW-040' "$out/synth.log" | cut -c 1-160 || true
echo "unit synthesis: $unit done in $(($(date +%s) - start)) s"
