#!/usr/bin/env bash
# A run with the cycle trace, then the GRU and INT8 FC figures of its hops:
# gru_perf.sh TAG "CHECK OPTIONS" TEST [plusargs]
set -uo pipefail
cd "$(dirname "$0")/../.."
tag=$1
options=$2
shift 2
out=${TV_BUILD:-build}/top
log=$out/gru_perf_$tag.log
cycles=$out/gru_perf_$tag.cycles
rm -f "$log" "$cycles"

# the check reads each model's layers from its image
images=()
for arg in "$@"; do
  case "$arg" in
    +model0=*) images+=(--image "0=$out/images/${arg#+model0=}.bin") ;;
    +model1=*) images+=(--image "1=$out/images/${arg#+model1=}.bin") ;;
  esac
done

status=0
bash dv/top/run.sh "$@" +cycles="$cycles" | tee "$log" || status=1
[ -s "$cycles" ] || { echo "FAIL gru_perf: no cycle trace"; exit 1; }
python3 dv/top/gru_check.py "$log" "$cycles" "${images[@]}" $options || status=1
exit $status
