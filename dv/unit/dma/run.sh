#!/usr/bin/env bash
# Build and run the tv_dma unit testbench
set -euo pipefail
cd "$(dirname "$0")/../../.."
out=${TV_BUILD:-build}/dma
mkdir -p "$out"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -Irtl/include --top-module tb_dma -Mdir "$out/obj" -o tb_dma \
  -j "$(nproc)" --x-assign unique --x-initial unique \
  rtl/common/tv_fifo.v rtl/common/tv_ram_sp.v rtl/common/tv_ram_sp_array.v \
  rtl/ctrl/tv_dma.v rtl/ctrl/tv_dma_issue.v rtl/ctrl/tv_dma_crc64.v rtl/ctrl/tv_dma_slots.v \
  dv/sva/tv_dma_sva.sv dv/unit/dma/tb_dma.sv dv/unit/dma/crc_ref.c >"$out/build.log" 2>&1 ||
  { tail -n 40 "$out/build.log"; exit 1; }
"$out/obj/tb_dma" +verilator+seed+7 +verilator+rand+reset+2 | tee "$out/sim.log"
grep -q "TEST PASSED" "$out/sim.log"
! grep -q "Assertion failed\|%Error" "$out/sim.log"
