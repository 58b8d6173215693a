#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# run_sim.sh : one testbench run in Poppy from a random start state
# ----------------------------------------------------------------------------
# Usage: run_sim.sh NAME FILELIST TOP DUT_MODULE SEED [PLUSARGS..]
# PYTHON (default python3) is passed to the testbench as +PYTHON, the interpreter of its frame sets.
# The DUT module starts from a random two-state value drawn from SEED. Poppy exits 1 on
# $error or a failed assertion; the log goes to $SIM_BUILD/NAME.log. A design that Poppy refuses
# to compile exits 125 here, so that the mutant flow can tell a build error from a failed test.
set -u
name=$1 filelist=$2 top=$3 dut=$4 seed=$5
shift 5
out=${SIM_BUILD:-build/sim}
mkdir -p "$out"
log="$out/$name.log"
# The log is cut at 200 MB, because a design that fails every cycle can print without end; the
# cut ends the run, which then counts as failed.
rm -f "$out/$name.poppy_status"

# Interpreter of the frame sets, made absolute because the mutant runs start in a copy
python=${PYTHON:-python3}
[[ $python == */* ]] && python=$(realpath -s "$python")

poppy sim -f "$filelist" --top "$top" --seed "$seed" \
  --two-state=random:"$seed" --two-state-module "$dut" \
  --cache "$out/cache/$name" --status "$out/$name.poppy_status" "$@" +PYTHON="$python" 2>&1 |
  head -c 200000000 >"$log"
status=${PIPESTATUS[0]}
if ((status != 0)) && [[ $(head -c 7 "$out/$name.poppy_status" 2>/dev/null) == refused ]]; then
  exit 125
fi
exit $status
