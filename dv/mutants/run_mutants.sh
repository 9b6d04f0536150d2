#!/usr/bin/env bash
# Run each deliberate test bug of dv/mutants/mutants.tsv against its tests
#
# usage: run_mutants.sh [ID...]   (JOBS sets the parallel tests of a mutant, 4 unless set)
# Each mutant is applied to a copy of the tree under $BUILD_DIR/mutants/ID, never to the
# product. Only units marked enabled in dv/mutants/units.tsv run. A mutant is killed when
# one of its tests fails in simulation (a failed check, an assertion or the testbench's
# cycle watchdog); a build error or a wall-clock time-out gives no verdict.
set -uo pipefail
cd "$(dirname "$0")/../.."

root=$PWD
build=${BUILD_DIR:-build}
table=dv/mutants/mutants.tsv
units=dv/mutants/units.tsv
waived=dv/mutants/waived.tsv
select=" $* "
export SIM_TEST=${SIM_TEST:?SIM_TEST names the simulator runner}

killed=0
survived=0
waived_count=0
no_verdict=0
skipped=0

while IFS=$'\t' read -r id unit file line class old new tests; do
  [ "$id" = id ] || [[ "$id" == \#* ]] && continue
  [ "$select" = "  " ] || [[ "$select" == *" $id "* ]] || continue
  enabled=$(awk -F'\t' -v u="$unit" '$1 == u { print $4 }' "$units")
  if [ "$enabled" != yes ]; then
    skipped=$((skipped + 1))
    continue
  fi

  # Copy the tree and apply the one-line change
  work=$build/mutants/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl dv tools formal Makefile "$work/"
  current=$(sed -n "${line}p" "$work/$file" | sed -E 's/^\s+//')
  if [ "$current" != "$old" ]; then
    echo "$id: $file:$line no longer holds the drawn text"
    no_verdict=$((no_verdict + 1))
    continue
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

  # Run the row's tests in the copy
  (cd "$work" && BUILD_DIR=build TEST_TIMEOUT="${MUTANT_TIMEOUT:-600}" JOBS="${JOBS:-4}" \
    dv/run_tests.sh "$tests" >mutant.log 2>&1)
  status=$?
  if grep -qx timeout "$work"/build/sim/*/verdict 2>/dev/null; then
    echo "$id: no verdict, a test ran out of wall-clock time ($unit $file:$line)"
    no_verdict=$((no_verdict + 1))
  elif grep -qE '^\S+:([0-9]+:[0-9]*:?)? ?error:' "$work"/build/sim/*/log 2>/dev/null; then
    echo "$id: no verdict, the mutant does not build ($unit $file:$line)"
    no_verdict=$((no_verdict + 1))
  elif [ "$status" -ne 0 ]; then
    echo "$id: killed ($tests)"
    killed=$((killed + 1))
  elif grep -q "^$id" "$waived" 2>/dev/null; then
    echo "$id: survived, waived: $(grep "^$id" "$waived" | cut -f2)"
    waived_count=$((waived_count + 1))
  else
    echo "$id: SURVIVED ($unit $file:$line)"
    survived=$((survived + 1))
  fi
done <"$table"

echo "mutants: $killed killed, $survived survived, $waived_count waived, $no_verdict without verdict, $skipped not enabled"
[ "$survived" -eq 0 ] && [ "$no_verdict" -eq 0 ]
