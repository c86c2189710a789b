#!/usr/bin/env bash
# Run one test on the top-level testbench, built once: run.sh TEST [plusargs]
set -euo pipefail
cd "$(dirname "$0")/../.."
out=${TV_BUILD:-build}/top
images=$out/images
obj=$out/obj
mkdir -p "$out" "$images"
test=$1
shift

bash dv/top/build.sh

# one log per test and argument set, since several runs of one test share the binary
suffix=$(printf '%s' "$*" | tr -c 'A-Za-z0-9_=' '_' | tr '=' '-')
log=$out/$test${suffix:+_$suffix}.log
seed=${TV_SEED:-1}
"$obj/Vtb_top" +test="$test" +images="$images" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +seed="$seed" "$@" | tee "$log"
grep -q "^PASS tb_top $test" "$log"
