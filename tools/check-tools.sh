#!/usr/bin/env bash
# Fail when a tool of the flow is missing
set -euo pipefail
for cmd in verilator verilator_coverage slang verible-verilog-format poppy gatesyn sby yosys; do
  command -v "$cmd" >/dev/null || {
    echo "missing tool: $cmd"
    exit 1
  }
done
echo "tools: $(poppy --version 2>&1 | head -n 1); $(gatesyn --version 2>&1 | head -n 1)"
