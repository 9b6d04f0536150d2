#!/usr/bin/env bash
# Run every SymbiYosys task under formal/ in parallel and fail unless each one passes
#
# usage: run.sh [REGEX]   (FORMAL_JOBS sets the tasks run at once, BUILD_DIR the output)
set -u

cd "$(dirname "$0")/.."
build_dir="${BUILD_DIR:-build}/formal"
jobs="${FORMAL_JOBS:-$(nproc)}"
cpu_limit="${FORMAL_CPU_LIMIT:-2400}"
pattern="${1:-.}"
mkdir -p "$build_dir"
export build_dir cpu_limit

# Print the value of a section entry for one task: a line tagged with the task wins
task_option() {
  local file=$1 section=$2 task=$3 key=$4
  awk -v section="[$section]" -v task="$task" -v key="$key" '
    /^\[/ { inside = ($0 == section); next }
    !inside || /^[[:space:]]*(#|$)/ { next }
    {
      line = $0
      tagged = 0
      if (match(line, /^[A-Za-z0-9_]+:/)) {
        tag = substr(line, 1, RLENGTH - 1)
        if (tag != task) next
        line = substr(line, RLENGTH + 1)
        tagged = 1
      }
      sub(/^[[:space:]]+/, "", line)
      if (key != "" && index(line, key " ") != 1) next
      value = (key == "") ? line : substr(line, length(key) + 2)
      if (tagged) { found = value } else if (found == "") { plain = value }
    }
    END { print (found != "") ? found : plain }
  ' "$file"
}
export -f task_option

# Run one task and write its verdict line
run_task() {
  local sby_file=$1 task=$2
  local proof name log start verdict mode depth engine kept limit code cpu
  proof=$(basename "$sby_file" .sby)
  name="${proof}_${task}"
  log="${build_dir}/${name}.log"
  start=$SECONDS
  echo "[formal] ${name}: running"

  # Limit each process of the task to its processor time, so that a loaded machine cannot
  # fail a proof. sby stops the task at its own wall-clock time-out, and the outer limit
  # catches a hang around it. Each task gets a work folder of its own, and with it its own
  # status database, because tasks of one file that share a database can remove its tables
  # under each other when they start together.
  limit=$(task_option "$sby_file" options "$task" timeout)
  dv/slot.sh bash -c 'ulimit -t "$1"; shift; exec "$@"' _ "${cpu_limit}" \
    timeout $((${limit:-7200} + 120)) /usr/bin/time -o "${build_dir}/${name}.cpu" -f '%U %S' \
    sby -f -d "${build_dir}/${name}" "$sby_file" "$task" >"$log" 2>&1
  code=$?
  cpu=$(awk 'NF == 2 { printf "%d", $1 + $2 }' "${build_dir}/${name}.cpu" 2>/dev/null)

  verdict=$(sed -nE 's/.*DONE \(([A-Z]+), rc=[0-9]+\).*/\1/p' "$log" | tail -n 1)
  [ -n "$verdict" ] || verdict="ERROR"
  [ "$code" -eq 124 ] && verdict="TIMEOUT"
  [ "$code" -ne 0 ] && [ "$verdict" = "PASS" ] && verdict="ERROR"

  mode=$(task_option "$sby_file" options "$task" mode)
  depth=$(task_option "$sby_file" options "$task" depth)
  engine=$(task_option "$sby_file" engines "$task" "")
  case "$mode" in
    prove)
      if [[ "$engine" == smtbmc* ]]; then
        depth="induction (k-induction to ${depth:-20})"
      else
        depth="induction"
      fi
      ;;
    *) depth="depth ${depth:-20}" ;;
  esac

  # A proof that kept no assertion proves nothing
  if [ "$mode" != "cover" ] && [ "$verdict" = "PASS" ]; then
    kept=$(grep -c 'cell \$assert' "${build_dir}/${name}/model/design_prep.il" 2>/dev/null)
    if [ "${kept:-0}" -eq 0 ]; then
      verdict="NO_ASSERTIONS"
    fi
  fi

  printf '%s\t%s\t%s\t%s\t%s\t%s s\t%s s cpu\n' "$verdict" "$name" "$mode" "$depth" "$engine" \
    "$((SECONDS - start))" "${cpu:-?}" >"${build_dir}/${name}.verdict"
  echo "[formal] ${name}: ${verdict}, ${mode}, ${depth}, ${engine}, $((SECONDS - start)) s," \
    "${cpu:-?} s cpu"
}
export -f run_task

# List every task of every proof
tasks=()
for sby_file in formal/*.sby; do
  while read -r task; do
    [ -n "$task" ] && tasks+=("${sby_file} ${task}")
  done < <(awk '
    /^\[/ { inside = ($0 == "[tasks]"); next }
    inside && !/^[[:space:]]*(#|$)/ { sub(/:.*/, ""); print $1 }
  ' "$sby_file")
done
mapfile -t tasks < <(printf '%s\n' "${tasks[@]}" | awk -v p="$pattern" '{ n = $1; sub(/.*\//, "", n); sub(/\.sby$/, "", n); if ((n "_" $2) ~ p) print }')
if [ "${#tasks[@]}" -eq 0 ]; then
  echo "[formal] no task matches '${pattern}'"
  exit 1
fi

# Start the deepest bounded checks first, as they take longest
mapfile -t tasks < <(for entry in "${tasks[@]}"; do
  read -r sby_file task <<<"$entry"
  mode=$(task_option "$sby_file" options "$task" mode)
  depth=$(task_option "$sby_file" options "$task" depth)
  [ "$mode" = "bmc" ] || depth=0
  printf '%s %s\n' "${depth:-20}" "$entry"
done | sort -s -k1,1nr | cut -d' ' -f2-)

echo "[formal] ${#tasks[@]} tasks, ${jobs} at a time"
start=$SECONDS
rm -f "${build_dir}"/*.verdict
printf '%s\n' "${tasks[@]}" | xargs -d '\n' -P "$jobs" -I{} bash -c 'run_task $1' _ {}

# Summarize, one line a task
status=0
echo "[formal] summary (verdict, task, mode, depth, engine, wall time, processor time)"
for entry in "${tasks[@]}"; do
  read -r sby_file task <<<"$entry"
  name="$(basename "$sby_file" .sby)_${task}"
  if [ -f "${build_dir}/${name}.verdict" ]; then
    line=$(cat "${build_dir}/${name}.verdict")
  else
    line="ERROR	${name}	no verdict written"
  fi
  echo "[formal]   ${line}"
  [[ "$line" == PASS* ]] || status=1
done
echo "[formal] wall time $((SECONDS - start)) s"
exit "$status"
