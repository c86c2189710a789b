#!/usr/bin/env bash
# tv_act unit test: build with Verilator into build/act and run
set -euo pipefail
cd "$(dirname "$0")/../../.."
source dv/scripts/verilator_build.sh
out=${TV_BUILD:-build}/act
mkdir -p "$out"
verilator_build "$out/obj" "$out/build.log" --cc --exe --assert -O2 -Wno-fatal \
  --top-module tv_act -Irtl/include \
  rtl/common/tv_ram_sp.v dv/unit/common/strict/tv_ram_sp_array.v rtl/eng/tv_act.v \
  dv/sva/tv_act_sva.sv dv/unit/act/tb_act.cpp -o tb_act ||
  { tail -n 30 "$out/build.log"; exit 1; }
"$out/obj/tb_act"
