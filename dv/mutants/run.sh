#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# run.sh : run each mutant of the table against its test
# ----------------------------------------------------------------------------
# Usage: run.sh [UNIT_REGEX]. These are deliberate test bugs, each applied to a copy of the
# tree under build/mutants; the product sources are never changed. A mutant is killed when its
# test fails (checks, assertions or the testbench's cycle watchdog). A compile error is no kill.
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.txt
filter=${1:-.}
only=${ONLY:-}
root=$PWD
killed=0 survived=0 nobuild=0 skipped=0
while IFS=$'\t' read -r id kind unit file line old new test; do
  [[ "$id" == id ]] && continue
  if [[ ! "$unit" =~ $filter ]] || [[ -n "$only" && ! "$id" =~ $only ]]; then skipped=$((skipped+1)); continue; fi
  copy=build/mutants/$id
  rm -rf "$copy"
  mkdir -p "$copy/build"
  cp -r rtl dv tools Makefile "$copy/"
  ln -s "$root/build/frames" "$copy/build/frames"
  if ! python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
text = lines[number - 1]
if text.strip() != old:
    sys.exit(f"line {number} of {path} no longer reads: {old}")
lines[number - 1] = text[:len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
PY
  then echo "GONE      $id $file:$line"; nobuild=$((nobuild+1)); continue; fi
  (cd "$copy" && SIM_BUILD=build/sim dv/run_tests.sh dv/tests.txt "^$test\$" >build/run.log 2>&1)
  status=$?
  if grep -qE '^[^ ]+:[0-9]+: error:' "$copy"/build/sim/*.log 2>/dev/null; then
    echo "NO BUILD  $id $file:$line"; nobuild=$((nobuild+1))
  elif (( status != 0 )); then
    echo "KILLED    $id $unit by $test"; killed=$((killed+1))
  elif [[ -f $waived ]] && grep -q "^$id " "$waived"; then
    echo "WAIVED    $id $unit ($(grep "^$id " "$waived" | cut -d' ' -f2-))"
  else
    echo "SURVIVED  $id $unit $file:$line: $new"; survived=$((survived+1))
  fi
done <"$table"
echo "killed $killed, survived $survived, not built $nobuild, other units $skipped"
(( killed + survived + nobuild > 0 )) || { echo "no mutant ran"; exit 1; }
(( survived == 0 && nobuild == 0 ))
