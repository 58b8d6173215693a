#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# run_sim.sh : one testbench run in Poppy from a random start state
# ----------------------------------------------------------------------------
# Usage: run_sim.sh NAME FILELIST TOP DUT_MODULE SEED [PLUSARGS..]
# The DUT module starts from a random two-state value drawn from SEED. Poppy exits 1 on
# $error or a failed assertion; the log goes to $SIM_BUILD/NAME.log.
set -u
name=$1 filelist=$2 top=$3 dut=$4 seed=$5
shift 5
out=${SIM_BUILD:-build/sim}
mkdir -p "$out"
log="$out/$name.log"
poppy sim -f "$filelist" --top "$top" --seed "$seed" \
  --two-state=random:"$seed" --two-state-module "$dut" \
  --cache "$out/cache/$name" "$@" >"$log" 2>&1
status=$?
exit $status
