#!/usr/bin/env bash
# One measured hop of an image, then its figures against the zero-skipping targets:
# zero_perf.sh IMAGE "CHECK OPTIONS" TEST [plusargs]
set -uo pipefail
cd "$(dirname "$0")/../.."
image=$1
options=$2
shift 2
out=${TV_BUILD:-build}/top
tag=$image$(printf '%s' "$*" | tr -c 'A-Za-z0-9_=' '_' | tr '=' '-')
log=$out/zero_perf_$tag.log
trace=$out/zero_perf_$tag.trace
rm -f "$log" "$trace"

status=0
bash dv/top/run.sh "$@" +model0="$image" +trace="$trace" | tee "$log" || status=1
python3 dv/top/zero_check.py perf "$log" "$out/images/$image.bin" --trace "$trace" $options ||
  status=1
exit $status
