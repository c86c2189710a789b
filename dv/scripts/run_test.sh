#!/usr/bin/env bash
# Run one test command, record PASS or FAIL in the results folder and never stop make.
# Usage: run_test.sh NAME COMMAND [ARGS...]
set -u
name=$1
shift
results=${TV_RESULTS:-${TV_BUILD:-build}/results}
logs=${TV_BUILD:-build}/logs
mkdir -p "$results" "$logs"
log=$logs/$name.log

# Coverage of this test only, one file per simulation run
export TV_COVERAGE_DIR=${TV_BUILD:-build}/coverage/data/$name
rm -rf "$TV_COVERAGE_DIR"
mkdir -p "$TV_COVERAGE_DIR"

start=$SECONDS
if "$@" >"$log" 2>&1; then
  verdict=PASS
else
  verdict=FAIL
fi
# The target line lets the summary find a make target that left no result
printf '%s %s\ntarget %s\nseconds %d\n' "$verdict" "$name" "${TV_TARGET:-}" $((SECONDS - start)) \
  >"$results/$name"
if [ "$verdict" = PASS ]; then
  echo "PASS $name"
else
  echo "FAIL $name (log: $log)"
  tail -n 20 "$log" | sed 's/^/    /'
fi
exit 0
