#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# run.sh : run each mutant of the table against its tests
# ----------------------------------------------------------------------------
# Usage: run.sh [UNIT_REGEX]; ONLY=ID_REGEX picks rows, JOBS sets the parallel runs (default:
# the number of processors), MUTANT_TIMEOUT the wall-clock limit of one test run in seconds.
# PROVE=1 runs the equivalence proofs of dv/mutants/equiv, which are skipped otherwise.
# BASE_SIM names the log folder of a make test run of this tree, whose passes stand for the runs
# on the unchanged copy. The copies go to BUILD/mutants (BUILD defaults to build).
# The rows are deliberate test bugs. Each is applied to its own copy of the tree under
# BUILD/mutants/ID, and the product sources are never changed. Exits 1 on any row that neither
# is killed, nor proved equivalent, nor waived, on a row that does not build and on a test that
# fails on the unchanged tree.
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.txt
filter=${1:-.}
only=${ONLY:-.}
jobs=${JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-600}
prove=${PROVE:-0}
base_sim=${BASE_SIM:-}
[[ -z $base_sim ]] || base_sim=$(realpath -m "$base_sim")
run_sim=tools/run_sim.sh
root=$PWD
out=$(realpath -m "${BUILD:-build}")/mutants

# Interpreter of the testbench's frame sets, made absolute because the runs start in a copy
PYTHON=${PYTHON:-python3}
[[ $PYTHON == */* ]] && PYTHON=$(realpath -s "$PYTHON")
export PYTHON

# ============================================================================
# Steps, called from the generated makefile
# ============================================================================

# One test in one copy. A test of a killed row is skipped. The wall-clock limit is a safety net
# behind the testbench's cycle watchdog, and a run that reaches it is never a kill. A failed run
# kills only with a failed check, assertion or watchdog in its log, so that a crash of the
# simulator is no kill.
if [[ ${1:-} == --run ]]; then
  row=$2 name=$3
  shift 3
  copy=$out/$row
  if [[ $row != base && -f $copy/killed ]]; then
    echo "skipped, row already killed" >"$copy/verdict/$name"
    exit 0
  fi
  # A pass of make test on this tree stands for the unchanged copy, when no source is newer
  # than its log. Anything else runs again.
  reused=$base_sim/$name.log
  if [[ $row == base && -n $base_sim && -f $reused ]] &&
    read -r status secs 2>/dev/null <"$base_sim/$name.status" && ((status == 0)) &&
    grep -q "TEST PASSED" "$reused" &&
    [[ -z $(find rtl dv tools Makefile build/frames -newer "$reused" -print -quit) ]]; then
    echo "passed 0 $secs reused" >"$copy/verdict/$name"
    exit 0
  fi
  start=$(date +%s)
  (cd "$copy" && SIM_BUILD=build/sim timeout "$limit" "$run_sim" "$name" "$@" >/dev/null 2>&1)
  status=$?
  log=$copy/build/sim/$name.log
  if ((status == 124)); then verdict=timeout
  elif ((status == 125)); then verdict=nobuild
  elif ((status == 0)) && grep -q "TEST PASSED" "$log" 2>/dev/null; then verdict=passed
  elif grep -qE '^(ERROR|FATAL): |TEST FAILED' "$log" 2>/dev/null; then verdict=failed
  else verdict=crashed
  fi
  echo "$verdict $status $(($(date +%s) - start))" >"$copy/verdict/$name"
  [[ $row != base && $verdict == failed ]] && echo "$name" >>"$copy/killed"
  exit 0
fi

# One equivalence proof, once the row's tests are done and none killed it or failed to build it,
# in a scratch folder that holds the unchanged rtl/ and dv/, with the row's tree in mutant/rtl.
# eqy's own make takes its processors from the jobserver of the run's makefile.
if [[ ${1:-} == --prove ]]; then
  row=$2 proof=$3
  copy=$out/$row
  scratch=$copy/equiv
  [[ -f $copy/killed ]] || grep -qs "^nobuild" "$copy"/verdict/* && exit 0
  rm -rf "$scratch"
  mkdir -p "$scratch/mutant"
  cp -r rtl dv "$scratch/"
  cp -r "$copy/rtl" "$scratch/mutant/"
  start=$(date +%s)
  if [[ $proof == *.eqy ]]; then
    (cd "$scratch" && eqy -f "$proof")
  else
    (cd "$scratch" && yosys -q -l yosys.log -s "$proof")
  fi >"$copy/proof.log" 2>&1
  echo "$? $(($(date +%s) - start))" >"$copy/proof.status"
  exit 0
fi

# ============================================================================
# Copies, one per row with its fault applied
# ============================================================================

# Every row is located on the current sources, with runs of blanks counted as one. A line whose
# old text has moved is found by that text when it occurs exactly once in the file. A row whose
# old text occurs nowhere is GONE and leaves the table.
rm -rf "$out"
mkdir -p "$out"
start_all=$(date +%s)
mapfile -t all_tests < <(awk '!/^#/ && NF {print $1}' dv/tests.txt)
rows=() gone=() broken=()
declare -A tests_of test_line
while read -r name rest; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  test_line[$name]=$rest
done <dv/tests.txt

make_copy() {
  mkdir -p "$1/build" "$1/verdict"
  cp -r rtl dv tools Makefile "$1/"
  ln -s "$root/build/frames" "$1/build/frames"
}

while IFS=$'\t' read -r id kind unit file line old new test; do
  [[ $id == id || $id == \#* ]] && continue
  [[ $unit =~ $filter && $id =~ $only ]] || continue
  copy=$out/$id
  make_copy "$copy"
  where=$(python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
try:
    lines = open(path).read().split("\n")
except OSError:
    print("GONE file missing")
    sys.exit()
def norm(text):
    return " ".join(text.split())
found = [n for n, text in enumerate(lines, 1) if norm(text) == norm(old)]
if number <= len(lines) and norm(lines[number - 1]) == norm(old):
    state = "AT"
elif len(found) == 1:
    state, number = "MOVED", found[0]
elif found:
    print(f"AMBIGUOUS old text on lines {', '.join(map(str, found))}")
    sys.exit()
else:
    print("GONE")
    sys.exit()
text = lines[number - 1]
lines[number - 1] = text[:len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
print(f"{state} {number}")
PY
)
  case $where in
    AT*) ;;
    MOVED*) echo "MOVED     $id $file:$line is now line ${where#MOVED }" ;;
    GONE*)
      echo "GONE      $id $file:$line no longer holds: $old"
      gone+=("$id"); rm -rf "$copy"; continue ;;
    *)
      echo "NO VERDICT $id $file: ${where:-fault not applied}"
      broken+=("$id"); rm -rf "$copy"; continue ;;
  esac
  if cmp -s "$file" "$copy/$file"; then
    echo "NO VERDICT $id $file: the fault leaves the file unchanged"
    broken+=("$id"); rm -rf "$copy"; continue
  fi
  selected=()
  for name in "${all_tests[@]}"; do [[ $name =~ ^($test)$ ]] && selected+=("$name"); done
  if ((${#selected[@]} == 0)); then
    echo "NO VERDICT $id: no test of dv/tests.txt matches $test"
    broken+=("$id"); rm -rf "$copy"; continue
  fi
  tests_of[$id]=${selected[*]}
  rows+=("$id")
  printf '%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$new" >"$copy/row"
done <"$table"

# ============================================================================
# Runs, JOBS at a time
# ============================================================================

# The unchanged tree runs every test that a row uses, so that a kill always means a test that
# passes without the fault. A row with a proof file is proved after its tests, and the proofs
# come first, because they are the longest.
make_copy "$out/base"
declare -A base_tests
rules=()
targets=()
proofs=()
for id in "${rows[@]}"; do
  runs=()
  for name in ${tests_of[$id]}; do
    base_tests[$name]=1
    runs+=("$id/$name")
    rules+=("$id/$name:" "	@$root/dv/mutants/run.sh --run $id $name ${test_line[$name]}")
  done
  targets+=("${runs[@]}")
  proof=$(ls dv/mutants/equiv/"$id".{eqy,ys} 2>/dev/null)
  [[ -n $proof && $prove == 1 ]] || continue
  proofs+=("$id")
  rules+=("$id/prove: ${runs[*]}" "	+@$root/dv/mutants/run.sh --prove $id $proof")
done
for name in "${!base_tests[@]}"; do
  targets=("base/$name" "${targets[@]}")
  rules+=("base/$name:" "	@$root/dv/mutants/run.sh --run base $name ${test_line[$name]}")
done
targets=("${proofs[@]/%//prove}" "${targets[@]}")
{
  echo ".PHONY: all ${targets[*]}"
  echo "all: ${targets[*]}"
  printf '%s\n' "${rules[@]}"
} >"$out/runs.mk"
echo "${#rows[@]} rows, $((${#targets[@]} - ${#proofs[@]})) test runs with the unchanged ones and" \
  "${#proofs[@]} equivalence proofs, $jobs processes at a time"
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -k -j"$jobs" -f "$out/runs.mk" all

# ============================================================================
# Verdicts
# ============================================================================

# A row is KILLED when one of its tests fails by a check, an assertion or the cycle watchdog,
# EQUIVALENT when dv/mutants/equiv/ID.eqy proves it with eqy or ID.ys with Yosys' equiv passes,
# and WAIVED by waived.txt.
base_failed=0
for name in "${!base_tests[@]}"; do
  read -r verdict _ 2>/dev/null <"$out/base/verdict/$name" || verdict=missing
  if [[ $verdict != passed ]]; then
    echo "BASE FAIL $name fails on the unchanged tree ($verdict), so its rows get no kill"
    base_failed=1
  fi
done
reused=$(grep -l " reused$" "$out"/base/verdict/* 2>/dev/null | wc -l)
((reused == 0)) || echo "$reused tests on the unchanged tree take their pass from make test in $base_sim"
waived_count=$(grep -cE '^M[0-9]+ ' "$waived" 2>/dev/null)
if ((${waived_count:-0} > 2)); then
  echo "waived.txt holds $waived_count rows, at most two may be waived"
  base_failed=1
fi

killed=0 equivalent=0 unproved=0 waived_rows=0 survived=0 nobuild=0 timeouts=0
for id in "${rows[@]}"; do
  copy=$out/$id
  IFS=$'\t' read -r _ unit file new <"$copy/row"
  states=() first_kill="" note=""
  for name in ${tests_of[$id]}; do
    read -r verdict _ 2>/dev/null <"$copy/verdict/$name" || verdict=missing
    read -r base _ 2>/dev/null <"$out/base/verdict/$name" || base=missing
    states+=("$verdict")
    if [[ $verdict == failed && $base == passed ]]; then
      [[ -z $first_kill ]] && first_kill=$name
    elif [[ $verdict == failed ]]; then
      note="$note ($name fails on the unchanged tree as well, no kill)"
    fi
  done
  all=" ${states[*]} "
  if [[ $all == *" nobuild "* ]]; then
    echo "NO BUILD  $id $file: $new"; nobuild=$((nobuild + 1)); continue
  fi
  if [[ -n $first_kill ]]; then
    echo "KILLED    $id $unit by $first_kill"; killed=$((killed + 1)); continue
  fi
  [[ $all == *" timeout "* ]] && note="$note (a test reached the ${limit}s wall-clock limit, no kill)"
  [[ $all == *" missing "* ]] && note="$note (a test left no verdict)"
  [[ $all == *" crashed "* ]] && note="$note (a test ended without a check failing, no kill)"
  proof=$(ls dv/mutants/equiv/"$id".{eqy,ys} 2>/dev/null)
  if [[ -n $proof && $prove != 1 && -z $note ]]; then
    echo "NOT PROVED $id $unit, not proved in this run, no test killed it ($proof, make mutants-equiv)"
    unproved=$((unproved + 1)); continue
  fi
  if [[ -n $proof && $prove == 1 ]]; then
    read -r status secs 2>/dev/null <"$copy/proof.status" || status=missing
    if [[ $status == 0 ]] && { [[ -f $copy/equiv/$id/PASS ]] && grep -q "DONE (PASS" "$copy/proof.log" ||
      grep -q "Equivalence successfully proven" "$copy/equiv/yosys.log" 2>/dev/null; }; then
      echo "EQUIVALENT $id $unit, proved by $proof in ${secs}s$note"
      equivalent=$((equivalent + 1)); continue
    fi
    echo "            $id: $proof did not prove it (exit $status), see $copy/proof.log"
  fi
  if grep -q "^$id " "$waived" 2>/dev/null; then
    echo "WAIVED    $id $unit ($(grep "^$id " "$waived" | cut -d' ' -f2-))$note"
    waived_rows=$((waived_rows + 1)); continue
  fi
  [[ $all == *" timeout "* ]] && timeouts=$((timeouts + 1))
  echo "SURVIVED  $id $unit $file: $new$note"; survived=$((survived + 1))
done

echo "rows $((${#rows[@]} + ${#gone[@]} + ${#broken[@]})): killed $killed, equivalent $equivalent," \
  "not proved in this run $unproved, waived $waived_rows, survived $survived ($timeouts with a time-out), not built $nobuild," \
  "gone ${#gone[@]}, not decided ${#broken[@]}; $(($(date +%s) - start_all))s"
((${#gone[@]} == 0)) || echo "gone rows must leave the table: ${gone[*]}"
((${#rows[@]} + ${#broken[@]} > 0)) || { echo "no mutant ran"; exit 1; }

# A gone row fails the run until it leaves the table, so that no row stops running unseen. A run
# of the whole table must run at least the 30 rows of the requirements.
short=0
if [[ $filter == . && $only == . ]] && ((${#rows[@]} < 30)); then
  echo "only ${#rows[@]} rows ran, the requirements ask for 30"
  short=1
fi
((survived == 0 && nobuild == 0 && ${#broken[@]} == 0 && ${#gone[@]} == 0 && base_failed == 0 &&
  short == 0))
