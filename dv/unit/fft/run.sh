#!/usr/bin/env bash
# tv_fft unit test: model vectors, Verilator run, float check
set -euo pipefail
cd "$(dirname "$0")/../../.."
source dv/scripts/verilator_build.sh
out=${TV_BUILD:-build}/fft
mkdir -p "$out"

# Tables and rotator choice still match the model
python3 dv/scripts/gen_fft_tables.py --out-dir "$out" >/dev/null
diff -q "$out/tv_fft_twiddle_rom512.v" rtl/fe/tv_fft_twiddle_rom512.v
diff -q "$out/tv_fft_twiddle_rom64.v" rtl/fe/tv_fft_twiddle_rom64.v
python3 dv/scripts/fft_choose_rotator.py >"$out/rotator.txt"

# Vectors
python3 dv/model/fft_fixed.py --seed 1 --frames 24 --vectors "$out/fft_in.hex" "$out/fft_expected.hex"

# Build and run
verilator_build "$out/obj" "$out/build.log" --cc --exe --main --timing --assert -O2 \
  --x-assign unique --x-initial unique \
  -Irtl/include --top-module tb_fft \
  rtl/common/tv_ram_1r1w.v dv/unit/common/strict/tv_ram_1r1w_array.v rtl/common/tv_ram_sp.v \
  dv/unit/common/strict/tv_ram_sp_array.v rtl/common/tv_fifo.v rtl/fe/tv_fft*.v \
  dv/sva/tv_fft_sva.sv dv/unit/fft/tb_fft.sv ||
  { tail -n 30 "$out/build.log"; exit 1; }
# Random initial state of every flop and RAM
"$out/obj/Vtb_fft" +verilator+rand+reset+2 +verilator+seed+5 \
  +in="$out/fft_in.hex" +expected="$out/fft_expected.hex" +out="$out/fft_out.txt" |
  tee "$out/sim.log"
grep -q "^PASS tb_fft" "$out/sim.log"
if grep -q "Assertion failed\|%Error" "$out/sim.log"; then
  exit 1
fi

# The bound checker must flag a frame that starts while fft_in_ready is low
if "$out/obj/Vtb_fft" +violate +in="$out/fft_in.hex" +expected="$out/fft_expected.hex" \
  +out="$out/fft_violate.txt" >"$out/violate.log" 2>&1; then
  echo "bound checker missed a frame start while busy"
  exit 1
fi
grep -q "a_start_only_when_ready" "$out/violate.log"

python3 dv/unit/fft/check_float.py "$out/fft_in.hex" "$out/fft_out.txt"
