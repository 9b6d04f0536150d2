#!/usr/bin/env bash
# Triplicated registers in netlists: copies kept, upsets corrected and flagged
#
# usage: dv/gate/run_gate_check.sh   (from the repository root; BUILD_DIR defaults to build/gatecheck)
# PNR_DIR is the layout build (build/pnr unless given). Its routed unit netlists are counted
# and upset, and GATE_UNITS are upset from their synthesized netlists where none is routed.
# PNR_UNITS names the routed netlists to take, each of which must be there; without it every
# routed netlist of PNR_DIR is taken. Naming GATE_UNITS makes a partial run, in which a
# required kind that none of the checked units holds is reported and not failed.
# The group netlist (COUNT_ONLY_UNITS) has its copies counted but is not upset. It holds only
# the registers of its units, which are upset in their own routed netlists, and an upset run on
# it would repeat those upsets on a netlist several times larger.
set -euo pipefail
build=${BUILD_DIR:-build/gatecheck}
pnr=${PNR_DIR:-build/pnr}
gate_units=${GATE_UNITS:-rbt_regs rbt_time_base rbt_event_builder rbt_readout rbt_calib rbt_trigger_unit
  rbt_group_inputs}
count_only=${COUNT_ONLY_UNITS-rbt_group}
partial=$([ -n "${GATE_UNITS:-}" ] && echo 1 || echo 0)
required_kinds=("configuration" "state machines" "pointers" "time counters"
  "calibration bank and table control" "calibration change queue" "framer frame state"
  "walk table control" "group boundary")
mkdir -p "$build"
start=$(date +%s)
status=0

#----------------------------------------------------------------------------------------------
# FIFO and a lone triplicated register, every copy upset
#----------------------------------------------------------------------------------------------

# Synthesize both blocks; synthesis fails when a copy is merged
echo "gate check: synthesizing rbt_fifo and rbt_gate_tmr"
synthesize() {
  local top=$1 name=$2
  if ! SDC=syn/rbt_gate_check.sdc tools/synth.sh "$top" "dv/gate/$name.f" "$build/$name" >"$build/$name.log" 2>&1; then
    tail -n 20 "$build/$name.log"
    echo "gate check: synthesis of $top failed, see $build/$name.log"
    exit 1
  fi
  tail -n 1 "$build/$name.log"
}
synthesize rbt_fifo rbt_gate_fifo
synthesize rbt_gate_tmr rbt_gate_tmr

# List the copy flip-flops of each netlist for the testbench
flops=$build/rbt_gate_flops.svh
: >"$flops.body"
list_copies() {
  local scope=$1 netlist=$2 expected=$3
  [ -s "$netlist" ] || {
    echo "gate check: netlist $netlist is missing"
    exit 1
  }
  local found
  found=$(grep -cE '^\s*DFFASRHQNx1_ASAP7_75t_R \\\S*copy[012]_q\[[0-9]+\]\S* +\($' "$netlist" || true)
  echo "gate check: $netlist holds $found copy flip-flops, $expected expected"
  [ "$found" -eq "$expected" ] || exit 1
  grep -E '^\s*DFFASRHQNx1_ASAP7_75t_R \\\S*copy[012]_q\[[0-9]+\]\S* +\($' "$netlist" |
    sed -E 's/^\s*\S+ \\(\S*)\.copy([012])_q\[([0-9]+)\](\S*) +\($/'"$scope"' \1 \2 \3 \1.copy\2_q[\3]\4/' >>"$flops.body"
}
list_copies u_fifo "$build/rbt_gate_fifo/rbt_fifo.v" 21
list_copies u_tmr "$build/rbt_gate_tmr/rbt_gate_tmr.v" 12

# Every register bit must keep three copies
if awk '{key = $1 " " $2 " " $4; if (!((key, $3) in seen)) count[key]++; seen[key, $3] = 1}
         END {for (key in count) if (count[key] != 3) exit 1}' "$flops.body"; then
  echo "gate check: every register bit has three flip-flops"
