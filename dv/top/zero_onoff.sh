#!/usr/bin/env bash
# One test run with zero-skipping on and again off: zero_onoff.sh TAG [--cost] [--drops] TEST [plusargs]
set -uo pipefail
cd "$(dirname "$0")/../.."
tag=$1
shift
options=()
while [ $# -gt 0 ] && [ "${1#--}" != "$1" ]; do
  options+=("$1")
  shift
done
out=${TV_BUILD:-build}/top
rm -f "$out/${tag}_on.trace" "$out/${tag}_off.trace"

# PCM noise from the sample index, so that both runs hear the same frames
status=0
bash dv/top/run.sh "$@" +steady +zero_skip=1 +trace="$out/${tag}_on.trace" || status=1
bash dv/top/run.sh "$@" +steady +zero_skip=0 +trace="$out/${tag}_off.trace" || status=1
python3 dv/top/zero_compare.py "${options[@]}" "$out/${tag}_on.trace" "$out/${tag}_off.trace" ||
  status=1
exit $status
