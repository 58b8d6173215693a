#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# coverage.sh : line, branch and cover-point coverage in Verilator
# ----------------------------------------------------------------------------
# Usage: coverage.sh [LIST] [FILTER]. LIST defaults to dv/tests.txt. Figures are computed as
# dv/coverage.rst describes. Exits 1 on a testbench that does not build, a failed test that the
# README does not list as failing, an unparsed data line, a bad waiver, an unhit cover point, or a
# figure below its target. Builds and tests run JOBS at a time (default: the number of
# processors).
set -u
script=$(realpath "$0")
out=${COVERAGE_OUT:-$(realpath "$(dirname "$0")/..")/build/coverage}
vflags=(--binary --timing --assert --coverage-line --coverage-user -Wno-fatal
  --x-initial unique --x-assign unique)

# ============================================================================
# Steps, called from the generated makefile in the copied sources
# ============================================================================

# Processor seconds of the step's children so far into cpu. times must run in this shell, not in
# a pipe or a command substitution, which would count their own children only.
cpu_seconds() {
  local file
  file=$(mktemp)
  times >"$file"
  cpu=$(awk 'NR == 2 {
    split($1, user, /[ms]/)
    split($2, kernel, /[ms]/)
    printf "%d", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2]
  }' "$file")
  rm -f "$file"
}

# One build on THREADS threads, with twice as many C++ files when it has more than one, and its
# model code compiled at OPT. A failed build leaves a marker, so that its tests are reported as
# not built.
if [[ ${1:-} == --build ]]; then
  obj=$2 threads=$3 opt=$4 filelist=$5 top=$6
  shift 6
  t0=$(date +%s)
  groups=$((threads > 1 ? 2 * threads : 1))
  if verilator "${vflags[@]}" -j "$threads" --output-groups "$groups" -f "$filelist" \
    --top-module "$top" "$@" -MAKEFLAGS "OPT_FAST=$opt" \
    -Mdir "$out/obj/$obj" -o sim >"$out/obj/$obj.build.log" 2>&1; then
    find "$out/obj/$obj" -type f ! -name sim -delete
    cpu_seconds
    echo "BUILD       $obj ($(($(date +%s) - t0))s, ${cpu}s of processor time)"
  else
    echo "BUILD FAIL  $obj ($filelist, top $top), see $out/obj/$obj.build.log"
    grep -m 5 '%Error' "$out/obj/$obj.build.log"
    echo failed >"$out/obj/$obj.failed"
  fi
  touch "$out/obj/$obj.done"
  exit 0
fi

# One test. The wall-clock limit is only a safety net behind the testbench's cycle watchdog, and
# a run that reaches it fails like any other.
if [[ ${1:-} == --run ]]; then
  name=$2 obj=$3 seed=$4
  shift 4
  t0=$(date +%s)
  status=1
  if [[ -f $out/obj/$obj.failed ]]; then
    echo "not built" >"$out/log/$name.log"
  else
    timeout 1800 "$out/obj/$obj/sim" "$@" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +verilator+coverage+file+"$out/dat/$name.dat" +PYTHON="${PYTHON:-python3}" >"$out/log/$name.log" 2>&1
    status=$?
  fi
  echo "$status $(($(date +%s) - t0))" >"$out/status/$name"
  cpu_seconds
  echo "RAN         $name ($(($(date +%s) - t0))s, ${cpu}s of processor time)"
  exit 0
fi

cd "$(dirname "$0")/.."
list=${1:-dv/tests.txt}
filter=${2:-}
jobs=${JOBS:-$(nproc)}
waivers=dv/coverage_waivers.txt

