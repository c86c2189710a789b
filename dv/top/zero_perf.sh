#!/usr/bin/env bash
# One measured hop of an image, then its figures against the zero-skipping targets:
# zero_perf.sh IMAGE "CHECK OPTIONS" TEST [plusargs]
set -uo pipefail
cd "$(dirname "$0")/../.."
image=$1
options=$2
shift 2
out=${TV_BUILD:-build}/top
log=$out/zero_perf_$image.log

status=0
bash dv/top/run.sh "$@" +model0="$image" | tee "$log" || status=1
python3 dv/top/zero_check.py perf "$log" "$out/images/$image.bin" $options || status=1
exit $status
