#!/usr/bin/env bash
# Lay out and prove one unit
set -uo pipefail

result=$1
unit=$2
folder=$3
layout_command=$4
equivalence_command=$5
reports=$folder/reports/asap7/$unit/base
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
rm -rf "$folder/results" "$folder/reports" "$folder/logs" "$folder/objects"
if ! bash -c "$layout_command" >"$folder/layout.log" 2>&1; then
  finish FAIL "$(stop_reason), see $folder/layout.log"
fi

# Judge the sign-off figures
figures=$reports/signoff.txt
[[ -s $figures ]] || finish FAIL "no sign-off figures in $figures"
cp "$figures" "$folder/signoff.txt"
faults=()
for name in setup_slack_WC hold_slack_WC setup_slack_BC hold_slack_BC; do
  value=$(awk -v key="$name" '$1 == key {print $2}' "$figures")
  [[ -n $value ]] || finish FAIL "$name is missing from $figures"
  awk -v v="$value" 'BEGIN {exit !(v < 0)}' && faults+=("$name $value ps")
done
for name in wiring_faults route_violations; do
  value=$(awk -v key="$name" '$1 == key {print $2}' "$figures")
  [[ -n $value ]] || finish FAIL "$name is missing from $figures"
  [[ $value == 0 ]] || faults+=("$name $value")
done
summary=$(tr '\n' ' ' <"$figures")
[[ ${#faults[@]} -eq 0 ]] || finish FAIL "${faults[*]}"

# Prove the routed netlist against the RTL
echo "pnr: proving $unit"
if ! bash -c "$equivalence_command" >"$folder/equivalence.log" 2>&1; then
  finish FAIL "no equivalence proof, see $folder/equivalence.log; $summary"
fi
finish PASS "$summary equivalent"
