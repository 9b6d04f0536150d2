#!/usr/bin/env bash
# Run each deliberate test bug of dv/mutants/mutants.tsv against its test
#
# usage: run_mutants.sh [ID...]
# MUTANT_JOBS sets the rows run at once (1 unless set). Each row names exactly one test of
# dv/lists, and its mutant is applied to a copy of the tree under $BUILD_DIR/mutants/ID,
# never to the product. Only units marked enabled in dv/mutants/units.tsv run. A mutant is
# killed when its test fails in simulation (a failed check, an assertion or the testbench's
# cycle watchdog); a build error, a test name that matches no list line or more than one, or
# a wall-clock time-out gives no verdict. A survivor listed in dv/mutants/equivalent.tsv is
# proved equal to the product by its SymbiYosys miter there, and survives if the proof does
# not pass.
set -uo pipefail
cd "$(dirname "$0")/../.."

build=${BUILD_DIR:-build}
table=dv/mutants/mutants.tsv
units=dv/mutants/units.tsv
waived=dv/mutants/waived.tsv
equivalent=dv/mutants/equivalent.tsv
select=" $* "
mutant_jobs=${MUTANT_JOBS:-1}
export SIM_TEST=${SIM_TEST:?SIM_TEST names the simulator runner}
export build table waived equivalent

# Prove the mutated file equal to the product's with a miter of the two, renamed apart
prove_equal() {
  local work=$1 file=$2 proof=$3 module dir
  module=$(basename "$file" .sv)
  dir=$work/equiv
  mkdir -p "$dir"
  cp rtl/*.sv rtl/*.svh "dv/mutants/$proof.sv" "dv/mutants/$proof.sby" "$dir/"
  sed -E "s/^module $module\b/module ${module}_gate/" "$work/$file" >"$dir/${module}_gate.sv"
  (cd "$dir" && timeout 1500 sby -f "$proof.sby" >sby.log 2>&1)
}
export -f prove_equal

# Apply one row to its own copy of the tree, run its test and leave the verdict in the copy
mutate_one() {
  local id=$1 unit file line class old new test work current result matches
  IFS=$'\t' read -r _ unit file line class old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  work=$build/mutants/$id
  rm -rf "$work"
  mkdir -p "$work"
  verdict() {
    echo "$1" >"$work/verdict"
    echo "$2"
  }

  # Refuse a row that does not name exactly one listed test
  matches=$(cat dv/lists/*.list | grep -vE '^\s*(#|$)' | awk -v t="$test" '$1 == t' | wc -l)
  if [ "$matches" -ne 1 ] || [[ ! "$test" =~ ^[A-Za-z0-9_]+$ ]]; then
    verdict none "$id: no verdict, '$test' names $matches tests of dv/lists, not one ($unit $file:$line)"
    return
  fi

  # Copy the tree and apply the one-line change
  cp -r rtl dv tools formal Makefile "$work/"
  current=$(sed -n "${line}p" "$work/$file" | sed -E 's/^\s+//')
  if [ "$current" != "$old" ]; then
    verdict none "$id: $file:$line no longer holds the drawn text"
    return
  fi
  python3 - "$work/$file" "$line" "$new" <<'PY'
import re
import sys
path, line, text = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
indent = re.match(r"\s*", lines[line - 1]).group(0)
lines[line - 1] = indent + text
open(path, "w").write("\n".join(lines))
PY

  # Run the row's test in the copy
  echo "$id: running $test"
  (cd "$work" && BUILD_DIR=build TEST_TIMEOUT="${MUTANT_TIMEOUT:-1800}" JOBS=1 \
    dv/run_tests.sh "^$test\$" >mutant.log 2>&1)
  result=$(cat "$work/build/sim/$test/verdict" 2>/dev/null)
  if ! grep -q "^running 1 tests" "$work/mutant.log"; then
    verdict none "$id: no verdict, '$test' did not select exactly one test ($unit $file:$line)"
  elif [ "$result" = timeout ]; then
    verdict none "$id: no verdict, $test ran out of wall-clock time ($unit $file:$line)"
  elif grep -qE '^\S+:([0-9]+:[0-9]*:?)? ?error:' "$work/build/sim/$test/log" 2>/dev/null; then
    verdict none "$id: no verdict, the mutant does not build ($unit $file:$line)"
  elif [ "$result" = fail ]; then
    verdict killed "$id: killed ($test)"
  elif [ "$result" != pass ]; then
    verdict none "$id: no verdict, $test left no result ($unit $file:$line)"
  elif proof=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$equivalent") && [ -n "$proof" ]; then
    if prove_equal "$work" "$file" "$proof"; then
      verdict equivalent "$id: survived, proved equivalent by $proof: $(awk -F'\t' -v id="$id" '$1 == id { print $3 }' "$equivalent")"
    else
      verdict survived "$id: SURVIVED, $proof does not prove it equivalent ($unit $file:$line)"
    fi
  elif grep -q "^$id	" "$waived" 2>/dev/null; then
    verdict waived "$id: survived, waived: $(grep "^$id	" "$waived" | cut -f2)"
  else
    verdict survived "$id: SURVIVED ($unit $file:$line)"
  fi

  # Drop the copy's compiled models and keep its logs
  rm -rf "$work"/build/sim/*/cache
}
export -f mutate_one

# Select the rows of enabled units
rows=()
skipped=0
while IFS=$'\t' read -r id unit _; do
  [ "$id" = id ] || [[ "$id" == \#* ]] && continue
  [ "$select" = "  " ] || [[ "$select" == *" $id "* ]] || continue
  enabled=$(awk -F'\t' -v u="$unit" '$1 == u { print $4 }' "$units")
  if [ "$enabled" != yes ]; then
    skipped=$((skipped + 1))
    continue
  fi
  rows+=("$id")
done <"$table"
echo "mutants: ${#rows[@]} rows, $mutant_jobs at a time"

if [ "${#rows[@]}" -gt 0 ]; then
  printf '%s\n' "${rows[@]}" | xargs -P "$mutant_jobs" -I{} bash -c 'mutate_one "$1"' _ {}
fi

# Tally the verdicts; a row without one gives no verdict
killed=0
survived=0
waived_count=0
equivalent_count=0
no_verdict=0
for id in "${rows[@]}"; do
  case $(cat "$build/mutants/$id/verdict" 2>/dev/null) in
    killed) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    waived) waived_count=$((waived_count + 1)) ;;
    equivalent) equivalent_count=$((equivalent_count + 1)) ;;
    *) no_verdict=$((no_verdict + 1)) ;;
  esac
done

echo "mutants: $killed killed, $survived survived, $equivalent_count proved equivalent, $waived_count waived, $no_verdict without verdict, $skipped not enabled"
[ "$survived" -eq 0 ] && [ "$no_verdict" -eq 0 ]
