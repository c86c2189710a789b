#!/usr/bin/env bash
# tv_pcm unit test
set -euo pipefail
out=${TV_BUILD:-build}/pcm
mkdir -p "$out"
jobs=$(nproc 2>/dev/null || echo 2)
python3 dv/unit/pcm/pcm_model.py "$out/cases"
verilator --binary --assert --timing --x-initial unique --x-assign unique -j "$jobs" -Wall -Wno-fatal -Irtl/include \
  rtl/common/tv_fifo.v rtl/common/tv_ram_sp.v rtl/common/tv_ram_sp_array.v \
  rtl/fe/tv_pcm.v rtl/fe/tv_pcm_preemph.v rtl/fe/tv_pcm_peak.v rtl/fe/tv_pcm_window.v \
  rtl/fe/tv_hann_rom.v dv/sva/tv_common_sva.sv dv/sva/tv_pcm_sva.sv dv/unit/pcm/tb_pcm.sv \
  --top-module tb_pcm -Mdir "$out/obj" >"$out/build.log" 2>&1 || { tail -n 30 "$out/build.log"; exit 1; }
"$out/obj/Vtb_pcm" +cases="$out/cases" +verilator+rand+reset+2 +verilator+seed+7 | tee "$out/run.log"
grep -q "^PASS tb_pcm" "$out/run.log"
