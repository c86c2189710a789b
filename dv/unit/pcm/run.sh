#!/usr/bin/env bash
# tv_pcm unit test
set -euo pipefail
cd "$(dirname "$0")/../../.."
source dv/scripts/verilator_build.sh
out=${TV_BUILD:-build}/pcm
mkdir -p "$out"
python3 dv/unit/pcm/pcm_model.py "$out/cases"
verilator_build "$out/obj" "$out/build.log" --cc --exe --main --assert --timing \
  --x-initial unique --x-assign unique -Wall -Wno-fatal -Irtl/include \
  rtl/common/tv_fifo.v rtl/common/tv_ram_sp.v dv/unit/common/strict/tv_ram_sp_array.v \
  rtl/fe/tv_pcm.v rtl/fe/tv_pcm_preemph.v rtl/fe/tv_pcm_peak.v rtl/fe/tv_pcm_window.v \
  rtl/fe/tv_hann_rom.v dv/sva/tv_common_sva.sv dv/sva/tv_pcm_sva.sv dv/unit/pcm/tb_pcm.sv \
  --top-module tb_pcm || { tail -n 30 "$out/build.log"; exit 1; }
"$out/obj/Vtb_pcm" +cases="$out/cases" +verilator+rand+reset+2 +verilator+seed+7 | tee "$out/run.log"
grep -q "^PASS tb_pcm" "$out/run.log"
