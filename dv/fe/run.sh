#!/usr/bin/env bash
# Front-end test runner (fft | model-accuracy | testbench | case NAME | accuracy)
set -euo pipefail
cd "$(dirname "$0")/../.."
source dv/scripts/verilator_build.sh

build=${TV_BUILD:-build}/fe
python=${PYTHON:-python3}
mkdir -p "$build"

# Model as a shared library for the Python checks
model_library() {
  (
    flock 9
    if [ ! -f $build/libtvm_fe.so ] || [ -n "$(find dv/model/c/tvm_fe.c dv/model/c/tvm_fe.h -newer $build/libtvm_fe.so)" ]; then
      gcc -O2 -Wall -Wextra -Werror -shared -fPIC -Idv/model/c -Isw \
        dv/model/c/tvm_fe.c -lm -o $build/libtvm_fe.so.tmp
      mv $build/libtvm_fe.so.tmp $build/libtvm_fe.so
    fi
  ) 9>$build/model.lock
}

# Top-level testbench, built once. Every case test calls this, and the stamp
# of the sources lets all but the first skip Verilator.
testbench() {
  if [ ! -f rtl/tv_top.f ]; then
    echo "rtl/tv_top.f is missing, the top level cannot be built"
    exit 1
  fi
  local command=(--cc --exe --main --timing --assert -O2 -Wno-fatal --timescale 1ns/1ps
    -o tb_fe -Irtl/include -f rtl/tv_top.f
    dv/fe/fe_feat_monitor.sv dv/fe/tb_fe.sv
    dv/fe/fe_dpi.c dv/model/c/tvm_fe.c
    -CFLAGS "-I$PWD/dv/model/c -I$PWD/sw" -LDFLAGS -lm
    --top-module tb_fe)
  (
    flock 9
    local stamp
    stamp=$( (echo "${command[@]}" "coverage=${TV_COVERAGE:-1}"
      grep -v -e '^ *//' -e '^+' rtl/tv_top.f | xargs cat
      cat rtl/include/*.vh dv/fe/*.sv dv/fe/fe_dpi.c dv/model/c/tvm_fe.[ch] sw/tv_regs.h \
        dv/scripts/verilator_build.sh dv/coverage/tv_coverage*) | sha1sum)
    if [ -x $build/obj/tb_fe ] && [ "$(cat $build/obj/stamp 2>/dev/null)" = "$stamp" ]; then
      exit 0
    fi
    rm -f $build/obj/stamp
    verilator_build $build/obj $build/verilator.log "${command[@]}" || {
      tail -n 40 $build/verilator.log
      exit 1
    }
    echo "$stamp" >$build/obj/stamp
  ) 9>$build/tb.lock
}

run_case() {
  local cases=$1 name=$2 dumps=$3
  mkdir -p "$dumps"
  $build/obj/tb_fe +case="$cases/$name" +dump="$dumps/$name.feat"
}

case ${1:-} in
  fft)
    model_library
    $python dv/fe/fft_check.py --library $build/libtvm_fe.so
    ;;
  model-accuracy)
    model_library
    $python dv/scripts/fe_check.py --cases dv/tests/cases --model $build/libtvm_fe.so
    ;;
  testbench)
    testbench
    ;;
  case)
    testbench
    run_case dv/tests/cases "$2" $build/dumps
    ;;
  accuracy)
    model_library
    testbench
    $python dv/scripts/gen_cases.py --long --out $build/long
    status=0
    for cfg in $build/long/*.cfg; do
      name=$(basename "$cfg" .cfg)
      run_case $build/long "$name" $build/long_dumps >$build/long_$name.log 2>&1 ||
        { echo "FAIL $name (log: $build/long_$name.log)"; status=1; }
    done
    $python dv/scripts/fe_check.py --cases $build/long --dumps $build/long_dumps || status=1
    exit $status
    ;;
  *)
    echo "usage: $0 fft | model-accuracy | testbench | case NAME | accuracy"
    exit 2
    ;;
esac
