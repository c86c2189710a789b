#!/usr/bin/env bash
# Build and run the tv_wdec unit testbench
set -euo pipefail
cd "$(dirname "$0")/../../.."
out=${TV_BUILD:-build}/wdec
mkdir -p "$out"
verilator --cc --exe --build -j "$(nproc)" --assert --x-assign unique --x-initial unique -O2 -Wno-fatal -Wno-lint -Wno-style \
  -Irtl/include --top-module tv_wdec -Mdir "$out/obj" -o tb_wdec \
  rtl/common/tv_fifo.v rtl/eng/tv_wdec*.v dv/sva/tv_wdec_sva.sv dv/unit/wdec/tb_wdec.cpp \
  >"$out/build.log" 2>&1 || { tail -n 40 "$out/build.log"; echo "FAIL wdec"; exit 1; }
verilator --binary --timing -O2 -Wno-fatal -Wno-lint -Wno-style -Irtl/include --top-module tb_radix \
  -Mdir "$out/radix" rtl/eng/tv_wdec_radix.v dv/unit/wdec/tb_radix.sv >"$out/radix.log" 2>&1 ||
  { tail -n 40 "$out/radix.log"; echo "FAIL wdec"; exit 1; }
"$out/radix/Vtb_radix" || { echo "FAIL wdec"; exit 1; }
"$out/obj/tb_wdec" +verilator+rand+reset+2 +verilator+seed+7 || { echo "FAIL wdec"; exit 1; }
