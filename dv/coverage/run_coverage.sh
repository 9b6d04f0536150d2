#!/usr/bin/env bash
# RTL line and branch coverage in Verilator
#
# usage: run_coverage.sh [REGEX]
# JOBS sets parallel builds and runs, COVERAGE_DIR the output folder, and
# COVERAGE_ALLOW_MISS=1 reports a missed target without failing.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
pattern=${1:-.}
out=${COVERAGE_DIR:-build/coverage}
jobs=${JOBS:-$(nproc)}
target=90
exclusions=dv/coverage/exclusions.txt
started=$SECONDS

for tool in verilator verilator_coverage timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "FAIL: $tool not found"
    exit 1
  fi
done
if [ ! -f "$exclusions" ]; then
  echo "FAIL: $exclusions not found"
  exit 1
fi

# Collect the selected tests
mapfile -t tests < <(cat dv/lists/*.list | grep -vE '^\s*(#|$)' | awk -v p="$pattern" '$1 ~ p')
if [ "${#tests[@]}" -eq 0 ]; then
  echo "FAIL: no test matches '$pattern'"
  exit 1
fi
rm -rf "$out/run" "$out/annotated"
mkdir -p "$out/obj" "$out/run"

# Name one build per file list and top module, shared by its tests
build_key() {
  local filelist=${1%.f}
  echo "${2}__${filelist//\//_}"
}
export -f build_key

mapfile -t builds < <(printf '%s\n' "${tests[@]}" | awk '{print $2, $3}' | sort -u)
echo "coverage: ${#tests[@]} tests in ${#builds[@]} builds, $jobs at a time"

# Build one model with the plain compiler and no object cache. Verilator and
# make rebuild only what changed since the last run in the same folder.
build_one() {
  local filelist=$1 top=$2 key dir start=$SECONDS
  key=$(build_key "$filelist" "$top")
  dir=$out/obj/$key
  mkdir -p "$dir"
  rm -f "$dir/sim" "$dir/verdict"
  if OBJCACHE='' verilator --binary --timing --assert \
    --coverage-line --coverage-user \
    --x-assign unique --x-initial unique \
    --timescale 1ps/1ps -Wno-fatal -Wno-lint -Wno-style \
    --top-module "$top" -F "$filelist" \
    -Mdir "$dir" -o sim -j "$jobs" >"$dir/build.log" 2>&1 && [ -x "$dir/sim" ]; then
    echo pass >"$dir/verdict"
  else
    echo fail >"$dir/verdict"
  fi
  echo "  build $(cat "$dir/verdict") $key ($((SECONDS - start)) s)"
}
export -f build_one
export out jobs

# Start the top-level builds first, half as many at once as each one's jobs
echo "building"
printf '%s\n' "${builds[@]}" | awk '{print ($1 ~ /top/ ? 0 : 1), $0}' | sort -n | cut -d' ' -f2- |
  xargs -d '\n' -P "$(((jobs + 1) / 2))" -I{} bash -c 'build_one $1' _ {}

# Run one test with its seed, a random start state and its plusargs
run_one() {
  local name filelist top seed dut plusargs key dir start=$SECONDS
  read -r name filelist top seed dut plusargs <<<"$1"
  key=$(build_key "$filelist" "$top")
  dir=$out/run/$name
  mkdir -p "$dir"
  if [ "$(cat "$out/obj/$key/verdict")" != pass ]; then
    echo "build failed: $out/obj/$key/build.log" >"$dir/log"
    echo fail >"$dir/verdict"
  elif timeout "${TEST_TIMEOUT:-1200}" "$out/obj/$key/sim" \
    +verilator+rand+reset+2 "+verilator+seed+$seed" \
    "+verilator+coverage+file+$dir/coverage.dat" $plusargs >"$dir/log" 2>&1 &&
    grep -q 'Verilog \$finish' "$dir/log" && ! grep -q '%Error' "$dir/log" &&
    [ -s "$dir/coverage.dat" ]; then
    echo pass >"$dir/verdict"
  else
    echo fail >"$dir/verdict"
  fi
  echo "  $(cat "$dir/verdict") $name ($((SECONDS - start)) s)"
}
export -f run_one

echo "running"
printf '%s\n' "${tests[@]}" | xargs -d '\n' -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}

# Tally builds and runs
failed=0
for line in "${builds[@]}"; do
  key=$(build_key $line)
  if [ "$(cat "$out/obj/$key/verdict")" != pass ]; then
    echo "BUILD FAILED: $key: $(grep -m1 -E '%Error' "$out/obj/$key/build.log" ||
      grep -m1 -iE 'error' "$out/obj/$key/build.log")"
  fi
done
passed_data=()
for line in "${tests[@]}"; do
  name=${line%% *}
  if [ "$(cat "$out/run/$name/verdict")" = pass ]; then
    passed_data+=("$out/run/$name/coverage.dat")
  else
    echo "FAILED: $name: $(grep -m1 -E '%Error|FAIL|build failed' "$out/run/$name/log")"
    failed=$((failed + 1))
  fi
done
echo "$((${#tests[@]} - failed)) tests passed, $failed failed"
if [ "${#passed_data[@]}" -eq 0 ]; then
  echo "FAIL: no coverage data"
  exit 1
fi

# Keep RTL points, fold instances and parameter sets into one point per source
# location, and drop the listed exclusions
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
    out = ""; path = ""; line = 0
    for (i = 2; i <= parts; i++) {
      split(item[i], pair, "\002")
      if (pair[1] == "h") continue
      if (pair[1] == "f") {
        while (sub(/[^\/.][^\/]*\/\.\.\//, "", pair[2])) {}
        sub(/^(\.\/)+/, "", pair[2]); path = pair[2]
      }
      if (pair[1] == "page") sub(/__.*/, "", pair[2])
      if (pair[1] == "l") line = pair[2] + 0
      out = out "\001" pair[1] "\002" pair[2]
    }
    if (path !~ /^rtl\//) next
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
awk -v excl="$exclusions" -v check=$check "$fold" "${passed_data[@]}" >"$out/folded.dat" || exit 1
verilator_coverage --write "$out/merged.dat" "$out/folded.dat" || exit 1

# Annotate the RTL sources
verilator_coverage --annotate "$out/annotated" --annotate-all --annotate-min 1 \
  "$out/merged.dat" >/dev/null || exit 1

# Summarize per file and in total
summary='
  /^C / {
    count = $NF
    type = ""; path = ""; name = ""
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
    }
    files[path] = 1
    if (type == "line" || type == "branch") {
      total[path, type]++; all[type]++
      if (count > 0) { hit[path, type]++; allhit[type]++ }
    } else if (type == "user" || page ~ /^v_user/) {
      covers++
      if (count > 0) coverhit++; else missed = missed sprintf("  %s:%s %s\n", path, line, name)
    }
  }
  function pct(h, t) { return t ? 100 * h / t : 100 }
  END {
    while (("ls rtl/*.sv" | getline path) > 0)
      if (!(path in files) && path !~ /_pkg\.sv$/) unmeasured = unmeasured "  " path "\n"
    printf "%-30s %20s %20s\n", "file", "lines", "branches"
    for (path in files) {
      for (i = ++count_files; i > 1 && order[i - 1] > path; i--) order[i] = order[i - 1]
      order[i] = path
    }
    for (i = 1; i <= count_files; i++) {
      path = order[i]
      printf "%-30s %6.1f%% %5d/%-5d %6.1f%% %5d/%-5d\n", path,
        pct(hit[path, "line"], total[path, "line"]), hit[path, "line"], total[path, "line"],
        pct(hit[path, "branch"], total[path, "branch"]), hit[path, "branch"], total[path, "branch"]
    }
    printf "%-30s %6.1f%% %5d/%-5d %6.1f%% %5d/%-5d\n", "total",
      pct(allhit["line"], all["line"]), allhit["line"], all["line"],
      pct(allhit["branch"], all["branch"]), allhit["branch"], all["branch"]
    printf "cover points: %d of %d hit\n", coverhit, covers
    if (missed != "") printf "cover points never hit:\n%s", missed
    if (unmeasured != "") printf "RTL files without data from a passing test:\n%s", unmeasured
    lines = pct(allhit["line"], all["line"]); branches = pct(allhit["branch"], all["branch"])
    if (lines < target || branches < target || coverhit < covers || unmeasured != "")
      printf "TARGET MISSED: %d%% of lines and branches of every RTL file and every cover point are required\n", target
    else
      printf "target met: %d%% of lines and branches of every RTL file and every cover point\n", target
  }'
report=$out/summary.txt
awk -v target="$target" "$summary" "$out/merged.dat" | tee "$report"
verilator_coverage --report summary "$out/merged.dat" >>"$report"
echo "annotated sources in $out/annotated, summary in $report"
echo "total time $((SECONDS - started)) s"

status=0
[ "$failed" -eq 0 ] || status=1
if grep -q '^TARGET MISSED' "$report"; then
  if [ "${COVERAGE_ALLOW_MISS:-0}" = 1 ]; then
    echo "target missed, allowed by COVERAGE_ALLOW_MISS"
  else
    status=1
  fi
fi
exit $status
