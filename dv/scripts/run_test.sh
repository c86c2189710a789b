#!/usr/bin/env bash
# Run one test command, record PASS or FAIL in build/results and never stop make.
# Usage: run_test.sh NAME COMMAND [ARGS...]
set -u
name=$1
shift
results=${TV_RESULTS:-build/results}
mkdir -p "$results" build/logs
log=build/logs/$name.log
if "$@" >"$log" 2>&1; then
  echo "PASS $name" | tee "$results/$name"
else
  echo "FAIL $name (log: $log)" | tee "$results/$name"
  tail -n 20 "$log" | sed 's/^/    /'
fi
exit 0
