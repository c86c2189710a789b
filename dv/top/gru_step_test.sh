#!/usr/bin/env bash
# One GRU step of the C model against float64 on the same INT8 inputs
set -euo pipefail
cd "$(dirname "$0")/../.."
out=${TV_BUILD:-build}/top/gru_step
mkdir -p "$out"
cc -O2 -Wall -shared -fPIC -Idv/model/c -o "$out/libtvm_eng.so" dv/model/c/tvm_eng.c -lm
python3 dv/scripts/gru_step_check.py "$out/libtvm_eng.so"
