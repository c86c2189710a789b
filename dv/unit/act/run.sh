#!/usr/bin/env bash
# tv_act unit test: build with Verilator into build/act and run
set -euo pipefail
cd "$(dirname "$0")/../../.."
out=${TV_BUILD:-build}/act
mkdir -p "$out"
jobs=$(nproc 2>/dev/null || echo 2)
verilator --cc --exe --build -j "$jobs" --assert -O2 -Wno-fatal \
  --Mdir "$out/obj" --top-module tv_act -Irtl/include \
  rtl/common/tv_ram_sp.v rtl/common/tv_ram_sp_array.v rtl/eng/tv_act.v \
  dv/sva/tv_act_sva.sv dv/unit/act/tb_act.cpp -o tb_act >"$out/build.log" 2>&1 ||
  { tail -n 30 "$out/build.log"; exit 1; }
"$out/obj/tb_act"
