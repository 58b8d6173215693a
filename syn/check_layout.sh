#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# check_layout.sh : routing, DRC and slack verdict of one layout
# ----------------------------------------------------------------------------
# Usage: syn/check_layout.sh REPORTS_DIR
# Reads 6_signoff.rpt, 6_check_setup.rpt, the DRC, wiring and antenna reports, prints one line per
# figure and exits 1 on a miss, a missing report or a line it cannot read.
set -uo pipefail
dir=${1:?usage: $0 REPORTS_DIR}
signoff=$dir/6_signoff.rpt
constraints=$dir/6_check_setup.rpt
drc_reports=("$dir/5_route_drc.rpt" "$dir/6_drc.rpt")
wiring=$dir/5_wiring.rpt
antenna_reports=("$dir/grt_antennas.log" "$dir/drt_antennas.log" "$dir/6_antennas.log")
status=0

# The core clock of the requirements, 425 MHz, as the SDC rounds it (ps)
max_period=2353.0

for file in "$signoff" "$constraints" "$wiring" "${drc_reports[@]}" "${antenna_reports[@]}"; do
  [[ -f $file ]] || { echo "missing $file"; exit 1; }
done

# ============================================================================
# Design rules and antennas
# ============================================================================

# Violations of the detailed route and of the final layout, one "violation type" line each,
# followed by its indented sources and box
for file in "${drc_reports[@]}"; do
  violations=0
  while IFS= read -r line || [[ -n $line ]]; do
    if [[ $line == 'violation type: '* ]]; then
      violations=$((violations + 1))
    elif [[ $violations -gt 0 && $line =~ ^[[:space:]]+(srcs:|bbox\ =|comment:) ]]; then
      :
    elif [[ -n $line ]]; then
      echo "unread line in $file: $line"
      status=1
    fi
  done <"$file"
  echo "drc $(basename "$file" .rpt) $violations"
  [[ $violations -eq 0 ]] || status=1
done

# Opens, dead ends and rings of the routed wires, one count
faults=$(sed -n 's/^wiring faults \([0-9][0-9]*\)$/\1/p' "$wiring")
if [[ $(grep -c . "$wiring") -ne 1 || -z $faults ]]; then
  echo "unread $wiring"
  status=1
else
  echo "wiring faults $faults"
  [[ $faults -eq 0 ]] || status=1
fi

# Antenna reports of global route, detailed route and the final wires. They list only
# violations, so every line of them is one, or part of one.
for file in "${antenna_reports[@]}"; do
  lines=$(grep -c . "$file")
  echo "antenna $(basename "$file" .log) $lines"
  [[ $lines -eq 0 ]] || status=1
done

# ============================================================================
# Constraints
# ============================================================================

# Every line of the constraint check is a warning or a port, pin or clock behind one
lines=$(grep -c . "$constraints")
echo "constraint lines $lines"
if [[ $lines -ne 0 ]]; then
  grep . "$constraints" | head -20
  status=1
fi

# ============================================================================
# Sign-off report
# ============================================================================

# Each figure must be there exactly once, and the slack once per corner and check
declare -A count=()
required=("routed nets" "unrouted nets" "design routed" "antenna violations" "hold buffers"
  "parasitics" "constraint warnings" "WC setup" "WC hold" "BC setup" "BC hold")
clocks=0
while IFS= read -r line || [[ -n $line ]]; do
  if [[ $line =~ ^(routed\ nets|unrouted\ nets|antenna\ violations|hold\ buffers|constraint\ warnings)\ ([0-9]+)$ ]]; then
    label=${BASH_REMATCH[1]}
    echo "$label ${BASH_REMATCH[2]}"
    [[ $label == "routed nets" || $label == "hold buffers" || ${BASH_REMATCH[2]} -eq 0 ]] || status=1
  elif [[ $line =~ ^design\ routed\ (yes|no)$ ]]; then
    label="design routed"
    echo "$line"
    [[ ${BASH_REMATCH[1]} == yes ]] || status=1
  elif [[ $line =~ ^parasitics\ (extracted|estimated)$ ]]; then
    label=parasitics
    echo "$line"
    [[ ${BASH_REMATCH[1]} == extracted ]] || status=1
  elif [[ $line =~ ^clock\ ([^ ]+)\ period\ ([0-9]+\.[0-9]+)$ ]]; then
    label=clock
    clocks=$((clocks + 1))
    echo "clock ${BASH_REMATCH[1]} ${BASH_REMATCH[2]} ps"
    awk -v p="${BASH_REMATCH[2]}" -v m="$max_period" 'BEGIN { exit !(p > m) }' && {
      echo "clock ${BASH_REMATCH[1]} slower than $max_period ps"
      status=1
    }
  elif [[ $line =~ ^(WC|BC)\ (setup|hold)\ slack\ (-?[0-9]+\.[0-9]+)\ failing\ endpoints\ ([0-9]+)$ ]]; then
    label="${BASH_REMATCH[1]} ${BASH_REMATCH[2]}"
    slack=${BASH_REMATCH[3]}
    failing=${BASH_REMATCH[4]}
    echo "$label $slack ($failing failing)"
    [[ $slack != -* && $failing -eq 0 ]] || status=1
  else
    echo "unread line in $signoff: $line"
    status=1
    continue
  fi
  count[$label]=$(( ${count[$label]:-0} + 1 ))
done <"$signoff"

for label in "${required[@]}"; do
  case ${count[$label]:-0} in
    1) ;;
    0) echo "no $label in $signoff"; status=1 ;;
    *) echo "$label ${count[$label]} times in $signoff"; status=1 ;;
  esac
done
[[ $clocks -gt 0 ]] || { echo "no clock in $signoff"; status=1; }
exit $status
