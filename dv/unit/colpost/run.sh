#!/usr/bin/env bash
# tv_col with tv_post: build with Verilator into build/colpost and run
set -euo pipefail
cd "$(dirname "$0")/../../.."
source dv/scripts/verilator_build.sh
out=${TV_BUILD:-build}/colpost
mkdir -p "$out"

# The C model's GRU step is the reference of the gate stage
gcc -O2 -Wall -Idv/model/c -c dv/model/c/tvm_eng.c -o "$out/tvm_eng.o"
rm -f "$out/obj/tb_colpost"
verilator_build "$out/obj" "$out/build.log" --cc --exe --assert -O2 -Wno-fatal \
  --top-module tb_colpost -Irtl/include \
  rtl/common/tv_fifo.v rtl/eng/tv_col.v rtl/eng/tv_post.v rtl/eng/tv_post_stage.v \
  rtl/eng/tv_post_pool.v rtl/eng/tv_post_param.v rtl/eng/tv_post_requant.v \
  rtl/eng/tv_post_pack.v rtl/eng/tv_post_combine.v rtl/eng/tv_post_gate.v rtl/eng/tv_post_gate_job.v \
  rtl/eng/tv_post_gate_unit.v rtl/eng/tv_gate_sigmoid_rom.v rtl/eng/tv_gate_tanh_rom.v \
  dv/sva/tv_col_sva.sv dv/sva/tv_post_sva.sv dv/sva/tv_post_gate_sva.sv \
  dv/unit/colpost/tb_colpost.sv dv/unit/colpost/tb_colpost.cpp -o tb_colpost \
  -CFLAGS "-I$(realpath dv/model/c)" -LDFLAGS "$(realpath "$out")/tvm_eng.o -lm" ||
  { tail -n 30 "$out/build.log"; exit 1; }
"$out/obj/tb_colpost"
