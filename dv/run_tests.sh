#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# run_tests.sh : run the listed tests and tally the results
# ----------------------------------------------------------------------------
# Usage: run_tests.sh LIST [FILTER]
# LIST lines: NAME FILELIST TOP DUT SEED [PLUSARGS..], '#' comments. A test passes only when
# the simulator exits 0 and the log holds the line "TEST PASSED". A test named in the README's
# known-issues list as "Failing test ``NAME``" may fail without failing the run; it is reported
# either way. Tests run JOBS at a time (default: the number of processors), the longest first
# by the seconds in dv/test_seconds.txt, and a test missing there first of all. When RUN_ONLY
# is set (a regular expression matched in full), the other selected tests are only listed,
# because the coverage run checks them (SIM_ONCE in the Makefile).
set -u
list=$1
filter=${2:-}
run_only=${RUN_ONLY:-}
run_sim=${RUN_SIM:-tools/run_sim.sh}
out=${SIM_BUILD:-build/sim}
jobs=${JOBS:-$(nproc)}
known_names=$(tr '\n' ' ' <README.rst 2>/dev/null | grep -oE 'Failing test +``[^`]+``' |
  sed -E 's/Failing test +``//; s/``//')
mkdir -p "$out"

# Selected tests
selected=() elsewhere=()
while read -r name rest; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  [[ -n "$filter" && ! "$name" =~ $filter ]] && continue
  if [[ -n "$run_only" && ! "$name" =~ ^($run_only)$ ]]; then elsewhere+=("$name"); continue; fi
  selected+=("$name $rest")
done <"$list"
if (( ${#elsewhere[@]} > 0 )); then
  echo "${#elsewhere[@]} tests are checked by the coverage run, not here: ${elsewhere[*]}"
  (( ${#selected[@]} > 0 )) || exit 0
fi
(( ${#selected[@]} > 0 )) || { echo "no test selected"; exit 1; }

# Results of an earlier run are removed first, so that a run that leaves none fails
for line in "${selected[@]}"; do
  rm -f "$out/${line%% *}.status" "$out/${line%% *}.log"
done

# One run, status and seconds into NAME.status
run_one() {
  local name filelist top dut seed args start status
  read -r name filelist top dut seed args <<<"$1"
  start=$(date +%s)
  # shellcheck disable=SC2086
  "$run_sim" "$name" "$filelist" "$top" "$dut" "$seed" $args
  status=$?
  echo "$status $(( $(date +%s) - start ))" >"$out/$name.status"
}
export -f run_one
export run_sim out
printf '%s\n' "${selected[@]}" |
  awk 'NR == FNR { if (!/^#/) seconds[$1] = $2; next }
       { print ($1 in seconds ? seconds[$1] : 1e9), $0 }' dv/test_seconds.txt - |
  sort -s -k1,1gr | cut -d' ' -f2- | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}

# Tally
pass=0 fail=0 kfail=0 kpass=0
: >"$out/seconds.txt"
for line in "${selected[@]}"; do
  name=${line%% *}
  log="$out/$name.log"
  read -r status secs <"$out/$name.status" 2>/dev/null || { status=1; secs=0; }
  echo "$name $secs" >>"$out/seconds.txt"
  ok=0
  if [[ $status -eq 0 ]] && grep -q "TEST PASSED" "$log"; then ok=1; fi
  is_known=0
  if grep -qxF "$name" <<<"$known_names"; then is_known=1; fi
  if (( ok && !is_known )); then pass=$((pass+1)); echo "PASS        $name (${secs}s)"
  elif (( ok && is_known )); then kpass=$((kpass+1)); echo "PASS        $name (${secs}s, listed as known failing)"
  elif (( is_known )); then kfail=$((kfail+1)); echo "KNOWN FAIL  $name (${secs}s) see $log"
  else fail=$((fail+1)); echo "FAIL        $name (${secs}s) see $log"; tail -n 20 "$log"
  fi
done
echo "passed $pass, failed $fail, known failing $kfail, known failing that passed $kpass"
(( fail == 0 ))
