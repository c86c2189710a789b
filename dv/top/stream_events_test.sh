#!/usr/bin/env bash
# Streaming events with thresholds from the C model's scores: stream_events_test.sh IMAGE [plusargs]
set -euo pipefail
cd "$(dirname "$0")/../.."
image=$1
shift
out=${TV_BUILD:-build}/top/events
mkdir -p "$out"
base=$out/$image
rm -f "$base".*

# The first run keeps the reset thresholds and writes the C model's smoothed scores. Its PCM
# noise comes from the sample index, so the second run hears the same frames and restarts on
# the same hop whatever its event traffic.
bash dv/top/run.sh stream_events +model0="$image" "$@" +calibrate +scores="$base.calibration"
python3 dv/scripts/event_thresholds.py "$base.calibration" -o "$base.thresholds" \
  --expect "$base.expect"
bash dv/top/run.sh stream_events +model0="$image" "$@" +thresholds="$base.thresholds" \
  +scores="$base.scores" | tee "$base.log"

cmp "$base.calibration" "$base.scores" || {
  echo "FAIL: the scores differ from those the thresholds were chosen from"
  exit 1
}
grep -qxF "$(cat "$base.expect")" "$base.log" || {
  echo "FAIL: the events differ from the thresholds' prediction, $(cat "$base.expect")"
  exit 1
}
echo "PASS stream events $image"
