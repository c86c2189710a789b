#!/usr/bin/env bash
# tv_det unit test against the testbench's own detection reference
set -euo pipefail
cd "$(dirname "$0")/../../.."
source dv/scripts/verilator_build.sh
out=${TV_BUILD:-build}/det
mkdir -p "$out"
verilator_build "$out/obj" "$out/build.log" --cc --exe --main --assert --timing -Wall -Wno-fatal \
  -Irtl/include \
  rtl/common/tv_ram_1r1w.v dv/unit/common/strict/tv_ram_1r1w_array.v \
  rtl/eng/tv_det.v rtl/eng/tv_det_softmax.v rtl/eng/tv_det_smooth.v rtl/eng/tv_det_fifo.v \
  rtl/eng/tv_det_exp_rom.v rtl/eng/tv_det_recip_rom.v rtl/eng/tv_det_avg_rom.v \
  dv/sva/tv_det_sva.sv dv/unit/det/tb_det.sv \
  --top-module tb_det || {
  tail -n 30 "$out/build.log"
  exit 1
}
"$out/obj/Vtb_det" | tee "$out/run.log"
grep -q "^PASS det_unit" "$out/run.log"
