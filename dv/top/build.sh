#!/usr/bin/env bash
# Build the top-level testbench into $TV_BUILD/top unless it is up to date
set -euo pipefail
cd "$(dirname "$0")/../.."
source dv/scripts/verilator_build.sh
out=${TV_BUILD:-build}/top
images=$out/images
obj=$out/obj
mkdir -p "$out" "$images"

build() {
  # The stamp takes the time of the build start, so that a source edited
  # while the build runs triggers the next one
  echo "$config" >"$out/stamp.next"

  # model images, each with what the packer printed beside it
  local pack="python3 dv/scripts/tv_pack.py build"
  while read -r name kind seed sparsity extra; do
    case "$name" in "" | "#"*) continue ;; esac
    if [ ! -s "$images/$name.bin" ] || [ dv/scripts/tv_pack.py -nt "$images/$name.bin" ] ||
      [ dv/top/images.lst -nt "$images/$name.bin" ]; then
      $pack "$kind" --seed "$seed" --sparsity "$sparsity" $extra -o "$images/$name.bin" \
        >"$images/$name.log"
    fi
  done <dv/top/images.lst

  # images whose dead channels are chosen by hand
  if [ ! -e "$images/zero.stamp" ] || [ dv/scripts/tv_pack.py -nt "$images/zero.stamp" ] ||
    [ dv/top/zero_images.py -nt "$images/zero.stamp" ]; then
    python3 dv/top/zero_images.py "$images"
    touch "$images/zero.stamp"
  fi

  # register header as SystemVerilog localparams
  gcc -dM -E -Isw sw/tv_regs.h |
    awk '$1 == "#define" && $2 ~ /^TV_/ && $2 !~ /\(/ && NF >= 3 { print $2 }' >"$out/reg_names.txt"
  {
    echo '#include <stdio.h>'
    echo '#include "tv_regs.h"'
    echo 'int main(void) {'
    echo '  puts("// Generated from sw/tv_regs.h by dv/top/build.sh");'
    while read -r name; do
      echo "  printf(\"localparam int unsigned $name = 32'h%08x;\\n\", (unsigned)($name));"
    done <"$out/reg_names.txt"
    echo '  return 0;'
    echo '}'
  } >"$out/gen_regs.c"
  gcc -Isw -o "$out/gen_regs" "$out/gen_regs.c"
  "$out/gen_regs" >"$out/tv_regs.svh"

  # Design sources, with the strict RAM models in place of the behavioural
  # arrays, so that every read is checked against the wrapper contract
  sed -e 's|^rtl/common/tv_ram_sp_array\.v$|dv/unit/common/strict/tv_ram_sp_array.v|' \
    -e 's|^rtl/common/tv_ram_1r1w_array\.v$|dv/unit/common/strict/tv_ram_1r1w_array.v|' \
    rtl/tv_top.f >"$out/tv_top.f"
  grep -q "^dv/unit/common/strict/tv_ram_sp_array.v$" "$out/tv_top.f" &&
    grep -q "^dv/unit/common/strict/tv_ram_1r1w_array.v$" "$out/tv_top.f" || {
    echo "rtl/tv_top.f no longer lists the RAM arrays to replace"
    return 1
  }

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

  # The Verilated makefile does not know the library, so a change to the C models alone would
  # leave the old executable in place. Removing it forces the link.
  rm -f "$obj/Vtb_top"

  verilator_build "$obj" "$out/build.log" --cc --exe --main --timing --assert \
    --timescale 1ps/1ps -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    -Irtl/include -I"$out" -f "$out/tv_top.f" dv/sva/*.sv dv/top/tb_axi_mem.sv dv/top/tb_top.sv \
    --top-module tb_top -LDFLAGS "$(realpath "$out")/libtvm.a -lm" || {
    tail -n 40 "$out/build.log"
    return 1
  }
  mv "$out/stamp.next" "$out/stamp"
}

# One build at a time. The stamp holds the build options, so a change of
# TV_COVERAGE rebuilds too.
config="coverage=${TV_COVERAGE:-1}"
exec 9>"$out/.lock"
flock 9
if [ ! -x "$obj/Vtb_top" ] || [ "$(cat "$out/stamp" 2>/dev/null)" != "$config" ] ||
  [ -n "$(find rtl dv/top dv/sva dv/model/c dv/unit/common/strict dv/coverage/tv_coverage* \
    dv/scripts/tv_pack.py dv/scripts/verilator_build.sh sw -newer "$out/stamp" -type f 2>/dev/null |
    head -1)" ]; then
  build
fi
