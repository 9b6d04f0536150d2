#!/usr/bin/env bash
# Run each deliberate test bug of dv/mutants/mutants.tsv against its test
#
# usage: run_mutants.sh [ID...]
# Each mutant is applied to a copy of the tree under $BUILD_DIR/mutants/ID, never to the
# product. Only units listed as enabled in dv/mutants/units.tsv run. A mutant is killed
# when its test fails in simulation; a build error or a wall-clock time-out is not a kill.
set -uo pipefail
cd "$(dirname "$0")/../.."

root=$PWD
build=${BUILD_DIR:-build}
runner=${SIM_TEST:?SIM_TEST names the simulator runner}
table=dv/mutants/mutants.tsv
units=dv/mutants/units.tsv
waived=dv/mutants/waived.tsv
select=" $* "

killed=0
survived=0
unbuilt=0
waived_count=0
skipped=0

while IFS=$'\t' read -r id unit file line class old new test; do
  [ "$id" = id ] && continue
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
  cp -r rtl dv tools Makefile "$work/"
  current=$(sed -n "${line}p" "$work/$file" | sed -E 's/^\s+//')
  if [ "$current" != "$old" ]; then
    echo "$id: line $file:$line no longer holds the drawn text"
    unbuilt=$((unbuilt + 1))
    continue
  fi
  indent=$(sed -n "${line}p" "$work/$file" | sed -E 's/^(\s*).*/\1/')
  python3 - "$work/$file" "$line" "$indent$new" <<'PY'
import sys
path, line, text = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
lines[line - 1] = text
open(path, "w").write("\n".join(lines))
PY

  # Run the row's test from the list in the copy
  spec=$(cat dv/lists/*.list | awk -v t="$test" '$1 == t')
  if [ -z "$spec" ]; then
    echo "$id: test $test is not in dv/lists"
    unbuilt=$((unbuilt + 1))
    continue
  fi
  read -r name filelist top seed dut plusargs <<<"$spec"
  (
    cd "$work"
    BUILD_DIR=$root/$work/build timeout "${MUTANT_TIMEOUT:-900}" \
      "$root/$runner" "$name" "$filelist" "$top" "$seed" "$dut" $plusargs
  )
  status=$?
  log=$work/build/sim/$name/log
  if [ "$status" -eq 0 ]; then
    if grep -q "^$id" "$waived" 2>/dev/null; then
      echo "$id: survived, waived ($(grep "^$id" "$waived" | cut -f2))"
      waived_count=$((waived_count + 1))
    else
      echo "$id: SURVIVED ($unit $file:$line)"
      survived=$((survived + 1))
    fi
  elif [ "$status" -eq 124 ] || grep -qiE "syntax error|error: .*(undeclared|unknown|cannot)" "$log" 2>/dev/null; then
    echo "$id: no verdict (build error or time-out), see $log"
    unbuilt=$((unbuilt + 1))
  else
    echo "$id: killed by $test"
    killed=$((killed + 1))
  fi
done <"$table"

echo "mutants: $killed killed, $survived survived, $waived_count waived, $unbuilt without verdict, $skipped not enabled"
[ "$survived" -eq 0 ] && [ "$unbuilt" -eq 0 ]
