#!/usr/bin/env bash
# Engine model and packer self-test
set -euo pipefail
cd "$(dirname "$0")/../.."
out=${TV_BUILD:-build}/top/model
mkdir -p "$out"

python3 dv/scripts/tv_pack.py selftest

cc -O2 -Wall -Wextra -Idv/model/c -o "$out/tvm_eng_test" dv/top/tvm_eng_test.c dv/model/c/tvm_eng.c -lz -lm

args=()
for spec in "minimal 1 0.5" "minimal 2 0.8 --empty-last --minus8" "minimal 3 0.3 --tail-escape" \
            "reference 4 0.5" "reference 5 0.8 --empty-last --minus8" "reference 6 0.3 --tail-escape" \
            "mixed 7 0.5" "mixed 8 0.8 --empty-last" \
            "tail 9 0.5" "tail 10 0.8 --empty-last --minus8"; do
  set -- $spec
  name="$out/$1_$2"
  python3 dv/scripts/tv_pack.py build "$1" --seed "$2" --sparsity "$3" "${@:4}" -o "$name.bin"
  python3 -c "import numpy as np; np.random.default_rng($2).integers(-128, 128, 2560).astype(np.int8).tofile('$name.feat')"
  python3 dv/scripts/tv_pack.py expect "$name.bin" "$name.feat" -o "$name.exp"
  args+=("$name.bin" "$name.feat" "$name.exp")
done
"$out/tvm_eng_test" "${args[@]}"
