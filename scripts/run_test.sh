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

# Processor time of the test, which a loaded machine does not stretch
times > "$dir/$name.times"
cpu=$("$(dirname "$0")"/cpu_seconds.sh "$dir/$name.times")
rm -f "$dir/$name.times"

if [ $code -eq 124 ] || [ $code -eq 137 ]; then
  outcome=TIMEOUT
  echo "ERROR: wall clock limit of $limit s reached" >> "$log"
elif [ $code -ge 125 ] && [ $code -le 127 ]; then
  # timeout's own codes for a command it could not start
  outcome=NORUN
  echo "ERROR: the test command could not be started (exit code $code)" >> "$log"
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

echo "$outcome $reported $elapsed $cpu" > "$result"
echo "$reported: $name (${elapsed} s, ${cpu} s CPU)${xfail:+, known issue: $xfail}"
if [ $reported = FAIL ] || [ $reported = TIMEOUT ] || [ $reported = NORUN ]; then
  grep -m 5 -E 'ERROR|%Error|FAILED|Assertion failed|%Fatal' "$log" | sed 's/^/    /'
  echo "    log: $log"
fi
exit 0
