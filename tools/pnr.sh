#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# pnr.sh : gatesyn and laypnr under OpenROAD-flow-scripts
# ----------------------------------------------------------------------------
# Usage: tools/pnr.sh UNIT [UNIT..]   (from the repository root)
# Each unit is synthesized by gatesyn --orfs from the settings in syn/config.mk, then
# placed and routed by the stock flow with laypnr as OPENROAD_EXE, in build/pnr/UNIT.
# The port delays of syn/ksc_top.sdc count from the clock at one register, so laypnr's
# alignment of virtual clocks is left off (PNR_ALIGN_VIRTUAL_CLOCKS=0).
# BUILD may be relative to the root or absolute. THREADS sets NUM_CORES (2). STEPS=layout skips
# synthesis and reuses the netlist. STEPS=resume also keeps the finished stages of the last layout
# and goes on from the first stage without a result, such as after a run killed for memory.
set -euo pipefail
[[ $# -ge 1 ]] || { echo "usage: $0 UNIT [UNIT..]" >&2; exit 2; }
root=$(pwd)
threads=${THREADS:-2}
steps=${STEPS:-all}
build=${BUILD:-build}
[[ $build == /* ]] || build=$root/$build
flow=(make -f "${FLOW_HOME:?FLOW_HOME not set}/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  POST_DETAIL_ROUTE_TCL="$root/tools/route_repair.tcl"
  NUM_CORES="$threads" PNR_ALIGN_VIRTUAL_CLOCKS=0)

failed=()
for unit in "$@"; do
  work=$build/pnr/$unit
  netlist=$work/synth/$unit.v
  vars=(DESIGN_NAME="$unit" WORK_HOME="$work")
  start=$(date +%s)

  # Synthesis, and the reference of the equivalence check
  if [[ $steps == all ]]; then
    rm -rf "$work"
    mkdir -p "$work/synth"
    if ! "${flow[@]}" "${vars[@]}" YOSYS_EXE="$(command -v gatesyn)" \
      RUN_YOSYS_ARGS="--orfs -o $netlist" SYNTH_GATESYN_STAGES="$work/synth/stages" \
      run-yosys >"$work/synth.log" 2>&1; then
      echo "FAIL  $unit: synthesis, see $work/synth.log"
      failed+=("$unit")
      continue
    fi
  fi

  # Layout, then the sign-off check of its reports. The flow redoes every stage unless the
  # synthesis results are marked old with -o.
  keep=()
  if [[ $steps == resume ]]; then
    base=$work/results/asap7/$unit/base
    keep=(-o "$base/1_2_yosys.v" -o "$base/1_2_yosys.sdc")
  else
    rm -rf "$work/results" "$work/logs" "$work/reports" "$work/objects"
    : >"$work/pnr.log"
  fi
  if ! "${flow[@]}" "${vars[@]}" PNR_NETLIST="$netlist" OPENROAD_EXE="$(command -v laypnr)" \
    "${keep[@]}" finish >>"$work/pnr.log" 2>&1; then
    echo "FAIL  $unit: layout, see $work/pnr.log"
    failed+=("$unit")
    continue
  fi
  secs=$(( $(date +%s) - start ))

  # Largest peak memory of the stages, from the flow's timing line in each log
  peak=$(grep -ho 'Peak memory: [0-9]*KB' "$work"/logs/asap7/"$unit"/base/*.log |
    tr -dc '0-9\n' | sort -n | tail -1 || true)
  if [[ -n $peak ]]; then
    figures="$secs s, peak $(( peak / 1024 )) MB"
  else
    figures="$secs s, peak memory not logged"
  fi
  if syn/check_layout.sh "$work/reports/asap7/$unit/base" >"$work/check.txt" 2>&1; then
    echo "PASS  $unit (${figures}): $(paste -sd ' ' "$work/check.txt")"
  else
    echo "FAIL  $unit (${figures}): $(paste -sd ' ' "$work/check.txt")"
    failed+=("$unit")
  fi
done
[[ ${#failed[@]} -eq 0 ]] || { echo "failed: ${failed[*]}"; exit 1; }
