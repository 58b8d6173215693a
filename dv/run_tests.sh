#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# run_tests.sh : run the listed tests and tally the results
# ----------------------------------------------------------------------------
# Usage: run_tests.sh LIST [FILTER]
# LIST lines: NAME FILELIST TOP DUT SEED [PLUSARGS..], '#' comments. A test passes only when
# the simulator exits 0 and the log holds the line "TEST PASSED". A test named in the README's
# known-issues list as "Failing test ``NAME``" may fail without failing the run; it is reported
# either way.
set -u
list=$1
filter=${2:-}
run_sim=${RUN_SIM:-tools/run_sim.sh}
out=${SIM_BUILD:-build/sim}
known_names=$(grep -oE 'Failing test ``[^`]+``' README.rst 2>/dev/null | sed 's/Failing test ``//; s/``//')
pass=0 fail=0 kfail=0 kpass=0
failed=()
while read -r name filelist top dut seed args; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  [[ -n "$filter" && ! "$name" =~ $filter ]] && continue
  start=$(date +%s)
  # shellcheck disable=SC2086
  "$run_sim" "$name" "$filelist" "$top" "$dut" "$seed" $args
  status=$?
  secs=$(( $(date +%s) - start ))
  log="$out/$name.log"
  ok=0
  if [[ $status -eq 0 ]] && grep -q "TEST PASSED" "$log"; then ok=1; fi
  is_known=0
  if grep -qxF "$name" <<<"$known_names"; then is_known=1; fi
  if (( ok && !is_known )); then pass=$((pass+1)); echo "PASS        $name (${secs}s)"
  elif (( ok && is_known )); then kpass=$((kpass+1)); echo "PASS        $name (${secs}s, listed as known failing)"
  elif (( is_known )); then kfail=$((kfail+1)); echo "KNOWN FAIL  $name (${secs}s) see $log"
  else fail=$((fail+1)); failed+=("$name"); echo "FAIL        $name (${secs}s) see $log"; tail -n 20 "$log"
  fi
done <"$list"
echo "passed $pass, failed $fail, known failing $kfail, known failing that passed $kpass"
(( pass + kfail + kpass + fail > 0 )) || { echo "no test ran"; exit 1; }
(( fail == 0 ))
