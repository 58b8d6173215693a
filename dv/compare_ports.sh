#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# compare_ports.sh : port traces of two RTL trees compared
# ----------------------------------------------------------------------------
# Usage: compare_ports.sh OLD_TREE NEW_TREE [FILTER]
# Runs each top-level test of dv/tests.txt whose name matches FILTER once on the RTL of each
# tree, both with this testbench and the test's own seed and plusargs, one run at a time, and
# compares the two +PORT_TRACE files. SEED, when set, replaces the seed of every test. A test
# counts as the same only when both runs leave a trace, end with the same status and their
# traces are equal. Exits 1 otherwise.
set -u
(( $# >= 2 )) || { echo "usage: compare_ports.sh OLD_TREE NEW_TREE [FILTER]"; exit 1; }
repo=$(realpath "$(dirname "$0")/..")
old=$(realpath "$1") new=$(realpath "$2")
filter=${3:-}
out=$(realpath -m "${SIM_BUILD:-$repo/build/ports}")
[[ -d $old/rtl && -d $new/rtl ]] || { echo "no rtl/ in $old or $new"; exit 1; }

# Each side runs in a folder of its own that holds the tree's rtl/ and this testbench, and both
# share one frame set folder, so that they read the same stimulus
for side in old new; do
  mkdir -p "$out/$side/build" "$out/stim"
  ln -sfn "${!side}/rtl" "$out/$side/rtl"
  ln -sfn "$repo/dv" "$out/$side/dv"
  ln -sfn "$repo/tools" "$out/$side/tools"
  ln -sfn "$(realpath "$repo/build/frames")" "$out/$side/build/frames"
  ln -sfn "$out/stim" "$out/$side/build/tb"
done

# Selected tests
tests=()
while read -r name filelist top dut seed args; do
  [[ -z "$name" || "$name" == \#* || "$top" != ksc_tb_top ]] && continue
  [[ -n "$filter" && ! "$name" =~ $filter ]] && continue
  tests+=("$name $filelist $top $dut $seed $args")
done <"$repo/dv/tests.txt"
(( ${#tests[@]} > 0 )) || { echo "no test selected"; exit 1; }

failed=0
for line in "${tests[@]}"; do
  read -r name filelist top dut seed args <<<"$line"
  if [[ -n ${SEED:-} ]]; then
    args=${args//+SEED=$seed/+SEED=$SEED}
    seed=$SEED
  fi
  for side in old new; do
    rm -f "$out/$side/$name.trace"
    # shellcheck disable=SC2086
    (cd "$out/$side" && SIM_BUILD="$out/$side" tools/run_sim.sh "$name" "$filelist" "$top" "$dut" "$seed" \
      $args +PORT_TRACE="$out/$side/$name.trace")
    echo $? >"$out/$side/$name.status"
  done

  # Verdict
  old_status=$(<"$out/old/$name.status") new_status=$(<"$out/new/$name.status")
  if [[ ! -s $out/old/$name.trace || ! -s $out/new/$name.trace ]]; then
    echo "FAIL $name: no trace (status $old_status and $new_status)"
  elif difference=$(cmp "$out/old/$name.trace" "$out/new/$name.trace" 2>&1); then
    if [[ $old_status == "$new_status" ]]; then
      echo "same $name: $(wc -l <"$out/old/$name.trace") lines, status $old_status"
      continue
    fi
    echo "FAIL $name: same trace, status $old_status and $new_status"
  else
    # Where one trace ends first, cmp names its last whole line
    number=$(sed -E 's/.* line ([0-9]+)$/\1/' <<<"$difference")
    [[ $difference == *EOF*", line "* ]] && number=$((number + 1))
    echo "DIFFERENT $name: line $number, status $old_status and $new_status"
    for side in old new; do
      text=$(sed -n "${number}p" "$out/$side/$name.trace" | cut -c1-160)
      echo "  $side: ${text:-end of trace}"
    done
  fi
  failed=1
done
exit $failed
