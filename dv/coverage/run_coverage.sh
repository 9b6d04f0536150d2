#!/usr/bin/env bash
# RTL line and branch coverage in Verilator
#
# usage: run_coverage.sh [REGEX]
# JOBS sets the parallel compile and run jobs, COVERAGE_DIR the output folder.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
pattern=${1:-.}
out=${COVERAGE_DIR:-build/coverage}
jobs=${JOBS:-$(nproc)}
target=90
exclusions=dv/coverage/exclusions.txt
known_list=dv/known_issues.list
test_list=dv/coverage/tests.txt
durations=dv/coverage/durations.txt
started=$SECONDS

fail() {
  echo "FAIL: $*"
  exit 1
}

# Check the tools and inputs
for tool in verilator verilator_coverage make c++ timeout awk; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
for file in "$test_list" "$exclusions" "$known_list" "$durations" dv/coverage/build.mk \
  dv/coverage/testbench.vlt; do
  [ -f "$file" ] || fail "$file not found"
done
known=$(grep -vE '^\s*(#|$)' "$known_list" | awk '{print $1}')

# Take each test of the coverage list from dv/lists, with the plusargs that run it shorter
selection=$(awk -v list="$test_list" -v p="$pattern" '
  /^[[:space:]]*(#|$)/ { next }
  FILENAME != list { defined[$1] = $0; next }
  {
    extra = ""
    for (i = 2; i <= NF && $i ~ /^\+/; i++) extra = extra " " $i
    if (i > NF) { print list ": " $1 " has no reason"; exit 1 }
    if (!($1 in defined)) { print list ": " $1 " is in no test list"; exit 1 }
    if ($1 ~ p) print defined[$1] extra
  }' dv/lists/*.list "$test_list") || fail "$selection"
[ -n "$selection" ] || fail "no test of $test_list matches '$pattern'"
mapfile -t tests <<<"$selection"
rm -rf "$out/run" "$out/annotated" "$out/summary.txt" "$out/folded.dat" "$out/merged.dat"
mkdir -p "$out/obj" "$out/run"

# Order the runs longest first by their seconds in durations.txt. A top-level test that is
# not listed there counts a tenth of its watchdog in microseconds (100 s by default), and
# a unit test 0.
mapfile -t tests < <(printf '%s\n' "${tests[@]}" | awk -v list="$durations" '
  BEGIN { while ((getline entry <list) > 0) if (entry !~ /^#/) { split(entry, field); took[field[1]] = field[2] } }
  {
    guess = 0
    if ($2 == "dv/top/top.f") guess = match($0, /\+watchdog_us=[0-9.]+/) ? substr($0, RSTART + 13, RLENGTH - 13) / 10 : 100
    print ($1 in took ? took[$1] : guess), NR, $0
  }' | sort -k1,1gr -k2,2n | cut -d' ' -f3-)

# Name one build per top module and file list, and tie each run to its build
build_key() {
  local filelist=${1%.f}
  echo "${2}__${filelist//\//_}"
}

builds=()
declare -A seen
: >"$out/runs.mk"
for line in "${tests[@]}"; do
  read -r name filelist top _ <<<"$line"
  key=$(build_key "$filelist" "$top")
  mkdir -p "$out/run/$name"
  echo "$line" >"$out/run/$name/test"
  echo "\$(COVERAGE_DIR)/run/$name/verdict: \$(COVERAGE_DIR)/obj/$key/sim" >>"$out/runs.mk"
  [ -n "${seen[$key]:-}" ] && continue
  seen[$key]=1
  builds+=("$key")
  mkdir -p "$out/obj/$key"
  rm -f "$out/obj/$key/verilated" "$out/obj/$key/sim"
  echo "$top" >"$out/obj/$key/top"
  echo "$filelist" >"$out/obj/$key/filelist"
done
echo "coverage: ${#tests[@]} tests in ${#builds[@]} builds, $jobs jobs"

# Build every model and run every test under one job server
TIMEFORMAT='%0R %0U %0S'
{
  time env -u MAKEFLAGS -u MFLAGS make -k -j "$jobs" --no-print-directory \
    -f dv/coverage/build.mk COVERAGE_DIR="$out" BUILDS="${builds[*]}" \
    RUNS="${tests[*]%% *}" TEST_TIMEOUT="${TEST_TIMEOUT:-7200}" 2>&1
} 2>"$out/make.time"
read -r make_time make_user make_system <"$out/make.time"

# Keep the seconds of each run, with those of the tests not run this time, for durations.txt
for line in "${tests[@]}"; do
  name=${line%% *}
  [ -f "$out/run/$name/seconds" ] && echo "$name $(cat "$out/run/$name/seconds")"
done | sort -k2,2nr >"$out/run/durations.txt"
grep -vh '^#' "$out/run/durations.txt" "$durations" | awk '!seen[$1]++' | sort -k2,2nr \
  >"$out/durations.txt"

# Tally the runs against the known-issue list, where a test that fails in Verilator alone
# is listed as coverage:NAME
failed=0
unexpected=0
passed_data=()
for line in "${tests[@]}"; do
  name=${line%% *}
  if [ "$(cat "$out/run/$name/verdict" 2>/dev/null)" = pass ]; then
    passed_data+=("$out/run/$name/coverage.dat")
    continue
  fi
  failed=$((failed + 1))
  if [ -f "$out/run/$name/log" ]; then
    reason=$(grep -m1 -E '%Error|FAIL' "$out/run/$name/log")
  else
    reason="no model"
  fi
  if grep -qxE "(coverage:)?$name" <<<"$known"; then
    echo "known issue: $name: $reason"
  else
    echo "FAILED: $name: $reason"
    unexpected=$((unexpected + 1))
  fi
done
echo "$((${#tests[@]} - failed)) tests passed, $failed failed"
[ "${#passed_data[@]}" -gt 0 ] || fail "no coverage data"

# Keep RTL points and every cover point, fold instances and parameter sets into one point
# per source location, and drop the listed exclusions
fold='
  BEGIN {
    while ((getline entry <excl) > 0) {
      if (entry ~ /^[[:space:]]*(#|$)/) continue
      split(entry, field, /[[:space:]]+/)
      if (field[3] == "") { print "FAIL: exclusion without a reason: " entry >"/dev/stderr"; bad = 1 }
      n++; file[n] = field[1]; text[n] = entry
      split(field[2], span, "-"); first[n] = span[1]; last[n] = (span[2] == "" ? span[1] : span[2])
    }
    print "# SystemC::Coverage-3"
  }
  /^C / {
    count = $NF
    key = substr($0, 4, length($0) - length(count) - 5)
    parts = split(key, item, "\001")
    out = ""; path = ""; line = 0; type = ""
    for (i = 2; i <= parts; i++) {
      split(item[i], pair, "\002")
      if (pair[1] == "h") continue
      if (pair[1] == "t") type = pair[2]
      if (pair[1] == "f") {
        while (sub(/[^\/.][^\/]*\/\.\.\//, "", pair[2])) {}
        sub(/^(\.\/)+/, "", pair[2]); path = pair[2]
      }
      if (pair[1] == "page") sub(/__.*/, "", pair[2])
      if (pair[1] == "l") line = pair[2] + 0
      out = out "\001" pair[1] "\002" pair[2]
    }
    if (path !~ /^rtl\// && type != "user" && type != "covergroup") next
    for (e = 1; e <= n; e++)
      if (path == file[e] && line >= first[e] && line <= last[e]) { used[e]++; next }
    printf "C \047%s\047 %s\n", out, count
  }
  END {
    for (e = 1; e <= n; e++)
      if (check && !used[e]) { print "FAIL: exclusion matches no point: " text[e] >"/dev/stderr"; bad = 1 }
    exit bad
  }'
check=0
[ "$pattern" = . ] && check=1
awk -v excl="$exclusions" -v check=$check "$fold" "${passed_data[@]}" >"$out/folded.dat" ||
  fail "exclusions"
verilator_coverage --write "$out/merged.dat" "$out/folded.dat" && [ -s "$out/merged.dat" ] ||
  fail "verilator_coverage --write"

# Annotate the RTL sources
verilator_coverage --annotate "$out/annotated" --annotate-all --annotate-min 1 \
  "$out/merged.dat" >/dev/null || fail "verilator_coverage --annotate"

# Summarize per file and list every miss
summary='
  /^C / {
    count = $NF
    type = ""; path = ""; name = ""; page = ""; line = ""; bin = ""
    record = $0
    sub(/\047 [0-9]+$/, "", record)
    parts = split(record, item, "\001")
    for (i = 2; i <= parts; i++) {
      split(item[i], pair, "\002")
      if (pair[1] == "f") path = pair[2]
      if (pair[1] == "t") type = pair[2]
      if (pair[1] == "l") line = pair[2]
      if (pair[1] == "o") name = pair[2]
      if (pair[1] == "page") page = pair[2]
      if (pair[1] == "bin") bin = pair[2]
    }
    if (path == "") next
    if (type == "covergroup") { name = page "." bin; sub(/^v_covergroup\//, "", name) }
    if (type == "line" || type == "branch") {
      files[path] = 1
      total[path, type]++; all[type]++
      if (count > 0) { hit[path, type]++; allhit[type]++ }
    } else if (type == "user" || type == "covergroup") {
      covers++
      if (count > 0) coverhit++
      else misses = misses sprintf("missed: cover %s %s:%s\n", name, path, line)
    }
  }
  function pct(h, t) { return t ? 100 * h / t : 0 }
  function figure(h, t) { return t ? sprintf("%6.1f%% %5d/%-5d", pct(h, t), h, t) : sprintf("%20s", "none") }
  END {
    if (!all["line"] || !all["branch"]) { print "FAIL: no line or branch points in the data"; exit 1 }
    while (("ls rtl/*.sv" | getline path) > 0)
      if (!(path in files) && path !~ /_pkg\.sv$/) misses = misses sprintf("missed: %s no data\n", path)
    printf "%-30s %20s %20s\n", "file", "lines", "branches"
    for (path in files) {
      for (i = ++count_files; i > 1 && order[i - 1] > path; i--) order[i] = order[i - 1]
      order[i] = path
    }
    for (i = 1; i <= count_files; i++) {
      path = order[i]
      lines = pct(hit[path, "line"], total[path, "line"])
      branches = pct(hit[path, "branch"], total[path, "branch"])
      printf "%-30s %s %s\n", path, figure(hit[path, "line"], total[path, "line"]),
        figure(hit[path, "branch"], total[path, "branch"])
      if (total[path, "line"] && lines < target || total[path, "branch"] && branches < target)
        misses = misses sprintf("missed: %s lines %.1f%%, branches %.1f%%\n", path, lines, branches)
    }
    printf "%-30s %s %s\n", "total", figure(allhit["line"], all["line"]),
      figure(allhit["branch"], all["branch"])
    printf "cover points: %d of %d hit\n", coverhit, covers
    printf "%s", misses
  }'
report=$out/summary.txt
awk -v target="$target" "$summary" "$out/merged.dat" >"$report" || fail "summary: $(tail -n 1 "$report")"
grep -v '^missed: ' "$report"

# Weigh every miss against the known-issue list, as coverage:FILE or coverage:COVER_POINT
missed=0
while read -r _ miss; do
  item=${miss%% *}
  [ "$item" = cover ] && item=$(awk '{print $2}' <<<"$miss")
  if grep -qx "coverage:$item" <<<"$known"; then
    echo "known issue: $miss"
  else
    echo "TARGET MISSED: $miss"
    missed=$((missed + 1))
  fi
done < <(grep '^missed: ' "$report")
if [ "$missed" -eq 0 ]; then
  echo "target: $target% of lines and branches of every RTL file and every cover point, no unlisted miss"
else
  echo "target: $target% of lines and branches of every RTL file and every cover point, $missed unlisted misses"
fi
verilator_coverage --report summary "$out/merged.dat" >>"$report" 2>&1

# Report the build and run times
top_key=$(build_key dv/top/top.f tb_top)
echo "times:"
if [ -f "$out/obj/$top_key/compiled" ]; then
  echo "  top-level testbench: verilation $(cat "$out/obj/$top_key/verilated") s, C++ $(cat "$out/obj/$top_key/compiled") s"
fi
echo "  longest runs: $(head -n 3 "$out/run/durations.txt" | awk '{ printf "%s%s %s s", sep, $1, $2; sep = ", " }')"
echo "  builds and runs, $jobs jobs: $make_time s, $((make_user + make_system)) s of CPU time"
echo "  total: $((SECONDS - started)) s"
echo "annotated sources in $out/annotated, summary in $report"

[ "$unexpected" -eq 0 ] && [ "$missed" -eq 0 ]
