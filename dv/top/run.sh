#!/usr/bin/env bash
# Build the top-level testbench once, then run one test: run.sh TEST [plusargs]
set -euo pipefail
cd "$(dirname "$0")/../.."
out=${TV_BUILD:-build}/top
images=$out/images
obj=$out/obj
mkdir -p "$out" "$images"
test=$1
shift

build() {
  # model images
  local pack="python3 dv/scripts/tv_pack.py build"
  while read -r name kind seed sparsity extra; do
    case "$name" in "" | "#"*) continue ;; esac
    if [ ! -s "$images/$name.bin" ] || [ dv/scripts/tv_pack.py -nt "$images/$name.bin" ] ||
      [ dv/top/images.lst -nt "$images/$name.bin" ]; then
      $pack "$kind" --seed "$seed" --sparsity "$sparsity" $extra -o "$images/$name.bin"
    fi
  done <dv/top/images.lst

  # register header as SystemVerilog localparams
  gcc -dM -E -Isw sw/tv_regs.h |
    awk '$1 == "#define" && $2 ~ /^TV_/ && $2 !~ /\(/ && NF >= 3 { print $2 }' >"$out/reg_names.txt"
  {
    echo '#include <stdio.h>'
    echo '#include "tv_regs.h"'
    echo 'int main(void) {'
    echo '  puts("// Generated from sw/tv_regs.h by dv/top/run.sh");'
    while read -r name; do
      echo "  printf(\"localparam int unsigned $name = 32'h%08x;\\n\", (unsigned)($name));"
    done <"$out/reg_names.txt"
    echo '  return 0;'
    echo '}'
  } >"$out/gen_regs.c"
  gcc -Isw -o "$out/gen_regs" "$out/gen_regs.c"
  "$out/gen_regs" >"$out/tv_regs.svh"

  # design sources
  local rtl
  if [ -f rtl/tv_top.f ]; then
    rtl="-f rtl/tv_top.f"
  else
    rtl="$(ls rtl/common/*.v rtl/ctrl/*.v rtl/fe/*.v rtl/eng/*.v rtl/top/*.v)"
  fi

  # C models, compiled as C and linked as one library
  local root cflags="-O2 -Wall -Idv/model/c -Isw"
  root=$(verilator --getenv VERILATOR_ROOT)
  local cfiles="dv/model/c/tvm_eng.c dv/model/c/tvm_dpi.c"
  if [ -f dv/model/c/tvm_fe.c ] && grep -q "tvm_fe_push *(" dv/model/c/tvm_fe.c; then
    cfiles="$cfiles dv/model/c/tvm_fe.c"
    cflags="$cflags -DTVM_DPI_FE"
  fi
  rm -rf "$out/c"
  mkdir -p "$out/c"
  for file in $cfiles; do
    gcc $cflags -I"$root/include/vltstd" -c "$file" -o "$out/c/$(basename "$file" .c).o"
  done
  ar rcs "$out/libtvm.a" "$out"/c/*.o

  verilator --binary --timing --assert --timescale 1ps/1ps -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    -Irtl/include -I"$out" $rtl dv/sva/*.sv dv/top/tb_axi_mem.sv dv/top/tb_top.sv \
    --top-module tb_top -Mdir "$obj" --build-jobs "$(nproc)" \
    -LDFLAGS "$PWD/$out/libtvm.a -lm" >"$out/build.log" 2>&1 || {
    tail -n 40 "$out/build.log"
    return 1
  }
  touch "$out/stamp"
}

# one build at a time; later tests reuse it
exec 9>"$out/.lock"
flock 9
if [ ! -x "$obj/Vtb_top" ] || [ -n "$(find rtl dv/top dv/sva dv/model/c dv/scripts/tv_pack.py sw -newer "$out/stamp" -type f 2>/dev/null | head -1)" ]; then
  build
fi
flock -u 9

# one log per test and argument set, since several runs of one test share the binary
suffix=$(printf '%s' "$*" | tr -c 'A-Za-z0-9_=' '_' | tr '=' '-')
log=$out/$test${suffix:+_$suffix}.log
seed=${TV_SEED:-1}
"$obj/Vtb_top" +test="$test" +images="$images" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +seed="$seed" "$@" | tee "$log"
grep -q "^PASS tb_top $test" "$log"
