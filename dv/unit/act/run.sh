#!/usr/bin/env bash
# tv_act unit test: build with Verilator into build/act and run, at the full
# 768 words per buffer and at the reduced 128 of the tv_act128 layout run
set -euo pipefail
cd "$(dirname "$0")/../../.."
source dv/scripts/verilator_build.sh
out=${TV_BUILD:-build}/act
mkdir -p "$out"
for words in 768 128; do
  verilator_build "$out/obj_$words" "$out/build_$words.log" --cc --exe --assert -O2 -Wno-fatal \
    --top-module tv_act -Irtl/include -GWORDS="$words" -CFLAGS -DTV_ACT_TEST_WORDS="$words" \
    rtl/common/tv_ram_sp.v dv/unit/common/strict/tv_ram_sp_array.v rtl/eng/tv_act.v \
    dv/sva/tv_act_sva.sv dv/unit/act/tb_act.cpp -o tb_act ||
    { tail -n 30 "$out/build_$words.log"; exit 1; }
  echo "tv_act with $words words per buffer"
  "$out/obj_$words/tb_act"
done
