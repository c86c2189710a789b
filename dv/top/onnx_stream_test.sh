#!/usr/bin/env bash
# Float agreement of the streaming reference network over one stream
set -uo pipefail
cd "$(dirname "$0")/../.."
dump=${TV_BUILD:-build}/top/onnx_stream_dump.txt
rm -f "$dump"

# 84 warm-up hops, then 100 decisions. The dump holds every frame of the stream
# and the C model's logits, so the float check stands even when the run reports
# other failures.
bash dv/top/run.sh stream_run +model0=stream_ref_0 +hops=184 +dump="$dump" || echo "stream run failed"
[ -s "$dump" ] || { echo "FAIL onnx_check: no dump"; exit 1; }
python3 dv/scripts/onnx_check.py "$dump"
