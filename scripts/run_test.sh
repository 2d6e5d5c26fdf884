#!/usr/bin/env bash
# Run and judge one test
set -uo pipefail

result=$1
log=$2
limit=$3
run_command=$4
build_check=${5:-}
label=${result#build/}
label=${label%/result}

mkdir -p "$(dirname "$result")"
rm -f "$result"

# Run under a wall-clock limit
start=$SECONDS
timeout --kill-after=10 "$limit" bash -c "$run_command" >"$log" 2>&1
status=$?
seconds=$((SECONDS - start))

# Judge the exit status and the log
if [[ $status -eq 124 || $status -eq 137 ]]; then
  verdict=TIMEOUT
  reason="no end within $limit s"
elif grep -q 'TEST FAILED' "$log"; then
  verdict=FAIL
  reason="log reports TEST FAILED, exit $status"
elif [[ $status -ne 0 ]]; then
  verdict=FAIL
  reason="exit $status"
elif ! grep -Eq '^TEST PASSED[[:space:]]*$' "$log"; then
  verdict=FAIL
  reason="no TEST PASSED line"
else
  verdict=PASS
  reason="exit 0"
fi

# Tell a build error from a test failure
if [[ $verdict == FAIL && -n $build_check ]]; then
  if ! bash -c "$build_check" >"$log.build" 2>&1; then
    verdict=BUILD
    reason="does not build, see $log.build"
  fi
fi

printf '%s\t%s\t%s\n' "$verdict" "$seconds" "$reason" >"$result"
printf '%-8s %-40s %4d s  %s\n' "$verdict" "$label" "$seconds" "$reason"

# Show the end of a failing log
if [[ $verdict != PASS ]]; then
  tail -n 20 "$log" | sed 's/^/    /'
fi
exit 0
