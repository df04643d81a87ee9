#!/usr/bin/env bash
# Run one test and judge its log: run_test.sh NAME DIR TIMEOUT XFAIL COMMAND...
set -uo pipefail

name=$1
dir=$2
limit=$3
xfail=$4
shift 4

log=$dir/$name.log
result=$dir/$name.result
mkdir -p "$dir"

start=$SECONDS
timeout --kill-after=10 "$limit" "$@" > "$log" 2>&1
code=$?
elapsed=$((SECONDS - start))

if [ $code -eq 124 ] || [ $code -eq 137 ]; then
  outcome=TIMEOUT
  echo "ERROR: wall clock limit of $limit s reached" >> "$log"
elif [ $code -eq 0 ] && grep -q 'TEST PASSED' "$log" &&
  ! grep -q -E 'ERROR|%Error|FAILED|Assertion failed' "$log"; then
  outcome=PASS
else
  outcome=FAIL
fi

# Known failures are reported apart and never fail the run
reported=$outcome
if [ -n "$xfail" ]; then
  if [ $outcome = PASS ]; then reported=XPASS; else reported=XFAIL; fi
fi

echo "$outcome $reported" > "$result"
echo "$reported: $name (${elapsed} s)${xfail:+, known issue: $xfail}"
if [ $reported = FAIL ] || [ $reported = TIMEOUT ]; then
  grep -m 5 -E 'ERROR|%Error|FAILED|Assertion failed|%Fatal' "$log" | sed 's/^/    /'
  echo "    log: $log"
fi
exit 0
