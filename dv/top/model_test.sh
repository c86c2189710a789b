#!/usr/bin/env bash
# Engine model and packer self-test
set -euo pipefail
cd "$(dirname "$0")/../.."
out=${TV_BUILD:-build}/top/model
mkdir -p "$out"

python3 dv/scripts/tv_pack.py selftest

cc -O2 -Wall -Wextra -Idv/model/c -o "$out/tvm_eng_test" dv/top/tvm_eng_test.c dv/model/c/tvm_eng.c -lz -lm
cc -O2 -Wall -shared -fPIC -Idv/model/c -o "$out/libtvm_eng.so" dv/model/c/tvm_eng.c -lm

args=()
for spec in "minimal 1 0.5" "minimal 2 0.8 --empty-last --minus8" "minimal 3 0.3 --tail-escape" \
            "reference 4 0.5" "reference 5 0.8 --empty-last --minus8" "reference 6 0.3 --tail-escape" \
            "mixed 7 0.5" "mixed 8 0.8 --empty-last" \
            "tail 9 0.5" "tail 10 0.8 --empty-last --minus8" \
            "conv5_s11 11 0.5" "conv5_s21 12 0.5 --empty-last" "conv5_s12 13 0.5 --minus8" \
            "conv5_s22 14 0.8" "pool 15 0.5" "wide 16 0.5" "acc 17 0.5" "uniform 18 0" \
            "uniform 19 1" "random 20 1.0" "random 21 1.0" "random 22 0.5" "random 23 1.0 --tail-escape" \
            "random 24 1.0 --empty-last --minus8" "random 25 0.3" "random 26 1.0" "random 27 1.0" \
            "mixed 41 0.5 --bad-stream short --bad-layer last" "reference 42 0.8 --bad-stream mid" \
            "tail 43 0.5 --bad-stream past --bad-layer first" "minimal 44 0.5 --bad-stream zero" \
            "conv5_s21 45 0.8 --bad-stream mid --bad-layer 1" "reference 46 0.5 --bad-stream past --bad-layer 1" \
            "random 47 1.0 --bad-stream random --bad-layer random" \
            "random 48 1.0 --bad-stream random --bad-layer random"; do
  set -- $spec
  name="$out/$1_$2"
  python3 dv/scripts/tv_pack.py build "$1" --seed "$2" --sparsity "$3" "${@:4}" -o "$name.bin"
  python3 -c "import numpy as np; np.random.default_rng($2).integers(-128, 128, 2560).astype(np.int8).tofile('$name.feat')"
  python3 dv/scripts/tv_pack.py expect "$name.bin" "$name.feat" -o "$name.exp"
  args+=("$name.bin" "$name.feat" "$name.exp")
done
"$out/tvm_eng_test" "${args[@]}"

# images that break one rule, then the C model's checks against the packer's on every image
# and on random field changes of each
for rule in kind kernel channels level magic layers_0 layers_33 classes_0 classes_17 ly0 lx0 \
  image_bytes_low image_bytes_high last_kind last_classes; do
  python3 dv/scripts/tv_pack.py build mixed --seed 30 --bad "$rule" -o "$out/bad_$rule.bin"
done
python3 dv/scripts/tv_pack.py build wide --seed 31 --bad capacity -o "$out/bad_capacity.bin"
for rule in relu6_128 relu6_255; do
  python3 dv/scripts/tv_pack.py build conv5_s21 --seed 32 --bad "$rule" -o "$out/bad_$rule.bin"
done
python3 dv/scripts/tv_pack.py build conv5_s21 --seed 32 --relu6-max 127 -o "$out/relu6_127.bin"
python3 dv/scripts/tv_pack.py crosscheck "$out/libtvm_eng.so" "$out"/*.bin --mutants 12