else
  echo "gate check: a register bit lacks a copy"
  exit 1
fi

# Write the flop table, its state reader and its upset forces
# An upset forces the cell's internal set or reset for a moment. The stored state then flips,
# and only a clock edge can restore it, which a force held on the output would hide.
{
  echo "// Copy flip-flops of the netlists, written by dv/gate/run_gate_check.sh"
  echo "localparam int unsigned COPY_FLOPS = $(wc -l <"$flops.body");"
  awk '{printf "%s \"%s.%s\" %s %s\n", NR - 1, $1, $2, $3, $4}' "$flops.body" |
    awk 'BEGIN {print "string flop_register[COPY_FLOPS];\nint unsigned flop_copy[COPY_FLOPS];\nint unsigned flop_bit[COPY_FLOPS];\ninitial begin"}
         {printf "  flop_register[%s] = %s;\n  flop_copy[%s] = %s;\n  flop_bit[%s] = %s;\n", $1, $2, $1, $3, $1, $4}
         END {print "end"}'
  echo "function automatic logic flop_state(input int unsigned index);"
  echo "  case (index)"
  awk '{printf "    %d: return !%s.\\%s .QN;\n", NR - 1, $1, $5}' "$flops.body"
  echo "    default: return 1'bx;"
  echo "  endcase"
  echo "endfunction"
  echo "task automatic flop_force(input int unsigned index, input logic value);"
  echo "  case (index)"
  awk '{printf "    %d: if (value) force %s.\\%s .int_fwire_r = 1'"'"'b1;\n       else force %s.\\%s .int_fwire_s = 1'"'"'b1;\n", NR - 1, $1, $5, $1, $5}' "$flops.body"
  echo "    default: ;"
  echo "  endcase"
  echo "endtask"
  echo "task automatic flop_release(input int unsigned index);"
  echo "  case (index)"
  awk '{printf "    %d: begin\n      release %s.\\%s .int_fwire_r;\n      release %s.\\%s .int_fwire_s;\n    end\n", NR - 1, $1, $5, $1, $5}' "$flops.body"
  echo "    default: ;"
  echo "  endcase"
  echo "endtask"
} >"$flops"

# Run the testbench on both netlists
echo "gate check: simulating the FIFO and register netlists"
primitive=0
tools/gate-sim.sh "$build/sim" rbt_gate_tb "+incdir+$build" \
  "$build/rbt_gate_fifo/rbt_fifo.v" "$build/rbt_gate_tmr/rbt_gate_tmr.v" dv/gate/rbt_gate_tb.sv >/dev/null || primitive=1
grep -q '^PASS' "$build/sim/log" || primitive=1
grep -E '^(upsets|PASS|FAIL)' "$build/sim/log" || true
if [ "$primitive" -ne 0 ]; then
  echo "gate check: FIFO and register netlists FAILED, see $build/sim/log"
  status=1
fi

#----------------------------------------------------------------------------------------------
# Routed unit netlists: every copy kept
#----------------------------------------------------------------------------------------------

declare -A routed=()
summary=$build/summary.tsv
printf 'unit\tnetlist\tcheck\tresult\n' >"$summary"
if [ -n "${PNR_UNITS:-}" ]; then
  for unit in $PNR_UNITS; do
    netlist=$pnr/$unit/results/asap7/$unit/base/6_final.v
    if [ -s "$netlist" ]; then
      routed[$unit]=$netlist
    else
      echo "gate check: $unit has no routed netlist at $netlist"
      printf '%s\trouted\tcopies\tFAILED: no routed netlist\n' "$unit" >>"$summary"
      status=1
    fi
  done
else
  shopt -s nullglob
  for netlist in "$pnr"/*/results/asap7/*/base/6_final.v; do
    unit=$(basename "$(dirname "$(dirname "$netlist")")")
    routed[$unit]=$netlist
  done
  shopt -u nullglob
