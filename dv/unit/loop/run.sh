#!/usr/bin/env bash
# Build and run the tv_loop unit testbench
set -euo pipefail
cd "$(dirname "$0")/../../.."
source dv/scripts/verilator_build.sh
out=${TV_BUILD:-build}/loop
mkdir -p "$out"
verilator_build "$out/obj" "$out/build.log" --cc --exe --assert --x-assign unique \
  --x-initial unique -O2 -Wno-fatal -Wno-lint -Wno-style \
  -Irtl/include --top-module tv_loop -o tb_loop \
  rtl/eng/tv_loop*.v dv/sva/tv_loop_sva.sv dv/unit/loop/tb_loop.cpp || { tail -n 40 "$out/build.log"; echo "FAIL loop"; exit 1; }
"$out/obj/tb_loop" +verilator+rand+reset+2 +verilator+seed+7 || { echo "FAIL loop"; exit 1; }
