#!/usr/bin/env bash
# Synthesize the FIFO and a triplicated register, then upset every copy in the netlists
#
# usage: dv/gate/run_gate_check.sh   (from the repository root; BUILD_DIR defaults to build/gatecheck)
set -euo pipefail
build=${BUILD_DIR:-build/gatecheck}
mkdir -p "$build"
start=$(date +%s)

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
echo "gate check: simulating the netlists"
status=0
tools/gate-sim.sh "$build/sim" rbt_gate_tb "+incdir+$build" \
  "$build/rbt_gate_fifo/rbt_fifo.v" "$build/rbt_gate_tmr/rbt_gate_tmr.v" dv/gate/rbt_gate_tb.sv || status=$?
grep -q '^PASS' "$build/sim/log" || status=1
echo "gate check: $([ "$status" -eq 0 ] && echo passed || echo FAILED) in $(($(date +%s) - start)) s"
exit "$status"
