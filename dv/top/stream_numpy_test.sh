#!/usr/bin/env bash
# Streaming run against the C model, then its logits against the NumPy pass: stream_numpy_test.sh NAME [plusargs]
set -uo pipefail
cd "$(dirname "$0")/../.."
name=$1
shift
dump=${TV_BUILD:-build}/top/${name}_dump.txt
rm -f "$dump"

# The testbench fails on any logit that differs from the C model, and the dump holds every
# frame with the C model's logits, so both checks together hold the block to the NumPy pass.
# A rebind gives the dump a second stream.
status=0
bash dv/top/run.sh stream_run +model0="$name" +dump="$dump" "$@" || status=1
[ -s "$dump" ] || { echo "FAIL stream_numpy: no dump"; exit 1; }
python3 dv/scripts/tv_pack.py stream-dump-check "$dump" --streams 2 || status=1
exit $status
