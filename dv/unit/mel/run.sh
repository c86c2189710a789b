#!/usr/bin/env bash
# tv_mel unit test
set -euo pipefail
out=${TV_BUILD:-build}/mel
mkdir -p "$out"
jobs=$(nproc 2>/dev/null || echo 2)
python3 dv/unit/mel/mel_model.py "$out/cases"
verilator --binary --assert --timing --x-initial unique --x-assign unique -j "$jobs" -Wall -Wno-fatal -Irtl/include \
  rtl/common/tv_fifo.v rtl/common/tv_ram_sp.v rtl/common/tv_ram_sp_array.v \
  rtl/common/tv_ram_1r1w.v rtl/common/tv_ram_1r1w_array.v \
  rtl/fe/tv_mel.v rtl/fe/tv_mel_power.v rtl/fe/tv_mel_walk.v rtl/fe/tv_mel_band.v \
  rtl/fe/tv_mel_ring.v rtl/fe/tv_log2_rom.v dv/sva/tv_common_sva.sv dv/sva/tv_mel_sva.sv \
  dv/unit/mel/tb_mel.sv --top-module tb_mel -Mdir "$out/obj" >"$out/build.log" 2>&1 ||
  { tail -n 30 "$out/build.log"; exit 1; }
"$out/obj/Vtb_mel" +cases="$out/cases" +verilator+rand+reset+2 +verilator+seed+7 | tee "$out/run.log"
grep -q "^PASS tb_mel" "$out/run.log"
