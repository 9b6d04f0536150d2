#!/usr/bin/env bash
# Equivalence of a unit's netlist with its RTL
#
# usage: equiv.sh UNIT [NETLIST] [OUTDIR]
# Without NETLIST the unit's own synthesized netlist is checked. Parameters of the unit go in
# UNIT_PARAMS as name=value words. A routed netlist is proved with the stages of the layout's
# own synthesis where the layout flow is there (tools/layout-stages.sh, LAYOUT_ROOT), and
# EQUIV_HINTS names such stages directly. Otherwise the unit's own synthesis gives them. Only
# exit 0 of eqcheck passes, and every other end, a time-out included, fails.
set -euo pipefail

unit=$1
netlist=${2:-}
out=${3:-${BUILD_DIR:-build}/equiv/$unit}
filelist=${FILELIST:-rtl/rbt_top.f}
threads=${EQUIV_THREADS:-2}
budget=${EQUIV_BUDGET_S:-3000}
params=()
for param in ${UNIT_PARAMS:-}; do
  params+=(-G "$param")
done

# eqcheck refuses paths through symbolic links, so work on the real path
mkdir -p "$out/in"
out=$(realpath "$out")
start=$(date +%s)
echo "equiv: $unit"

# Pick the cell and macro libraries, slow corner RVT
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=("$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_2*.lib.gz
  "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib "$lib_dir"/fakeram*.lib)
lib_args=()
for lib in "${libs[@]}"; do
  [ -s "$lib" ] || {
    echo "equiv: library $lib is missing"
    exit 1
  }
  lib_args+=(--lib "$lib")
done

# Find the unit's clock ports
gatesyn ports --top "$unit" "${params[@]}" -F "$filelist" -o "$out/in/ports.json" >"$out/ports.log" 2>&1 || {
  cat "$out/ports.log"
  echo "equiv: cannot read the ports of $unit"
  exit 1
}
mapfile -t clocks < <(python3 -c '
import json, sys
ports = json.load(open(sys.argv[1]))["modules"][sys.argv[2]]["ports"]
for name, port in ports.items():
    if port["direction"] == "input" and name.startswith("clk"):
        print(name)
' "$out/in/ports.json" "$unit")
[ "${#clocks[@]}" -gt 0 ] || {
  echo "equiv: $unit has no clock port"
  exit 1
}
echo "equiv: clocks ${clocks[*]}"

# Take the stages that guide the proof, from the netlist's own synthesis where known
rm -rf "$out/in/hints"
layout_root=${LAYOUT_ROOT:-.}
if [ -z "${EQUIV_HINTS:-}" ] && [ -n "$netlist" ] && [ -s "$layout_root/syn/pnr/config.mk" ]; then
  # Compare with the synthesized netlist that the layout flow keeps beside the routed one
  if [ -z "${LAYOUT_NETLIST:-}" ] && [ -s "$(dirname "$netlist")/1_2_yosys.v" ]; then
    export LAYOUT_NETLIST
    LAYOUT_NETLIST=$(dirname "$netlist")/1_2_yosys.v
  fi
  if tools/layout-stages.sh "$unit" "$out/layout"; then
    EQUIV_HINTS=$out/layout/stages
  else
    echo "equiv: the layout's synthesis is not repeated, so the unit's own stages guide the proof"
  fi
fi
if [ -n "${EQUIV_HINTS:-}" ]; then
  [ -s "$EQUIV_HINTS/ladder.txt" ] || {
    echo "equiv: no stages in $EQUIV_HINTS"
    exit 1
  }
  cp -r "$EQUIV_HINTS" "$out/in/hints"
  hints=in/hints
  echo "equiv: hints from $EQUIV_HINTS"
else
  tools/unit-synth.sh "$unit" "$out/in/synth"
  hints=in/synth/stages
fi

# Write the reference with the macros as boxes
echo "equiv: writing the reference"
gatesyn ref --top "$unit" "${lib_args[@]}" --threads "$threads" -o "$out/in/ref.v" \
  --findings "$out/in/ref.findings" "${params[@]}" -F "$filelist" >"$out/ref.log" 2>&1 || {
  tail -n 20 "$out/ref.log"
  echo "equiv: reference of $unit failed"
  exit 1
}

# Stop where the reference leaves values open, since the job would then prove less. The one
# exception is an x from a read past the end of an array whose depth is no power of two
# (MemRead): the pointers wrap before the end, so such a read never happens, and that x is
# taken as a don't-care. The result line says so.
golden_x=free
open_kinds='^(x|z|undriven|full_case|parallel_case|latch|stop) '
if grep -E "$open_kinds" "$out/in/ref.findings" | grep -qvE '^x MemRead '; then
  grep -E "$open_kinds" "$out/in/ref.findings" | head -n 20
  echo "equiv: the reference of $unit leaves values open, see $out/in/ref.findings"
  exit 1
fi
if grep -qE '^x MemRead ' "$out/in/ref.findings"; then
  golden_x=dont_care
  echo "equiv: x of array reads past the end taken as don't care"
fi

# Copy the candidate below the working folder
if [ -z "$netlist" ]; then
  [ -z "${EQUIV_HINTS:-}" ] || {
    echo "equiv: EQUIV_HINTS needs the netlist of that synthesis"
    exit 1
  }
  netlist=$out/in/synth/synth.v
fi
[ -s "$netlist" ] || {
  echo "equiv: netlist $netlist is missing"
  exit 1
}
cp "$netlist" "$out/in/net.v"
echo "equiv: candidate $netlist"

# Write the job
clock_list=$(printf "'%s', " "${clocks[@]}")
lib_list=$(printf "'%s', " "${libs[@]}")
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: [${lib_list%, }]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: [${clock_list%, }]"
  if [ "${#clocks[@]}" -gt 1 ]; then
    echo "control_rule: off"
  fi
  echo "hints: ['$hints']"
  echo "threads: $threads"
  echo "budget_wall_s: $budget"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
} >"$out/job.yaml"

# Prove it from the working folder
echo "equiv: proving, budget $budget s on $threads threads"
status=0
(cd "$out" && eqcheck --config job.yaml) >"$out/run.log" 2>&1 || status=$?
grep -E 'Verdict|Found difference|diagnosis' "$out/run.log" | tail -n 6 || tail -n 6 "$out/run.log"
wall=$(($(date +%s) - start))
case $status in
  0) verdict=equivalent ;;
  1) verdict="not equivalent" ;;
  2) verdict="no answer" ;;
  *) verdict="refused or could not run (exit $status)" ;;
esac
if [ "$golden_x" = dont_care ]; then
  verdict="$verdict, reads past the end don't care"
fi
printf '%s\t%s\t%s\t%s s\n' "$unit" "$netlist" "$verdict" "$wall" >"$out/result.tsv"
cat "$out/result.tsv" >>"$out/../summary.tsv"
if [ "$status" -eq 0 ]; then
  echo "equiv: $unit passed in $wall s"
else
  echo "equiv: $unit FAILED ($verdict) in $wall s"
fi
exit "$status"
