#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# gls.sh : Poppy runs of a gate-level netlist of ksc_top
# ----------------------------------------------------------------------------
# Usage: tools/gls.sh NETLIST [TEST]   (from the repository root)
# Runs the reset test from X (tools/gls_reset.f) and one top-level test (TEST, default regs)
# on NETLIST with the ASAP7 cell models and no specify blocks, in four states and with no
# random start. MACRO_MODELS names the simulation models of the RAM macros, if the
# netlist has them. A run passes on exit 0 with TEST PASSED in its log, in build/gls.
set -uo pipefail
[[ $# -ge 1 ]] || { echo "usage: $0 NETLIST [TEST]" >&2; exit 2; }
netlist=$1
test=${2:-regs}
out=${BUILD:-build}/gls
cells=${FLOW_HOME:?FLOW_HOME not set}/platforms/asap7/verilog/stdcell
mkdir -p "$out"
[[ -f $netlist ]] || { echo "FAIL  no netlist $netlist"; exit 1; }

# The netlist's top is renamed, as dv/gls/ksc_gls_shell.sv takes its name
sed 's/^module ksc_top(/module ksc_top_netlist(/' "$netlist" >"$out/netlist.v"
grep -q '^module ksc_top_netlist(' "$out/netlist.v" || { echo "FAIL  no module ksc_top in $netlist"; exit 1; }
models=("$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v" ${MACRO_MODELS:-})

status=0
run() {
  local name=$1 filelist=$2 top=$3
  shift 3
  local start=$(date +%s) code=0
  poppy sim -f "$filelist" "$out/netlist.v" "${models[@]}" -nospecify --top "$top" --seed 1 \
    --cache "$out/cache" "$@" >"$out/$name.log" 2>&1 || code=$?
  local secs=$(( $(date +%s) - start ))
  if [[ $code -eq 0 ]] && grep -q "TEST PASSED" "$out/$name.log"; then
    echo "PASS  $name (${secs}s)"
  else
    echo "FAIL  $name (${secs}s, exit $code), see $out/$name.log"
    status=1
  fi
}

run gls_reset tools/gls_reset.f ksc_gls_reset_tb
run "gls_top_$test" tools/gls_top.f ksc_tb_top +TEST="$test" +SEED=1
exit $status
