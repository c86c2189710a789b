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

# Dead output channels, and quiet maps whose 40 oldest frames and 12 lowest bands are 0, so
# that the masks cover whole channels and parts of planes: network, seed, sparsity, dead
# fraction and quiet map
for spec in "reference 50 0.5 0.25 0" "reference 51 0.5 0.5 1" "minimal 52 0.5 0.5 1" \
            "mixed 53 0.5 0.5 0" "tail 54 0.8 0.25 1" "conv5_s22 55 0.5 0.5 0" \
            "conv5_s12 56 0.5 0.3 1" "pool 57 0.5 0.5 1" "wide 58 0.5 0.3 0" "uniform 59 0.5 0.5 1" \
            "random 60 1.0 0.5 0" "random 61 1.0 0.25 1" "random 62 0.5 0.5 1" "mixed 63 0.8 0 1" \
            "reference 64 0.5 0 1" "conv5_s21 65 0.5 0 1"; do
  set -- $spec
  name="$out/$1_$2"
  python3 dv/scripts/tv_pack.py build "$1" --seed "$2" --sparsity "$3" --dead-fraction "$4" \
    --dead-seed "$2" -o "$name.bin"
  python3 -c "import numpy as np
m = np.random.default_rng($2).integers(-128, 128, (40, 64)).astype(np.int8)
if $5:
    m[:, :40] = 0
    m[:12] = 0
m.tofile('$name.feat')"
  python3 dv/scripts/tv_pack.py expect "$name.bin" "$name.feat" -o "$name.exp"
  args+=("$name.bin" "$name.feat" "$name.exp")
done

# streaming networks over enough hops to pass warm-up, restarted on an odd hop. An image with
# dead channels must show fewer live terms than terms in its convolutions, and its frames fall
# silent for six hops in every sixteen, so that layer 0 sees dead steps too.
for spec in "stream_ref 1 0.5 200" "stream_ref 2 0.8 200 --empty-last --minus8" \
            "stream_small 3 0.5 60" "stream_small 4 0.3 50 --tail-escape" "stream_s2r3 5 0.5 90" \
            "stream_tpool 15 0.5 40" "stream_decimate 23 0.5 40" "stream_random 301 0.5 300" \
            "stream_sx2 6 0.5 320" "stream_long 7 0.5 420" "stream_c128 8 0.5 100" \
            "stream_c256 9 0.8 80" "stream_random 10 1.0 300" "stream_random 11 1.0 300" \
            "stream_random 12 0.5 300" "stream_random 13 1.0 450" "stream_random 14 1.0 450" \
            "stream_fc_tpool 16 0.5 60" "stream_fc_tpool_s2 17 0.8 90 --empty-last --minus8" \
            "stream_fc_tpool_random 302 1.0 120" "stream_fc_tpool_random 303 0.5 120" \
            "stream_ref_t4 22 0.5 120" "stream_random 351 0.7 150" \
            "stream_ref 70 0.5 200 --dead-fraction 0.5 --dead-seed 3" \
            "stream_fc_tpool 71 0.5 60 --dead-fraction 0.5 --dead-seed 4" \
            "stream_fc_tpool_random 72 1.0 120 --dead-fraction 0.25 --dead-seed 5" \
            "stream_random 73 1.0 150 --dead-fraction 0.5 --dead-seed 6" \
            "stream_random 75 1.0 150 --dead-fraction 0.5 --dead-seed 75" \
            "stream_ref 76 0.5 200 --no-bitmaps --dead-fraction 0.5 --dead-seed 7" \
            "stream_c128 77 0.8 100 --dead-fraction 0.25 --dead-seed 8" \
            "gru_ref 81 0.5 200 --dead-fraction 0.5 --dead-seed 9" "gru_g2 82 0.5 120" \
            "fc8_stream 83 0.5 80 --fc8-out 33 --fc8-extreme"; do
  set -- $spec
  name="$out/$1_$2"
  restart=$(( $4 / 3 | 1 ))
  python3 dv/scripts/tv_pack.py build "$1" --seed "$2" --sparsity "$3" "${@:5}" -o "$name.bin"
  case "$*" in *--dead-fraction*) silent=1 ;; *) silent=0 ;; esac
  python3 -c "import numpy as np
f = np.random.default_rng($2).integers(-128, 128, ($4, 40)).astype(np.int8)
if $silent:
    f[np.arange($4) % 16 >= 10] = 0
