#!/usr/bin/env bash
# Run the named proofs and print one line each. A proof listed in
# doc/known_issues.rst may fail without failing the run.
# Usage: run.sh PROOF...
set -u
out=${TV_BUILD:-build}/formal
jobs=${FORMAL_JOBS:-4}
limit=${FORMAL_TIMEOUT:-300}
known=doc/known_issues.rst
root=$(pwd)
case $out in /*) ;; *) out=$root/$out ;; esac

# Tools, including the solver of every engine named in the proofs
needed="sby yosys yosys-smtbmc timeout"
for proof in "$@"; do
  engines=$(sed -n '/^\[engines\]/,/^\[/p' "dv/formal/$proof.sby")
  case $engines in *yices*) needed="$needed yices-smt2" ;; esac
  case $engines in *boolector*) needed="$needed boolector" ;; esac
  case $engines in *bitwuzla*) needed="$needed bitwuzla" ;; esac
  case $engines in *abc*) needed="$needed yosys-abc" ;; esac
done
missing=0
for tool in $needed; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "formal: $tool not found"
    missing=1
  fi
done
[ "$missing" -eq 0 ] || exit 1

mkdir -p "$out"
run_one() {
  rm -rf "$out/$1" "$out/$1.time"
  start=$(date +%s)
  (cd "$root/dv/formal" && timeout "$limit" sby -f -d "$out/$1" "$1.sby") \
    >"$out/$1.log" 2>&1
  echo $(($(date +%s) - start)) >"$out/$1.time"
}
export -f run_one
export root out limit
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one {}'

# One line per proof. Only a PASS from sby counts, so a timeout, an error or
# an undecided induction (UNKNOWN) is a failure.
fail=0
known_fail=0
for proof in "$@"; do
  sby_file=dv/formal/$proof.sby
  mode=$(awk '$1 == "mode" { print $2 }' "$sby_file")
  depth=$(awk '$1 == "depth" { print $2 }' "$sby_file")
  status=TIMEOUT
  if [ -f "$out/$proof/status" ]; then
    status=$(awk '{ print $1; exit }' "$out/$proof/status")
  elif grep -q "DONE (" "$out/$proof.log" 2>/dev/null; then
    status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$out/$proof.log" | tail -n 1)
  fi
  verdict=FAIL
  [ "$status" = PASS ] && verdict=PASS
  note=""
  if [ "$verdict" = FAIL ]; then
    note=" ($status, log: $out/$proof.log)"
    if [ -f "$known" ] && grep -q "^- \`\`formal_$proof\`\`" "$known"; then
      known_fail=$((known_fail + 1))
      note="$note known issue"
    else
      fail=$((fail + 1))
    fi
  fi
  seconds=$(cat "$out/$proof.time" 2>/dev/null || echo "?")
  printf '%-28s %-6s depth %-3s %5s s  %s%s\n' "formal_$proof" "$mode" "$depth" "$seconds" "$verdict" "$note"
done

echo "known issues failing: $known_fail"
echo "$(($# - fail - known_fail)) passed, $fail failed"
[ "$fail" -eq 0 ]
