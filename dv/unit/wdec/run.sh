#!/usr/bin/env bash
# Build and run the tv_wdec unit testbench
set -euo pipefail
cd "$(dirname "$0")/../../.."
source dv/scripts/verilator_build.sh
out=${TV_BUILD:-build}/wdec
mkdir -p "$out"
verilator_build "$out/obj" "$out/build.log" --cc --exe --assert --x-assign unique \
  --x-initial unique -O2 -Wno-fatal -Wno-lint -Wno-style \
  -Irtl/include --top-module tv_wdec -o tb_wdec \
  rtl/common/tv_fifo.v rtl/common/tv_fifo_2w.v rtl/common/tv_ram_1r1w.v dv/unit/common/strict/tv_ram_1r1w_array.v \
  rtl/eng/tv_wdec*.v \
  dv/sva/tv_wdec_sva.sv dv/sva/tv_wdec_drop_sva.sv dv/sva/tv_wdec_steps_sva.sv \
  dv/sva/tv_wdec_dense8_sva.sv dv/sva/tv_fifo_2w_sva.sv \
  dv/unit/wdec/tb_wdec.vlt dv/unit/wdec/tb_wdec.cpp ||
  { tail -n 40 "$out/build.log"; echo "FAIL wdec"; exit 1; }
verilator_build "$out/radix" "$out/radix.log" --cc --exe --main --timing -O2 -Wno-fatal \
  -Wno-lint -Wno-style -Irtl/include --top-module tb_radix \
  rtl/eng/tv_wdec_radix.v dv/unit/wdec/tb_radix.sv ||
  { tail -n 40 "$out/radix.log"; echo "FAIL wdec"; exit 1; }
"$out/radix/Vtb_radix" || { echo "FAIL wdec"; exit 1; }
"$out/obj/tb_wdec" +verilator+rand+reset+2 +verilator+seed+7 || { echo "FAIL wdec"; exit 1; }
