#!/usr/bin/env bash
# Run the test list
#
# usage: run_tests.sh [REGEX]   (JOBS sets parallel runs, SIM_TEST the runner, SUITE ci or
# regress)
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
pattern=${1:-.}
jobs=${JOBS:-$(nproc)}
runner=${SIM_TEST:?SIM_TEST names the simulator runner}
build=${BUILD_DIR:-build}
suite=${SUITE:-ci}
export BUILD_DIR=$build
mkdir -p "$build/sim"
[ -f dv/lists/regress.txt ] || { echo "dv/lists/regress.txt not found"; exit 1; }

# Collect the selected tests. In the CI suite, the tests of dv/lists/regress.txt are left
# out or run with its shorter stimulus.
mapfile -t lines < <(cat dv/lists/*.list | grep -vE '^\s*(#|$)' | awk -v p="$pattern" -v suite="$suite" '
  BEGIN {
    while ((getline entry <"dv/lists/regress.txt") > 0) {
      if (entry ~ /^[[:space:]]*(#|$)/) continue
      split(entry, field, /[[:space:]]+/)
      form[field[1]] = field[2]
    }
  }
  $1 ~ p {
    if (suite == "ci" && form[$1] == "-") next
    if (suite == "ci" && form[$1] != "") { extra = form[$1]; gsub(/,/, " ", extra); $0 = $0 " " extra }
    print
  }')
total=${#lines[@]}
if [ "$total" -eq 0 ]; then
  echo "no test matches '$pattern'"
  exit 1
fi

# Start the top-level tests first, because they take far longer than the unit tests
mapfile -t lines < <(printf '%s\n' "${lines[@]}" |
  awk '{ print ($2 == "dv/top/top.f" ? 0 : 1), NR, $0 }' | sort -k1,1n -k2,2n | cut -d' ' -f3-)
echo "running $total tests, $jobs at a time"

# Run one line and record its verdict
run_one() {
  local name filelist top seed dut
  read -r name filelist top seed dut plusargs <<<"$1"
  local start=$SECONDS
  "$root/dv/slot.sh" timeout "${TEST_TIMEOUT:-3600}" "$runner" "$name" "$filelist" "$top" "$seed" "$dut" $plusargs
  case $? in
    0) echo pass >"$BUILD_DIR/sim/$name/verdict" ;;
    124) echo timeout >"$BUILD_DIR/sim/$name/verdict" ;;
    *) echo fail >"$BUILD_DIR/sim/$name/verdict" ;;
  esac
  echo "  $(cat "$BUILD_DIR/sim/$name/verdict") $name ($((SECONDS - start)) s)"
}
export -f run_one
export runner root

printf '%s\n' "${lines[@]}" | xargs -d '\n' -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}

# Tally against the known-issue list
passed=0
failed=0
unexpected=0
known_names=$(grep -vE '^\s*(#|$)' dv/known_issues.list 2>/dev/null | awk '{print $1}')
for line in "${lines[@]}"; do
  name=${line%% *}
  verdict=$(cat "$build/sim/$name/verdict" 2>/dev/null || echo fail)
  if [ "$verdict" = pass ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    if grep -qx "$name" <<<"$known_names"; then
      echo "known issue: $name (log in $build/sim/$name/log)"
    else
      echo "FAILED: $name (log in $build/sim/$name/log)"
      unexpected=$((unexpected + 1))
    fi
  fi
done
echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
