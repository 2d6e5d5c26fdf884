#!/usr/bin/env bash
# Lay out and prove one top
set -uo pipefail

result=$1
unit=$2
folder=$3
layout_command=$4
equivalence_command=$5
reports=$folder/reports/asap7/$unit/base
netlist=$folder/results/asap7/$unit/base/6_final.v
start=$SECONDS

mkdir -p "$folder"
rm -f "$result"

# Write the verdict in the form of the test summary
finish() {
  printf '%s\t%s\t%s\n' "$1" "$((SECONDS - start))" "$2" >"$result"
  echo "pnr: $unit $1: $2"
  exit 0
}

# Name the step at which the layout stopped
stop_reason() {
  local report=$reports/5_route_drc.rpt
  local error
  error=$(grep -m1 '^\[ERROR' "$folder/layout.log" | cut -c1-120)
  if [[ -f $report && $(grep -c '^violation type' "$report") -gt 0 ]]; then
    echo "the router left $(grep -c '^violation type' "$report") violations"
  else
    echo "the layout stopped at ${error:-an unknown step}"
  fi
}

# Place and route
echo "pnr: laying out $unit"
rm -rf "$folder/results" "$folder/reports" "$folder/logs" "$folder/objects" \
  "$folder/signoff.txt" "$folder/equivalence"
if ! bash -c "$layout_command" >"$folder/layout.log" 2>&1; then
  finish FAIL "$(stop_reason), see $folder/layout.log"
fi
[[ -s $reports/signoff.txt ]] || finish FAIL "no sign-off figures in $reports"
cp "$reports/signoff.txt" "$folder/signoff.txt"
echo "pnr: $unit laid out: $(tr '\n' ' ' <"$folder/signoff.txt")"

# Prove the routed netlist against the RTL, whatever the figures say
[[ -s $netlist ]] || finish FAIL "no routed netlist $netlist"
echo "pnr: proving $unit"
bash -c "$equivalence_command" >"$folder/equivalence.log" 2>&1
echo "pnr: $unit proofs ended, see $folder/equivalence.log"

# Judge the layout and the proof together
verdict=$(python3 pnr/signoff_report.py --quiet "$folder" 2>&1)
[[ $verdict == PASS:* || $verdict == FAIL:* ]] || finish FAIL "the sign-off report ends with: ${verdict:-nothing}"
finish "${verdict%%:*}" "${verdict#*: }"
