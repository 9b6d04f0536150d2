#!/usr/bin/env bash
# Run every SymbiYosys proof under formal/ and fail unless each one passes
set -u

cd "$(dirname "$0")/.."
build_dir="${BUILD_DIR:-build}/formal"
mkdir -p "$build_dir"

status=0
summary=()

# Run each proof with its default tasks
for sby_file in formal/*.sby; do
  proof="$(basename "$sby_file" .sby)"
  echo "[formal] ${proof}: running"
  log="${build_dir}/${proof}.log"
  sby -f --prefix "${build_dir}/${proof}" "$sby_file" >"$log" 2>&1
  code=$?

  # Report each task's verdict as SymbiYosys wrote it
  while read -r line; do
    echo "[formal] ${proof}: ${line}"
  done < <(grep -E "DONE \(|failed assertion|summary: engine_0 .* returned|Proved|reached cover" "$log" |
    sed -E 's/^SBY [0-9:]+ //')

  if [ "$code" -ne 0 ]; then
    summary+=("FAIL ${proof} (exit ${code}, log ${log})")
    status=1
  else
    summary+=("PASS ${proof}")
  fi
done

# Print the verdicts again at the end
echo "[formal] summary"
for line in "${summary[@]}"; do
  echo "[formal]   ${line}"
done
exit "$status"
