#!/usr/bin/env bash
# tv_mel unit test
set -euo pipefail
cd "$(dirname "$0")/../../.."
source dv/scripts/verilator_build.sh
out=${TV_BUILD:-build}/mel
mkdir -p "$out"
python3 dv/unit/mel/mel_model.py "$out/cases"
verilator_build "$out/obj" "$out/build.log" --cc --exe --main --assert --timing \
  --x-initial unique --x-assign unique -Wall -Wno-fatal -Irtl/include \
  rtl/common/tv_fifo.v rtl/common/tv_ram_sp.v dv/unit/common/strict/tv_ram_sp_array.v \
  rtl/common/tv_ram_1r1w.v dv/unit/common/strict/tv_ram_1r1w_array.v \
  rtl/fe/tv_mel.v rtl/fe/tv_mel_power.v rtl/fe/tv_mel_walk.v rtl/fe/tv_mel_acc.v \
  rtl/fe/tv_mel_weigh.v rtl/fe/tv_mel_band.v rtl/fe/tv_mel_ring.v rtl/fe/tv_log2_rom.v \
  dv/sva/tv_common_sva.sv dv/sva/tv_mel_sva.sv \
  dv/unit/mel/tb_mel.sv --top-module tb_mel ||
  { tail -n 30 "$out/build.log"; exit 1; }
"$out/obj/Vtb_mel" +cases="$out/cases" +verilator+rand+reset+2 +verilator+seed+7 | tee "$out/run.log"
grep -q "^PASS tb_mel" "$out/run.log"