# Interpreter of the testbench's frame sets, made absolute because the tests run in the copy
PYTHON=${PYTHON:-python3}
[[ $PYTHON == */* ]] && PYTHON=$(realpath -s "$PYTHON")
export PYTHON

# Tests left out by name (a regular expression), see dv/coverage.rst
omit=${COVERAGE_OMIT:-}

# Known failing tests as in run_tests.sh, from the README's known-issues list
known_names=$(tr '\n' ' ' <README.rst 2>/dev/null | grep -oE 'Failing test +``[^`]+``' |
  sed -E 's/Failing test +``//; s/``//')

# Every build reads one copy of the sources, so that edits during the run cannot mix line numbers
stamp="$(date -u '+%F %T') UTC, commit $(git rev-parse --short HEAD 2>/dev/null),\
 $(git status --porcelain rtl dv 2>/dev/null | wc -l) changed files in rtl/ and dv/"
rm -rf "$out/src" "$out/dat" "$out/log" "$out/annotated" "$out/obj" "$out/status"
mkdir -p "$out/src" "$out/obj" "$out/dat" "$out/log" "$out/status"
cp -r rtl dv "$out/src/"
ln -s "$PWD/build" "$out/src/build"
cd "$out/src"
echo "sources copied $stamp"
start_all=$(date +%s)

# ============================================================================
# Build once per testbench and parameter set, run every test
# ============================================================================

# The builds and runs are written as a makefile, so that make keeps JOBS of them going and
# starts each test as soon as its own build is done. The builds come first, the one whose tests
# take longest by dv/test_seconds.txt ahead, because the long tests wait on them. The tests follow,
# longest first, and a test missing from that file counts as the longest. A top-level or core
# build compiles its C++ in pieces on a quarter of the processors, because as a single file it
# keeps one gcc busy for most of the run.
top_threads=$((jobs >= 8 ? jobs / 4 : (jobs >= 2 ? 2 : 1)))

# Model code of a top-level or core build is compiled at -O1, which ran top_uc1 as fast as the
# default -Os in half the compile time. The unit testbenches run for seconds, so their model code
# is compiled without optimisation. Verilator's run-time library is the same in every build, so
# ccache, where installed, compiles it once.
top_opt=-O1 unit_opt=-O0
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$out/ccache CCACHE_NOHASHDIR=1
fi
tests=() omitted=() rules=()
declare -A objs build_of
while read -r name filelist top dut seed rest; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  [[ -n "$filter" && ! "$name" =~ $filter ]] && continue
  if [[ -n "$omit" && "$name" =~ ^($omit)$ ]]; then omitted+=("$name"); continue; fi
  read -ra words <<<"$rest"
  params=() plusargs=()
  for ((i = 0; i < ${#words[@]}; i++)); do
    if [[ ${words[i]} == -G ]]; then params+=("-G${words[i + 1]}"); i=$((i + 1))
    elif [[ ${words[i]} == -G* ]]; then params+=("${words[i]}")
    else plusargs+=("${words[i]}"); fi
  done
  suffix=${params[*]:-}
  obj=$(basename "$filelist" .f)_$top${suffix//[^A-Za-z0-9]/_}
  if [[ -z ${objs[$obj]:-} ]]; then
    objs[$obj]=1
    threads=1 opt=$unit_opt
    [[ $filelist == dv/tb/* || $filelist == dv/core_tb/* ]] && threads=$top_threads opt=$top_opt
    rules+=("$out/obj/$obj.done:" "	@$script --build $obj $threads $opt $filelist $top ${params[*]:-}")
  fi
  rules+=("$out/status/$name: $out/obj/$obj.done"
    "	@$script --run $name $obj $seed ${plusargs[*]:-}")
  tests+=("$name")
  build_of[$name]=$obj
done <"$list"
((${#omitted[@]} == 0)) || echo "left out of the coverage run: ${omitted[*]}"
((${#tests[@]} > 0)) || { echo "no test selected"; exit 1; }

# Seconds of each selected test, longest first
mapfile -t timed < <(printf '%s\n' "${tests[@]}" |
  awk 'NR == FNR { if (!/^#/ && NF) { seconds[$1] = $2; if ($2 > most) most = $2 }; next }
       { print ($1 in seconds ? seconds[$1] : most + 1), $1 }' dv/test_seconds.txt - |
  sort -s -k1,1gr)
tests=("${timed[@]#* }")

# Builds by the summed seconds of their tests, longest first
mapfile -t builds < <(for line in "${timed[@]}"; do echo "${line% *} ${build_of[${line#* }]}"; done |
  awk '{ total[$2] += $1 } END { for (obj in total) print total[obj], obj }' | sort -s -k1,1gr |
  cut -d' ' -f2)
done_files=("${builds[@]/#/$out/obj/}")
printf '%s\n' "all: ${done_files[*]/%/.done} ${tests[*]/#/$out/status/}" "${rules[@]}" >"$out/runs.mk"
echo "${#objs[@]} builds and ${#tests[@]} tests, $jobs at a time"
COVERAGE_OUT=$out env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -k -j"$jobs" -f "$out/runs.mk" all

# Verdicts in list order
fail=0 pass=0 kfail=0
while read -r name _; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  [[ -f $out/status/$name || " ${tests[*]} " == *" $name "* ]] || continue
  log=$out/log/$name.log
  read -r status secs 2>/dev/null <"$out/status/$name" || { status=1; secs=0; }
  ok=0
  [[ $status == 0 ]] && grep -q "TEST PASSED" "$log" 2>/dev/null && ok=1
  ((ok)) || rm -f "$out/dat/$name.dat"
  if ((ok)); then pass=$((pass + 1)); echo "PASS        $name (${secs}s)"
  elif grep -qxF "$name" <<<"$known_names"; then kfail=$((kfail + 1)); echo "KNOWN FAIL  $name (${secs}s), see $log"
  else fail=$((fail + 1)); echo "FAIL        $name (${secs}s, exit $status), see $log"; tail -n 5 "$log" 2>/dev/null
  fi
done <"$list"
echo "passed $pass, failed $fail, known failing $kfail, $(($(date +%s) - start_all))s for builds and runs"

# A testbench that does not build fails the run, also when the README lists all of its tests
for marker in "$out"/obj/*.failed; do
  [[ -e $marker ]] || continue
  fail=$((fail + 1))
  echo "not built: $(basename "$marker" .failed), which fails the run"
done
((pass + fail + kfail > 0)) || { echo "no test ran"; exit 1; }

# ============================================================================
# Merge, restrict to the RTL, figures
# ============================================================================

shopt -s nullglob
dats=("$out"/dat/*.dat)
((${#dats[@]} > 0)) || { echo "no coverage data"; exit 1; }
verilator_coverage --write "$out/merged.dat" "${dats[@]}" || exit 1

# RTL files that some test compiles, for the list of files without any data
compiled=$(while read -r name filelist _; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  echo "$filelist"
done <"$list" | sort -u)

python3 - "$out" "$waivers" "$stamp" $compiled <<'PY' || fail=$((fail + 1))
import collections, os, re, sys

out, waiver_file, stamp, filelists = sys.argv[1], sys.argv[2], sys.argv[3], sys.argv[4:]
target = 90.0
arms = {"if", "else", "elsif", "case"}
errors = []

def rtl(path):
    return path.startswith("rtl/") and not path.startswith("rtl/chk/")

def expand(filelist, seen):
    words = open(filelist).read().split()
    for i, word in enumerate(words):
        if word == "-f":
            expand(words[i + 1], seen)
        elif word.endswith(".sv") and (i == 0 or words[i - 1] != "-f"):
            seen.add(os.path.normpath(word))

def span(text, line):
    lines = []
    for part in text.split(",") if text else [str(line)]:
        first, _, last = part.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines

# Merged data, one point per source location and arm over every instance and test. A point
# starts on the first line of its statements (S), or on its own line where it has none.
points = collections.defaultdict(int)
lines_of = {}
rtl_lines = []
with open(f"{out}/merged.dat") as merged:
    for number, text in enumerate(merged, 1):
        if text.startswith("#"):
            continue
        match = re.fullmatch(r"C '\x01(.*)' (\d+)\n?", text)
        try:
            fields = dict(item.split("\x02", 1) for item in match[1].split("\x01"))
            kind, file, line = fields["t"], fields["f"], int(fields["l"])
            lines = span(fields.get("S"), line)
        except (TypeError, ValueError, KeyError):
            sys.exit(f"merged.dat:{number}: cannot parse: {text.rstrip()!r}")
        if kind == "covergroup" and fields.get("bin_type") in ("ignore", "illegal"):
            continue
        if kind in ("user", "covergroup"):
            arm = fields["h"] if kind == "covergroup" else fields.get("o", "")
        elif kind in ("line", "branch"):
            if not rtl(file):
                continue
            arm = fields.get("o", "")
            rtl_lines.append(text)
        else:
            sys.exit(f"merged.dat:{number}: unexpected type {kind}")
        site = (file, lines[0], fields.get("n", ""), kind, arm)
        points[site] += int(match[2])
        lines_of[site] = lines
with open(f"{out}/rtl.dat", "w") as data:
    data.write("# SystemC::Coverage-3\n" + "".join(rtl_lines))

# Waivers: FILE LINE[-LINE][:ARM] reason, checked where the run compiled FILE
waived = set()
with open(waiver_file) as lines:
    for number, text in enumerate(lines, 1):
        if not text.strip() or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        match = len(parts) == 3 and re.fullmatch(r"(\d+)(?:-(\d+))?(?::(\w+))?", parts[1])
        if not match:
            errors.append(f"{waiver_file}:{number}: expected FILE LINE[-LINE][:ARM] reason")
            continue
        first, last = int(match[1]), int(match[2] or match[1])
        if not any(p[0] == parts[0] for p in points):
            continue
        hits = [p for p in points if p[0] == parts[0] and first <= p[1] <= last
                and match[3] in (None, p[4])]
        if not hits:
            errors.append(f"{waiver_file}:{number}: no coverage point at {parts[0]}:{parts[1]}")
        for site in hits:
            if points[site]:
                errors.append(f"{waiver_file}:{number}: waived point is covered: {site[0]}:{site[1]} {site[4]}")
            waived.add(site)

# Figures per file, unit and total
def tally(kind):
    table = collections.defaultdict(lambda: [0, 0])
    for site, count in points.items():
        file, _, _, type_, arm = site
        if site in waived or type_ not in ("line", "branch"):
            continue
        if kind == "line" and type_ != "line":
            continue
        if kind == "branch" and not (type_ == "branch" or arm in arms):
            continue
        table[file][0] += count > 0
        table[file][1] += 1
    return table

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0

def row(name, line_hit, line_all, branch_hit, branch_all):
    return (f"{name:48} {percent(line_hit, line_all):6.1f}% {line_hit:4}/{line_all:<4}"
            f" {percent(branch_hit, branch_all):6.1f}% {branch_hit:4}/{branch_all:<4}")

line, branch = tally("line"), tally("branch")
files = sorted(set(line) | set(branch), key=lambda f: percent(*line[f]) + percent(*branch[f]))
report = [f"sources copied {stamp}", "", f"{'file':48} {'line':>17} {'branch':>17}"]
units = collections.defaultdict(lambda: [0, 0, 0, 0])
for file in files:
    report.append(row(file, *line[file], *branch[file]))
    unit = units["rtl/" + file.split("/")[1]]
    for i, value in enumerate(line[file] + branch[file]):
        unit[i] += value
report.append("")
for name, values in sorted(units.items()):
    report.append(row("unit " + name, *values))
total = [sum(v[i] for v in units.values()) for i in range(4)]
report.append(row("total", *total))
report.append(f"waived points: {len(waived)}")

# RTL files that no test compiles
compiled = set()
for filelist in filelists:
    expand(filelist, compiled)
on_disk = {os.path.join(d, f) for d, _, names in os.walk("rtl") for f in names if f.endswith(".sv")}
missing = sorted(f for f in on_disk if rtl(f) and f not in compiled)
for file in missing:
    report.append(f"not compiled by any test: {file}")

# Uncovered RTL points. Verilator 5.052 counts no hit on an arm that ends in return or break,
# so such arms are marked; they still count as uncovered.
source = {}
jumps = 0
with open(f"{out}/uncovered.txt", "w") as listing:
    for site in sorted(points):
        file, start, _, type_, arm = site
        if type_ not in ("line", "branch") or points[site] or site in waived:
            continue
        text = source.setdefault(file, open(file).read().split("\n"))
        jump = any(re.search(r"\b(return|break)\b", text[n - 1]) for n in lines_of[site])
        jumps += jump
        listing.write(f"{file}:{start} {type_} {arm}{'  (return or break)' if jump else ''}\n")
report.append(f"uncovered points that end in return or break: {jumps}")

# Cover points of the testbenches and checkers
report.append("")
covers = sorted(site for site in points if site[3] in ("user", "covergroup"))
unhit = [s for s in covers if not points[s] and s not in waived]
report.append(f"cover points: {len(covers) - len(unhit)} of {len(covers)} hit")
for file, start, _, type_, name in unhit:
    report.append(f"cover point not hit: {file}:{start} {type_} {name}")

text = "\n".join(report) + "\n"
open(f"{out}/summary.txt", "w").write(text)
print(text, end="")
for error in errors:
    print(f"error: {error}")
line_total, branch_total = percent(*total[0:2]), percent(*total[2:4])
low = line_total < target or branch_total < target
if low:
    print(f"below target: line {line_total:.1f}%, branch {branch_total:.1f}%, target {target:.0f}% each")
if missing:
    print(f"{len(missing)} RTL files are not compiled by any test")
sys.exit(1 if errors or low or missing or unhit else 0)
PY

# Annotated RTL, a point with one hit counts as covered as in the figures
verilator_coverage --annotate "$out/annotated" --annotate-points --annotate-all --annotate-min 1 \
  "$out/rtl.dat" >/dev/null || fail=$((fail + 1))
echo "annotated RTL in $out/annotated, uncovered points in $out/uncovered.txt"
((fail == 0))
