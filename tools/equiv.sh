#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# equiv.sh : eqcheck of each routed netlist against its RTL
# ----------------------------------------------------------------------------
# Usage: tools/equiv.sh UNIT [UNIT..]   (from the repository root, after tools/pnr.sh)
# The reference is written by gatesyn --orfs -ref from the same flow settings. eqcheck
# runs in build/pnr/UNIT/eq with its inputs in eq/in, as it refuses inputs in its own
# folder. Only exit 0 passes. BUILD may be relative to the root or absolute. BUDGET sets
# budget_wall_s (1800).
set -euo pipefail
[[ $# -ge 1 ]] || { echo "usage: $0 UNIT [UNIT..]" >&2; exit 2; }
root=$(pwd -P)
build=${BUILD:-build}
[[ $build == /* ]] || build=$root/$build
budget=${BUDGET:-1800}
threads=${THREADS:-2}
flow=(make -f "${FLOW_HOME:?FLOW_HOME not set}/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  NUM_CORES="$threads")

# Slow-corner Liberty of the flow, macros included
libs() {
  "${flow[@]}" DESIGN_NAME="$1" WORK_HOME="$2" print-WC_LIB_FILES 2>/dev/null |
    sed -n 's/^WC_LIB_FILES *[:=] *//p'
}

failed=()
for unit in "$@"; do
  work=$build/pnr/$unit
  eq=$work/eq
  final=$work/results/asap7/$unit/base/6_final.v
  [[ -f $final ]] || { echo "FAIL  $unit: no routed netlist $final"; failed+=("$unit"); continue; }
  rm -rf "$eq"
  mkdir -p "$eq/in"

  if ! "${flow[@]}" DESIGN_NAME="$unit" WORK_HOME="$work" YOSYS_EXE="$(command -v gatesyn)" \
    RUN_YOSYS_ARGS="--orfs -ref $eq/in/ref.v" run-yosys >"$eq/ref.log" 2>&1; then
    echo "FAIL  $unit: reference, see $eq/ref.log"
    failed+=("$unit")
    continue
  fi
  cp "$final" "$eq/in/net.v"
  cp -r "$work/synth/stages" "$eq/in/stages"

  liberty=$(libs "$unit" "$work" | tr -s ' ' '\n' | sed '/^$/d' | sed "s/.*/'&'/" | paste -sd, -)
  [[ -n $liberty ]] || { echo "FAIL  $unit: no Liberty files from the flow"; failed+=("$unit"); continue; }
  cat >"$eq/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$liberty]
mode: replace
golden_x: GOLDEN_X
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $threads
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

  # First with golden_x free. Where that ends without an answer and the findings name an x of
  # the reference (a read past an array's end, an undriven net), the x may take any value, as
  # gatesyn help ref asks; that pass says less, and the line tells so.
  start=$(date +%s)
  golden_x=free
  status=0
  sed -i "s/GOLDEN_X/$golden_x/" "$eq/job.yaml"
  (cd "$eq" && eqcheck --config job.yaml >out.txt 2>&1) || status=$?
  if [[ $status -eq 2 ]] && grep -qE '^(x|undriven|full_case|parallel_case) ' "$eq/in/ref.v.found"; then
    golden_x=dont_care
    status=0
    sed -i "s/^golden_x: .*/golden_x: $golden_x/" "$eq/job.yaml"
    (cd "$eq" && eqcheck --config job.yaml >out.txt 2>&1) || status=$?
  fi
  secs=$(( $(date +%s) - start ))
  verdict=$(grep -o 'Verdict: .*' "$eq/out.txt" | cut -c1-80 || true)
  if [[ $status -eq 0 ]]; then
    echo "PASS  $unit (${secs}s, golden_x $golden_x): ${verdict:-no verdict line}"
  else
    echo "FAIL  $unit (${secs}s, exit $status): ${verdict:-see $eq/out.txt}"
    failed+=("$unit")
  fi
done
[[ ${#failed[@]} -eq 0 ]] || { echo "failed: ${failed[*]}"; exit 1; }