f.tofile('$name.frames')"
  python3 dv/scripts/tv_pack.py stream-expect "$name.bin" "$name.frames" --restart "$restart" -o "$name.sexp"
  case "$*" in *--dead-fraction*) mode=--stream-dead ;; *) mode=--stream ;; esac
  args+=("$mode" "$name.bin" "$name.frames" "$name.sexp" "$restart")
  args+=(--terms "$name.bin" "$(python3 dv/scripts/tv_pack.py terms "$name.bin" | awk '/total/ {print $2}')")
done

# bind footprint check: the reference full model beside the reference streaming network does
# not fit, two streaming networks and a small full model beside one do
python3 dv/scripts/tv_pack.py build reference --seed 15 -o "$out/fit_reference.bin"
python3 dv/scripts/tv_pack.py build mixed --seed 16 -o "$out/fit_mixed.bin"
args+=(--foot "$out/stream_ref_1.bin" 144 336 --foot "$out/stream_ref_76.bin" 136 321
       --fits "$out/fit_reference.bin" "$out/stream_ref_1.bin" 0
       --fits "$out/stream_ref_1.bin" "$out/stream_ref_2.bin" 1
       --fits "$out/fit_mixed.bin" "$out/stream_ref_1.bin" 1
       --fits "$out/fit_reference.bin" "$out/reference_4.bin" 1)
# decode cycles of every image against the packer's walk of its streams
for image in $(printf '%s\n' "${args[@]}" | grep '\.bin$' | sort -u); do
  args+=(--cycles "$image" "$(python3 dv/scripts/tv_pack.py decode-cycles "$image")")
done
"$out/tvm_eng_test" "${args[@]}"

# the DPI layer played by the engine model: a streaming model beside a full one, a second bind
# of position 1 refused or applied, an overrun and warm-up twice
vltstd=$(verilator --getenv VERILATOR_ROOT)/include/vltstd
cc -O2 -Wall -Wextra -DTVM_DPI_TEST -I"$vltstd" -Isw -Idv/model/c -o "$out/tvm_dpi_test" \
  dv/top/tvm_eng_test.c dv/model/c/tvm_eng.c dv/model/c/tvm_dpi.c -lz -lm
python3 dv/scripts/tv_pack.py build stream_tpool --seed 17 -o "$out/dpi_tpool.bin"
python3 dv/scripts/tv_pack.py build mixed --seed 19 --dead-fraction 0.5 --dead-seed 2 \
  -o "$out/dpi_mixed_dead.bin"
for skip in 1 0; do
  "$out/tvm_dpi_test" --zero-skip $skip --dpi "$out/stream_ref_1.bin" "$out/fit_mixed.bin" \
    "$out/fit_reference.bin" 1
  "$out/tvm_dpi_test" --zero-skip $skip --dpi "$out/dpi_tpool.bin" "$out/fit_mixed.bin" \
    "$out/fit_reference.bin" 0
  "$out/tvm_dpi_test" --zero-skip $skip --dpi "$out/stream_fc_tpool_71.bin" \
    "$out/dpi_mixed_dead.bin" "$out/fit_reference.bin" 0
  "$out/tvm_dpi_test" --zero-skip $skip --dpi "$out/stream_ref_70.bin" \
    "$out/dpi_mixed_dead.bin" "$out/fit_reference.bin" 1
  "$out/tvm_dpi_test" --zero-skip $skip --dpi "$out/stream_ref_76.bin" \
    "$out/dpi_mixed_dead.bin" "$out/fit_reference.bin" 1
  "$out/tvm_dpi_test" --zero-skip $skip --dpi "$out/gru_ref_81.bin" "$out/fit_mixed.bin" \
    "$out/fit_reference.bin" 0
done
python3 dv/scripts/tv_pack.py build stream_small --seed 18 --bad stream_pad -o "$out/dpi_bad_0.bin"
python3 dv/scripts/tv_pack.py build stream_small --seed 18 --bad ring_overlap -o "$out/dpi_bad_2.bin"
"$out/tvm_dpi_test" --dpi-bad "$out/dpi_bad_0.bin" 0 --dpi-bad "$out/dpi_bad_2.bin" 1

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
python3 dv/scripts/tv_pack.py build mixed --seed 33 --bad tpool_full -o "$out/bad_tpool_full.bin"
for rule in stream_lx0 foot0_769 stream_pad stream_depth tpool_depth ring_overlap ring_buffer \
  out_buffer ring_words ring_foot bitmap_gapool bitmap_tpool bitmap_words; do
  python3 dv/scripts/tv_pack.py build stream_ref --seed 34 --bad "$rule" -o "$out/bad_$rule.bin"
done
python3 dv/scripts/tv_pack.py build stream_sy4 --seed 35 -o "$out/bad_stream_sy4.bin"
python3 dv/scripts/tv_pack.py crosscheck "$out/libtvm_eng.so" "$out"/*.bin --mutants 12
