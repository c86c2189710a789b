#!/usr/bin/env bash
# A stream_run of one image with its trace, then checks of the trace:
# zero_run.sh IMAGE "CHECK [options]"... -- [plusargs]
set -uo pipefail
cd "$(dirname "$0")/../.."
image=$1
shift
checks=()
while [ $# -gt 0 ] && [ "$1" != -- ]; do
  checks+=("$1")
  shift
done
[ $# -gt 0 ] && shift
out=${TV_BUILD:-build}/top
trace=$out/zero_${image}$(printf '%s' "$*" | tr -c 'A-Za-z0-9_=' '_' | tr '=' '-').trace
rm -f "$trace"

status=0
bash dv/top/run.sh stream_run +model0="$image" +trace="$trace" "$@" || status=1
[ -s "$trace" ] || { echo "FAIL zero_run: no trace"; exit 1; }
for check in "${checks[@]}"; do
  read -r command options <<<"$check"
  python3 dv/top/zero_check.py "$command" "$trace" "$out/images/$image.bin" $options || status=1
done
exit $status
