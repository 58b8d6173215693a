#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# synth.sh : gatesyn synthesis and timing summary on ASAP7
# ----------------------------------------------------------------------------
# Usage: tools/synth.sh TOP FILELIST OUTDIR [-Gname=value ..]
# Slow-corner RVT Liberty of the ORFS asap7 platform (ps). SDC defaults to syn/ksc_top.sdc, THREADS
# to 4, PATHS (endpoints listed) to 20000, BLACKBOX (modules kept as instances) to none.
# MACROS names RAM macros of the platform: their Liberty is read last and their simulation
# models (NAME.sv in the file list) are left out, so each one is a cell. Run from the repository
# root. OUTDIR receives synth.v, the log and timing.rpt (worst slack, failing endpoints, worst
# paths, cell count).
set -euo pipefail
[[ $# -ge 3 ]] || { echo "usage: $0 TOP FILELIST OUTDIR [-Gname=value ..]" >&2; exit 2; }
top=$1 filelist=$2 out=$3
shift 3
sdc=${SDC:-syn/ksc_top.sdc}
threads=${THREADS:-4}
paths=${PATHS:-20000}
blackboxes=${BLACKBOX:-}
macros=${MACROS:-}
lib_dir=${FLOW_HOME:?FLOW_HOME not set}/platforms/asap7/lib/NLDM
mkdir -p "$out"

libs=()
for group in SEQ_RVT_SS_nldm_220123.lib INVBUF_RVT_SS_nldm_220122.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz \
  AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz; do
  lib=$lib_dir/asap7sc7p5t_$group
  [[ -f $lib ]] || { echo "missing Liberty file $lib" >&2; exit 2; }
  libs+=("$lib")
done
for macro in $macros; do
  lib=$lib_dir/$macro.lib
  [[ -f $lib ]] || { echo "missing Liberty file $lib" >&2; exit 2; }
  libs+=("$lib")
done

params=()
for word in "$@"; do
  case $word in
    -G?*) params+=("-parameter ${word#-G}") ;;
    -G) echo "write -Gname=value as one word" >&2; exit 2 ;;
    *) echo "unknown option $word" >&2; exit 2 ;;
  esac
done

# Sources from the file list, nested -f lists and -G words included
files=()
model() {
  local macro
  for macro in $macros; do [[ $(basename "$1") == "$macro.sv" ]] && return 0; done
  return 1
}
expand() {
  local word
  while read -r word; do
    case $word in
      ''|'#'*|'//'*) ;;
      -f) read -r word; expand <"$word" ;;
      -f*) expand <"${word#-f}" ;;
      -G?*) params+=("-parameter ${word#-G}") ;;
      *) model "$word" || files+=("$word") ;;
    esac
  done < <(tr -s ' \t' '\n\n')
}
expand <"$filelist"

tcl=$out/synth.tcl
{
  echo "set_thread_count $threads"
  for lib in "${libs[@]}"; do echo "read_liberty $lib"; done
  echo "set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}"
  echo "set_design_rules -same_polarity"
  boxes=""
  for box in $blackboxes; do boxes="$boxes -blackbox $box"; done
  echo "read_rtl -top $top ${params[*]}$boxes ${files[*]}"
  echo "read_sdc $sdc"
  echo "synthesize"
  echo "report_results"
  echo "report_checks -path_count $paths -format end"
  echo "report_checks -path_count 5"
  echo "report_estimate -path_count 4"
  echo "report_cell_usage"
  echo "write_netlist $out/synth.v"
} >"$tcl"

start=$(date +%s)
status=0
gatesyn "$tcl" >"$out/synth.log" 2>&1 || status=$?
secs=$(( $(date +%s) - start ))
if [[ $status -ne 0 ]]; then
  tail -n 30 "$out/synth.log" >&2
  echo "synthesis of $top failed ($status) after ${secs}s, see $out/synth.log" >&2
  exit 1
fi

# Summary: results, failing endpoints grouped by register (indices dropped), worst paths, cells
{
  echo "top $top  filelist $filelist  sdc $sdc  params ${params[*]:-none}  ${secs}s"
  grep -E "FLOW-04[06]" "$out/synth.log" || true
  sed -n '/^cells /,/^peak memory/p' "$out/synth.log"
  echo
  echo "failing endpoints by register: worst slack, count"
  awk '/^Endpoint .*, slack .*, from/ {
         name = $2; sub(/,$/, "", name); slack = $4; sub(/,$/, "", slack)
         gsub(/\[[0-9]+\]/, "[]", name); sub(/\$_.*/, "", name)
         if (slack + 0 < 0) { n[name]++; if (!(name in w) || slack + 0 < w[name]) w[name] = slack + 0 }
       }
       END { for (k in w) printf "%12.1f %7d  %s\n", w[k], n[k], k }' "$out/synth.log" | sort -n
  echo
  echo "worst slack by instance under the top, among the $paths worst endpoints"
  awk '/^Endpoint .*, slack .*, from/ {
         name = $2; slack = $4; sub(/,$/, "", slack)
         unit = (name ~ /^(u_|g_)[^.]*\./) ? name : "(top)"; sub(/\..*/, "", unit)
         if (!(unit in w) || slack + 0 < w[unit]) w[unit] = slack + 0
       }
       END { for (k in w) printf "%12.1f  %s\n", w[k], k }' "$out/synth.log" | sort -n
  echo
  sed -n '/^Endpoint [^,]*, slack [-0-9.]*$/,$p' "$out/synth.log"
} >"$out/timing.rpt"
grep -qi "slack" "$out/timing.rpt" || { echo "no slack in $out/synth.log" >&2; exit 1; }
echo "synthesis of $top done in ${secs}s, summary in $out/timing.rpt"
