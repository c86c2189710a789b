#!/usr/bin/env bash
# Column use of the first layer at 80% sparsity over several weight seeds
set -uo pipefail
cd "$(dirname "$0")/../.."
status=0
for seed in 21 22 23 24; do
  bash dv/top/run.sh perf +model0=l0_$seed || status=1
done
exit $status
