#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# check_tools.sh : every tool of the checks is on PATH
# ----------------------------------------------------------------------------
set -u
missing=0
for tool in verilator verilator_coverage slang poppy gatesyn sby eqy yosys bitwuzla g++ make; do
  command -v "$tool" >/dev/null || { echo "missing tool: $tool"; missing=1; }
done
exit $missing
