#!/usr/bin/env bash
# Build and run the tv_dma unit testbench
set -euo pipefail
cd "$(dirname "$0")/../../.."
source dv/scripts/verilator_build.sh
out=${TV_BUILD:-build}/dma
mkdir -p "$out"
verilator_build "$out/obj" "$out/build.log" --cc --exe --main --timing --assert -Wno-fatal \
  -Wno-lint -Wno-style -Irtl/include --top-module tb_dma -o tb_dma \
  --x-assign unique --x-initial unique \
  rtl/common/tv_fifo.v rtl/common/tv_ram_sp.v dv/unit/common/strict/tv_ram_sp_array.v \
  rtl/ctrl/tv_dma.v rtl/ctrl/tv_dma_issue.v rtl/ctrl/tv_dma_crc64.v rtl/ctrl/tv_dma_slots.v \
  dv/sva/tv_dma_sva.sv dv/unit/dma/tb_dma.sv dv/unit/dma/crc_ref.c ||
  { tail -n 40 "$out/build.log"; exit 1; }
"$out/obj/tb_dma" +verilator+seed+7 +verilator+rand+reset+2 | tee "$out/sim.log"
grep -q "TEST PASSED" "$out/sim.log"
! grep -q "Assertion failed\|%Error" "$out/sim.log"
