# Verilator build shared by the test scripts

# verilator_build OBJ LOG ARGS: verilate ARGS into OBJ, then compile the C++
verilator_build() {
  local obj=$1 log=$2
  shift 2
  local args=("$@") top="" i
  for ((i = 0; i < ${#args[@]}; i++)); do
    [ "${args[$i]}" = --top-module ] && top=${args[$((i + 1))]}
  done
  mkdir -p "$obj"

  # Line, branch and cover-property counts, written by each run into TV_COVERAGE_DIR
  if [ "${TV_COVERAGE:-1}" = 1 ]; then
    echo "bind $top tv_coverage_flush u_coverage_flush ();" >"$obj/coverage_bind.sv"
    args+=(--coverage-line --coverage-user dv/coverage/tv_coverage.vlt
      dv/coverage/tv_coverage_flush.sv "$obj/coverage_bind.sv" dv/coverage/tv_coverage_flush.cpp)
  fi

  verilator "${args[@]}" -Mdir "$obj" >"$log" 2>&1 || return 1

  # Model code is compiled at -O1, because gcc at -Os or -O2 takes minutes
  # on some of the top level's files. The testbench's initial process, which
  # Verilator emits as one coroutine of over 100k lines, is compiled at -O0
  # and without the precompiled header, which gcc refuses across -O levels.
  local classes prefix file
  classes=$(ls "$obj"/*_classes.mk)
  prefix=$(basename "$classes" _classes.mk)
  {
    echo "OPT_FAST := -O1"
    for file in "$obj/$prefix"*.cpp; do
      case "$file" in *__Slow*.cpp) continue ;; esac
      if [ "$(stat -c %s "$file")" -gt 4000000 ] && grep -q "^VlCoroutine .*_eval_initial__" "$file"; then
        printf '%s.o: OPT_FAST := -O0\n%s.o: VK_PCH_I_FAST :=\n' \
          "$(basename "$file" .cpp)" "$(basename "$file" .cpp)"
      fi
    done
    echo '$(VK_OBJS) $(VK_PCH_H).fast.gch: tv_opt.mk'
  } >"$obj/tv_opt.mk.new"

  # Rewritten only on a change, since every object depends on it
  if cmp -s "$obj/tv_opt.mk.new" "$obj/tv_opt.mk"; then
    rm "$obj/tv_opt.mk.new"
  else
    mv "$obj/tv_opt.mk.new" "$obj/tv_opt.mk"
  fi

  # Every build compiles the same Verilator runtime, which ccache then serves
  if command -v ccache >/dev/null; then
    export OBJCACHE=ccache CCACHE_BASEDIR=$PWD
    export CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "${TV_BUILD:-build}")/ccache}
  fi

  # Under make the compile takes its jobs from make's own slots
  local jobs=()
  case " ${MAKEFLAGS:-} " in
    *jobserver*) ;;
    *) jobs=(-j "${TV_JOBS:-$(nproc)}") ;;
  esac
  make -C "$obj" -f "$prefix.mk" -f tv_opt.mk "${jobs[@]}" >>"$log" 2>&1
}
