#!/usr/bin/env bash
# Summarize test results
set -uo pipefail

title=$1
shift
passed=0
failed=0
known=0
known_list=$(dirname "$0")/../dv/known_failures.tsv

# Look up a test in the list of known failures
known_reason() {
  [[ -f $known_list ]] || return 1
  awk -F'\t' -v label="$1" '$1 == label { print $2; found = 1 } END { exit !found }' "$known_list"
}

# Take the entry of the Verilator run for a coverage run, which is the same run with counters
known_label() {
  case $1 in
    coverage/top/*) echo "top-verilator/${1#coverage/top/}" ;;
    coverage/unit/*) echo "verilator/unit/${1#coverage/unit/}" ;;
    *) echo "$1" ;;
  esac
}

printf '\n%s\n' "$title"
printf '%-48s %-8s %6s  %s\n' "Test" "Result" "Time" "Reason"

# Read each expected result
for result in "$@"; do
  label=${result#build/}
  label=${label%/result}
  known_as=$(known_label "$label")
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
    if known_reason "$known_as" >/dev/null; then
      printf '%-48s listed as a known failure but passes\n' ""
    fi
  elif [[ $verdict == FAIL ]] && why=$(known_reason "$known_as"); then
    known=$((known + 1))
    printf '%-48s known failure: %s\n' "" "$why"
  else
    failed=$((failed + 1))
  fi
done

# Fail on an empty run or any failure that is not a known one
printf '%d passed, %d failed, %d known failures\n' "$passed" "$failed" "$known"
if [[ $((passed + failed + known)) -eq 0 ]]; then
  echo "no test was run"
  exit 1
fi
[[ $failed -eq 0 ]]
