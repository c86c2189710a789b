#!/usr/bin/env bash
# tv_sched unit test with behavioural neighbours
set -euo pipefail
cd "$(dirname "$0")/../../.."
source dv/scripts/verilator_build.sh
out=${TV_BUILD:-build}/sched
mkdir -p "$out"
verilator_build "$out/obj" "$out/build.log" --cc --exe --main --assert --timing -Wall -Wno-fatal \
  -Irtl/include rtl/eng/tv_sched.v rtl/eng/tv_sched_bind.v rtl/eng/tv_sched_desc.v rtl/eng/tv_sched_gru.v \
  rtl/eng/tv_sched_copy.v rtl/eng/tv_sched_stream.v rtl/eng/tv_sched_track.v \
  dv/sva/tv_sched_sva.sv dv/sva/tv_sched_stream_sva.sv dv/unit/sched/tb_sched.sv \
  --top-module tb_sched || {
  tail -n 30 "$out/build.log"
  exit 1
}
# Ring latencies of 1 to 4 cycles
for latency in 2 1 3 4; do
  "$out/obj/Vtb_sched" +latency=$latency | tee "$out/run_$latency.log"
  grep -q "^PASS sched_unit" "$out/run_$latency.log"
done

# Self-test of the engine buffer checker
verilator_build "$out/sva_obj" "$out/sva_build.log" --cc --exe --main --assert --timing \
  -Wall -Wno-fatal dv/sva/tv_engine_sva.sv dv/unit/sched/tb_engine_sva.sv \
  --top-module tb_engine_sva || {
  tail -n 30 "$out/sva_build.log"
  exit 1
}
"$out/sva_obj/Vtb_engine_sva" +sva_count_only | tee "$out/sva_run.log"
grep -q "^PASS engine_sva" "$out/sva_run.log"
