#!/usr/bin/env bash
# Summarize test results
set -uo pipefail

title=$1
shift
passed=0
failed=0

printf '\n%s\n' "$title"
printf '%-48s %-8s %6s  %s\n' "Test" "Result" "Time" "Reason"

# Read each expected result
for result in "$@"; do
  label=${result#build/}
  label=${label%/result}
  if [[ -s $result ]]; then
    IFS=$'\t' read -r verdict seconds reason <"$result"
  else
    verdict=MISSING
    seconds=0
    reason="no result written"
  fi
  printf '%-48s %-8s %4s s  %s\n' "$label" "$verdict" "$seconds" "$reason"
  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

# Fail on an empty run or any failure
printf '%d passed, %d failed\n' "$passed" "$failed"
if [[ $((passed + failed)) -eq 0 ]]; then
  echo "no test was run"
  exit 1
fi
[[ $failed -eq 0 ]]
