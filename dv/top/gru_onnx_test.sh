#!/usr/bin/env bash
# A long streaming run against the C model, then its top class against onnxruntime:
# gru_onnx_test.sh IMAGE [plusargs]
set -uo pipefail
cd "$(dirname "$0")/../.."
image=$1
shift
dump=${TV_BUILD:-build}/top/${image}_onnx_dump.txt
rm -f "$dump"

# The dump holds every frame of the stream and the C model's logits, so the float check
# stands even when the run reports other failures
status=0
bash dv/top/run.sh stream_run +model0="$image" +dump="$dump" "$@" || status=1
[ -s "$dump" ] || { echo "FAIL onnx_check: no dump"; exit 1; }
python3 dv/scripts/onnx_check.py "$dump" || status=1
exit $status
