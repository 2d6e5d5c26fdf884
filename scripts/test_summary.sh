#!/usr/bin/env bash
# Summarize test results
set -uo pipefail

title=$1
shift
passed=0
failed=0
known=0
known_list=$(dirname "$0")/../dv/known_failures.tsv

# Judge a failing run against the rows of its label, one row for each error line. The run is
# known only if it reports exactly these errors, each once, and a top-level run's comparison
# with the model passed. Print the reasons, or why the rows do not fit; exit 1 if not listed.
known_verdict() {
  [[ -f $known_list ]] || return 1
  awk -F'\t' -v label="$1" -v top="$3" '
    FNR == NR {
      if ($0 !~ /^#/ && $1 == label) {
        rows++
        wanted[rows] = $2
        if ($2 == "") blank = 1
        if ($3 != last) reasons = reasons (rows > 1 ? " " : "") $3
        last = $3
      }
      next
    }
    rows == 0 { exit 1 }
    /^ERROR:/ {
      errors++
      text = $0
      if (sub(/^ERROR: cycle [0-9]+: /, "", text)) seen[errors] = text
      else seen[errors] = ""
    }
    /^TEST FAILED \([0-9]+ errors\)/ {
      verdicts++
      count = $0
      gsub(/[^0-9]/, "", count)
    }
    /^compare: PASSED/ { compared = 1 }
    /^compare: FAILED/ { mismatch = 1 }
    END {
      if (rows == 0) exit 1
      if (blank) why = "a row names no error"
      else if (verdicts != 1) why = "no single TEST FAILED line"
      else if (count != rows || errors != rows)
        why = sprintf("%d errors counted and %d error lines against %d listed", count, errors, rows)
      else if (top && (!compared || mismatch)) why = "the comparison with the model did not pass"
      for (line = 1; line <= errors && why == ""; line++) {
        matches = 0
        for (row = 1; row <= rows; row++) if (seen[line] == wanted[row]) matches++
        if (matches != 1) why = "an error line that no row names once"
      }
      for (row = 1; row <= rows && why == ""; row++) {
        matches = 0
        for (line = 1; line <= errors; line++) if (seen[line] == wanted[row]) matches++
        if (matches != 1) why = "a listed error that the log does not report once"
      }
      if (why != "") {
        print "listed as a known failure, but " why
        exit 2
      }
      print reasons
    }' "$known_list" "$2"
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
  log=$(dirname "$result")/simulation.log
  [[ -f $log ]] || log=/dev/null
  top=0
  [[ $known_as == top/* || $known_as == top-verilator/* ]] && top=1
  why=$(known_verdict "$known_as" "$log" "$top")
  listed=$?
  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
    if [[ $listed -ne 1 ]]; then
      printf '%-48s listed as a known failure but passes\n' ""
    fi
  elif [[ $verdict == FAIL && $listed -eq 0 ]]; then
    known=$((known + 1))
    printf '%-48s known failure: %s\n' "" "$why"
  else
    failed=$((failed + 1))
    if [[ $listed -eq 2 ]]; then
      printf '%-48s %s\n' "" "$why"
    fi
  fi
done

# Fail on an empty run or any failure that is not a known one
printf '%d passed, %d failed, %d known failures\n' "$passed" "$failed" "$known"
if [[ $((passed + failed + known)) -eq 0 ]]; then
  echo "no test was run"
  exit 1
fi
[[ $failed -eq 0 ]]
