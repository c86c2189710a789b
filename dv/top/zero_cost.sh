#!/usr/bin/env bash
# Cost of skipping where nothing is dead, on the reference network and the reference streaming
# network: hop cycles with skipping on against off
set -uo pipefail
cd "$(dirname "$0")/../.."
status=0
bash dv/top/zero_onoff.sh cost_ref --cost stream_run +model0=reference_0 +hops=3 || status=1
bash dv/top/zero_onoff.sh cost_stream_ref --cost stream_run +model0=stream_ref_0 +hops=12 ||
  status=1
exit $status
