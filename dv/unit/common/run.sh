#!/usr/bin/env bash
# Wrapper self-test: FIFO and RAM wrappers against models, checkers bound
set -euo pipefail
cd "$(dirname "$0")/../../.."
source dv/scripts/verilator_build.sh
out=${TV_BUILD:-build}/common
mkdir -p "$out"
verilator_build "$out/obj" "$out/build.log" --cc --exe --main --assert --timing -Wall -Wno-fatal \
  -Irtl/include \
  rtl/common/tv_fifo.v rtl/common/tv_ram_sp.v rtl/common/tv_ram_sp_array.v \
  rtl/common/tv_ram_1r1w.v rtl/common/tv_ram_1r1w_array.v \
  dv/sva/tv_common_sva.sv dv/unit/common/tb_common.sv \
  --top-module tb_common
"$out/obj/Vtb_common" | tee "$out/run.log"
grep -q "^PASS tb_common" "$out/run.log"