fi
echo "gate check: ${#routed[@]} routed unit netlists in $pnr"
if [ "${#routed[@]}" -eq 0 ] && [ "$partial" -eq 0 ]; then
  echo "gate check: no routed unit netlist to count"
  status=1
fi

for unit in $(printf '%s\n' "${!routed[@]}" | sort); do
  netlist=${routed[$unit]}
  mkdir -p "$build/routed/$unit"

  # Expected copies come from the register report of the unit's own synthesis of the RTL
  if ! UNIT_STAGES=0 tools/unit-synth.sh "$unit" "$build/units/$unit" >"$build/routed/$unit/synth.log" 2>&1; then
    tail -n 5 "$build/routed/$unit/synth.log"
    echo "gate check: $unit synthesis for the copy list FAILED"
    status=1
    continue
  fi
  removed=$build/units/$unit/removed.txt
  awk -F'\t' '$1 ~ /\.copy[012]_q/ {print $1}' "$removed" |
    sed -E 's/\.copy([012])_q(\[([0-9]+)\])?$/ \1 \3/; s/ $/ 0/' | sort >"$build/routed/$unit/expected.txt"
  not_kept=$(awk -F'\t' '$1 ~ /\.copy[012]_q/ && $2 != "kept"' "$removed" | wc -l)

  # Found copies are the copy flip-flops of the routed netlist
  python3 dv/gate/unit_harness.py --copies-only "$unit" "$netlist" "$build/routed/$unit"
  awk -F'\t' '{print $2, $3, $4}' "$build/routed/$unit/copies.tsv" | sort >"$build/routed/$unit/found.txt"
  expected=$(wc -l <"$build/routed/$unit/expected.txt")
  found=$(wc -l <"$build/routed/$unit/found.txt")
  missing=$(comm -23 "$build/routed/$unit/expected.txt" "$build/routed/$unit/found.txt" | wc -l)
  extra=$(comm -13 "$build/routed/$unit/expected.txt" "$build/routed/$unit/found.txt" | wc -l)
  line="$found of $expected copy flip-flops, $missing missing, $extra unexpected, $not_kept not kept by synthesis"
  if [ "$missing" -eq 0 ] && [ "$extra" -eq 0 ] && [ "$not_kept" -eq 0 ]; then
    echo "gate check: $unit routed netlist keeps $line"
    printf '%s\trouted\tcopies\t%s\n' "$unit" "$line" >>"$summary"
  else
    echo "gate check: $unit routed netlist has merged or lost copies: $line"
    comm -23 "$build/routed/$unit/expected.txt" "$build/routed/$unit/found.txt" | head -n 10
    printf '%s\trouted\tcopies\tFAILED: %s\n' "$unit" "$line" >>"$summary"
    status=1
  fi
done

#----------------------------------------------------------------------------------------------
# Unit netlists: one upset in each copy of every triplicated register
#----------------------------------------------------------------------------------------------

# Leave out the count-only netlists, whose registers are upset in their units' own netlists
for unit in $(printf '%s\n' "${!routed[@]}" | sort); do
  if [[ " $count_only " == *" $unit "* ]]; then
    echo "gate check: $unit routed netlist is counted only, its units' netlists take the upsets"
    printf '%s\trouted\tupsets\tnot run: counted only, its registers are upset in their units\n' \
      "$unit" >>"$summary"
  fi
