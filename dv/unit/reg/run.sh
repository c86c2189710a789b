#!/usr/bin/env bash
# Build and run the tv_reg unit testbench and the register header check
set -euo pipefail
cd "$(dirname "$0")/../../.."
source dv/scripts/verilator_build.sh
out=${TV_BUILD:-build}/reg
mkdir -p "$out"
python3 dv/unit/reg/check_header.py
verilator_build "$out/obj" "$out/build.log" --cc --exe --main --timing --assert -Wno-fatal \
  -Wno-lint -Wno-style -Irtl/include --top-module tb_reg -o tb_reg \
  --x-assign unique --x-initial unique -CFLAGS "-I$PWD/sw" \
  rtl/common/tv_fifo.v rtl/ctrl/tv_reg.v rtl/ctrl/tv_reg_dispatch.v \
  dv/sva/tv_reg_sva.sv dv/unit/reg/tb_reg.sv dv/unit/reg/desc_dpi.c ||
  { tail -n 40 "$out/build.log"; exit 1; }
"$out/obj/tb_reg" +verilator+seed+11 +verilator+rand+reset+2 | tee "$out/sim.log"
grep -q "TEST PASSED" "$out/sim.log"
! grep -q "Assertion failed\|%Error" "$out/sim.log"
