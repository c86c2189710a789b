#!/usr/bin/env bash
# Measured hops of a streaming image, then the hop figure of each:
# zero_hops.sh IMAGE "CHECK OPTIONS" [plusargs]
set -uo pipefail
cd "$(dirname "$0")/../.."
image=$1
options=$2
shift 2
out=${TV_BUILD:-build}/top
log=$out/zero_hops_$image.log
trace=$out/zero_hops_$image.trace
cycles=$out/zero_hops_$image.cycles
rm -f "$log" "$trace" "$cycles"
[ -s "$out/images/$image.log" ] && cat "$out/images/$image.log"

# The cycle trace is only asked for because with it the testbench prints the C model's live
# terms and decode cycles after every hop, not only after the hops of +perf.
status=0
bash dv/top/run.sh stream_run +model0="$image" +measured +perf +busy=0 +trace="$trace" \
  +cycles="$cycles" "$@" | tee "$log" || status=1
[ -s "$trace" ] || { echo "FAIL zero_hops: no trace"; exit 1; }
python3 dv/top/zero_check.py hops "$log" "$trace" "$out/images/$image.bin" $options || status=1
exit $status
