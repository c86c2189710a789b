#!/usr/bin/env bash
# Cost of skipping where nothing is dead: hop cycles with skipping on against off, on the
# reference networks and on the same networks with every hidden output held above zero
set -uo pipefail
cd "$(dirname "$0")/../.."
status=0
bash dv/top/zero_onoff.sh cost_ref --cost stream_run +model0=reference_0 +hops=3 || status=1
bash dv/top/zero_onoff.sh cost_stream_ref --cost stream_run +model0=stream_ref_0 +hops=12 ||
  status=1
bash dv/top/zero_onoff.sh cost_lifted_ref --cost --no-drops stream_run +model0=zero_cost_ref \
  +hops=3 || status=1
bash dv/top/zero_onoff.sh cost_lifted_stream --cost --no-drops stream_run \
  +model0=zero_cost_stream +hops=12 || status=1
exit $status
