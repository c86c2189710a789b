#!/usr/bin/env bash
# Tally the results folder. A test listed in doc/known_issues.rst may fail
# without failing the run, and is reported as a known issue. Every make target
# given as an argument must have left a result.
# Usage: summary.sh [TARGET...]
set -u
results=${TV_RESULTS:-${TV_BUILD:-build}/results}
known=doc/known_issues.rst
pass=0
fail=0
known_fail=0
for f in "$results"/*; do
  [ -e "$f" ] || continue
  name=$(basename "$f")
  if grep -q '^PASS' "$f"; then
    pass=$((pass + 1))
  elif [ -f "$known" ] && grep -q "^- \`\`$name\`\`" "$known"; then
    known_fail=$((known_fail + 1))
    echo "known issue: $name"
  else
    fail=$((fail + 1))
    echo "failed: $name"
  fi
done

# A target that stopped before run_test.sh wrote its result
for target in "$@"; do
  if ! grep -qx "target $target" "$results"/* 2>/dev/null; then
    fail=$((fail + 1))
    echo "failed: $target left no result"
  fi
done

if [ $((pass + fail + known_fail)) -eq 0 ]; then
  echo "no test ran"
  exit 1
fi
echo "known issues failing: $known_fail"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
