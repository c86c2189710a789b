#!/usr/bin/env bash
# Float agreement on the feature maps of a streamed run
set -uo pipefail
cd "$(dirname "$0")/../.."
dump=${TV_BUILD:-build}/top/onnx_dump.txt
rm -f "$dump"

# The dump holds the copied maps and the model's logits, so the float check
# stands even when the streamed run reports other failures.
bash dv/top/run.sh stream +hops=24 +watchdog=4000000 +dump="$dump" || echo "stream run failed"
[ -s "$dump" ] || { echo "FAIL onnx_check: no dump"; exit 1; }
python3 dv/scripts/onnx_check.py "$dump" --also ${TV_BUILD:-build}/top/images/reference_0.bin \
  --also ${TV_BUILD:-build}/top/images/reference_1.bin