done
upset_units=$(
  printf '%s\n' $gate_units
  for unit in "${!routed[@]}"; do
    [[ " $count_only " == *" $unit "* ]] && continue
    if [ -s "$build/routed/$unit/copies.tsv" ]; then echo "$unit"; fi
  done
)
upset_units=$(printf '%s\n' $upset_units | sort -u)
: >"$build/kinds.txt"
for unit in $upset_units; do
  work=$build/upset/$unit
  mkdir -p "$work"
  rm -f "$work/rbt_gate_unit_ports.svh" "$work/rbt_gate_unit_flops.svh"
  if [ -n "${routed[$unit]:-}" ]; then
    netlist=${routed[$unit]}
    source=routed
  else
    if ! UNIT_STAGES=0 tools/unit-synth.sh "$unit" "$build/units/$unit" >"$work/synth.log" 2>&1; then
      tail -n 5 "$work/synth.log"
      echo "gate check: $unit synthesis FAILED"
      status=1
      continue
    fi
    netlist=$build/units/$unit/synth.v
    source=synthesized
  fi
  echo "gate check: upsets in the $source netlist of $unit"
  if ! python3 dv/gate/unit_harness.py "$unit" "$netlist" "$work"; then
    echo "gate check: harness of $unit FAILED"
    printf '%s\t%s\tupsets\tFAILED: no harness\n' "$unit" "$source" >>"$summary"
    status=1
    continue
  fi
  if [ ! -s "$work/rbt_gate_unit_flops.svh" ]; then
    printf '%s\t%s\tupsets\tnone: no triplicated register\n' "$unit" "$source" >>"$summary"
    continue
  fi

  defines=(+define+RBT_RAM_KNOWN_START)
  [ "$unit" = rbt_regs ] && defines+=(+define+RBT_GATE_REGS)
  unit_status=0
  tools/gate-sim.sh "$work/sim" rbt_gate_unit_tb "${defines[@]}" "+incdir+$work" +incdir+dv/gate \
    +incdir+rtl rtl/rbt_pkg.sv rtl/rbt_reg_pkg.sv "$netlist" -F dv/models/models.f \
    dv/gate/rbt_gate_unit_tb.sv >/dev/null || unit_status=1
  grep -q '^PASS' "$work/sim/log" || unit_status=1
  grep -E '^KIND ' "$work/sim/log" | sed "s/^KIND /$source | /" | tee -a "$build/kinds.txt"
  grep -E '^inputs: ' "$work/sim/log" || true
  grep -E '^(PASS|FAIL|Error|ERROR)' "$work/sim/log" | head -n 5 || true
  if [ "$unit_status" -eq 0 ]; then
    printf '%s\t%s\tupsets\tpassed\n' "$unit" "$source" >>"$summary"
  else
    echo "gate check: upsets in $unit FAILED, see $work/sim/log"
    printf '%s\t%s\tupsets\tFAILED\n' "$unit" "$source" >>"$summary"
    status=1
  fi
done

# Every kind must have been upset, corrected and flagged somewhere. A partial run only asks it
# of the kinds that the registers of its units hold.
held=$build/kinds_held.txt
: >"$held"
for unit in $upset_units; do
  if [ -s "$build/upset/$unit/copies.tsv" ]; then cut -f6 "$build/upset/$unit/copies.tsv" >>"$held"; fi
done
unchecked=()
for kind in "${required_kinds[@]}"; do
  if awk -F' [|] ' -v kind="$kind" '$3 == kind {split($4, u, " "); split($5, c, " "); split($6, f, " ");
       if (u[2] > 0 && u[2] == c[2] && u[2] == f[2]) good = 1} END {exit !good}' "$build/kinds.txt"; then
    echo "gate check: kind '$kind' upset, corrected and flagged"
  elif [ "$partial" -eq 1 ] && ! grep -qxF "$kind" "$held"; then
    echo "gate check: kind '$kind' is held by no unit of this partial run, so it is not checked"
    unchecked+=("$kind")
  else
    echo "gate check: kind '$kind' was not upset, corrected and flagged in any netlist"
    status=1
  fi
done

result=$([ "$status" -eq 0 ] && echo passed || echo FAILED)
if [ "$partial" -eq 1 ]; then
  result="$result as a partial run of $(echo $upset_units), ${#unchecked[@]} of ${#required_kinds[@]} required kinds not checked"
fi
echo "gate check: $result in $(($(date +%s) - start)) s"
exit "$status"
