#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# check_layout.sh : routing, DRC and slack verdict of one layout
# ----------------------------------------------------------------------------
# Usage: syn/check_layout.sh REPORTS_DIR
# Reads 6_signoff.rpt, 5_route_drc.rpt and the antenna reports, prints one line per figure
# and exits 1 on a miss, a missing report or a line it cannot read.
set -uo pipefail
dir=${1:?usage: $0 REPORTS_DIR}
signoff=$dir/6_signoff.rpt
drc=$dir/5_route_drc.rpt
status=0

antenna_reports=("$dir/grt_antennas.log" "$dir/drt_antennas.log" "$dir/6_antennas.log")

for file in "$signoff" "$drc" "${antenna_reports[@]}"; do
  [[ -f $file ]] || { echo "missing $file"; exit 1; }
done

# Violations of the detailed router, one "violation type" line each
violations=0
while IFS= read -r line; do
  case $line in
    'violation type:'*) violations=$((violations + 1)) ;;
    *srcs:*|*bbox*|*'comment:'*|'') ;;
    *) echo "unread line in $drc: $line"; status=1 ;;
  esac
done <"$drc"
echo "drc $violations"
[[ $violations -eq 0 ]] || status=1

# Antenna reports of global route, detailed route and the final wires. They list only
# violations, so every line of them is one, or part of one.
for file in "${antenna_reports[@]}"; do
  lines=$(grep -c . "$file")
  echo "antenna $(basename "$file" .log) $lines"
  [[ $lines -eq 0 ]] || status=1
done

# Net counts, antenna violations and hold buffers, then the slack per corner and check
checks=0
seen=()
label=
while IFS= read -r line; do
  if [[ $line =~ ^routed\ nets\ ([0-9]+)$ ]]; then
    echo "routed ${BASH_REMATCH[1]}"
    routed_seen=1
  elif [[ $line =~ ^unrouted\ nets\ ([0-9]+)$ ]]; then
    echo "unrouted ${BASH_REMATCH[1]}"
    [[ ${BASH_REMATCH[1]} -eq 0 ]] || status=1
    unrouted_seen=1
  elif [[ $line =~ ^antenna\ violations\ ([0-9]+)$ ]]; then
    echo "antenna violations ${BASH_REMATCH[1]}"
    [[ ${BASH_REMATCH[1]} -eq 0 ]] || status=1
    antenna_seen=1
  elif [[ $line =~ ^hold\ buffers\ ([0-9]+)$ ]]; then
    echo "hold buffers ${BASH_REMATCH[1]}"
    hold_seen=1
  elif [[ $line =~ ^corner\ ([A-Za-z]+)\ (setup|hold)$ ]]; then
    label="${BASH_REMATCH[1]} ${BASH_REMATCH[2]}"
    checks=$((checks + 1))
    seen[$checks]=0
  elif [[ -n $label && $line =~ ^([^ ]+)\ +(-?[0-9]+\.?[0-9]*)$ ]]; then
    echo "$label ${BASH_REMATCH[1]} ${BASH_REMATCH[2]}"
    awk -v s="${BASH_REMATCH[2]}" 'BEGIN { exit !(s < 0) }' && status=1
    seen[$checks]=1
  elif [[ $line =~ ^Group\ +Slack$ || $line =~ ^-+$ || -z $line ]]; then
    :
  else
    echo "unread line in $signoff: $line"
    status=1
  fi
done <"$signoff"
[[ ${routed_seen:-0} -eq 1 ]] || { echo "no routed net count"; status=1; }
[[ ${unrouted_seen:-0} -eq 1 ]] || { echo "no unrouted net count"; status=1; }
[[ ${antenna_seen:-0} -eq 1 ]] || { echo "no antenna violation count"; status=1; }
[[ ${hold_seen:-0} -eq 1 ]] || { echo "no hold buffer count"; status=1; }
[[ $checks -eq 4 && "${seen[*]}" == "1 1 1 1" ]] || { echo "setup and hold at two corners not all found"; status=1; }
exit $status
