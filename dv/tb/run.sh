#!/usr/bin/env bash
# Usage: dv/tb/run.sh TEST [SEED] [PLUSARG...], or dv/tb/run.sh --build
set -euo pipefail
cd "$(dirname "$0")/../.."

test_name=${1:?test name}
seed=${2:-1}
shift
[ $# -gt 0 ] && shift

build=build/tb
binary=$build/obj/Vtf_tb_top
sources=(dv/tb/tf_tb_pkg.sv dv/checkers/tf_axi_chk.sv dv/tb/tf_axil_master.sv
  dv/tb/tf_axi_mem.sv dv/tb/tf_axi_window_mon.sv dv/tb/tf_tb_host.sv dv/tb/tf_tb_decode.sv
  dv/tb/tf_tb_codec.sv dv/tb/tf_tb_corner.sv dv/tb/tf_tb_tests.sv dv/tb/tf_tb_sch_mon.sv
  dv/tb/tf_tb_out_mon.sv dv/tb/tf_tb_load_mon.sv
  dv/tb/tf_tb_top.sv)
mkdir -p "$build"

# Source files of rtl/tf_top.f, following nested -f lists
rtl_files() {
  local line
  while read -r line; do
    case "$line" in
      -f\ *) rtl_files "${line#-f }" ;;
      *.v) echo "$line" ;;
    esac
  done <"$1"
}

# Bound checkers go in when every module they bind to is part of the top
modules=" $(rtl_files rtl/tf_top.f | xargs sed -n 's/^ *module \([a-z0-9_]*\).*/\1/p' | tr '\n' ' ')"
checkers=()
for checker in dv/checkers/tf_*_chk.sv; do
  targets=$(sed -n 's/^bind \([a-z0-9_]*\).*/\1/p' "$checker")
  [ -n "$targets" ] || continue
  missing=0
  for target in $targets; do
    [[ $modules == *" $target "* ]] || missing=1
  done
  [ $missing -eq 0 ] && checkers+=("$checker")
done

# One build shared by every test. Starting tests take the build lock in turn
# to compare the stamp, and a running test holds the run lock shared, so a
# rebuild waits for the run lock alone and never removes a binary in use,
# while tests that need no build start side by side. The build takes
# TF_TB_BUILD_JOBS threads (2 unless set).
build_jobs=${TF_TB_BUILD_JOBS:-2}
# Mutant rows build with TF_TB_OPT_FAST=-O0, because their tests are short.
# --output-groups 0 keeps the generated files apart, so that ccache can reuse
# every file that a mutant leaves unchanged.
opt_fast=${TF_TB_OPT_FAST:--O1}
exec 8>"$build/build.lock"
flock 8
exec 9>"$build/run.lock"
stamp=$( (find rtl -type f \( -name '*.v' -o -name '*.vh' -o -name '*.f' \); \
  printf '%s\n' dv/tb/run.sh "${sources[@]}" "${checkers[@]}") | sort | xargs sha1sum | sha1sum)
coverage_flags=${TF_COVERAGE_FLAGS:-}
stamp="$stamp $coverage_flags $opt_fast"
if [ ! -x "$binary" ] || [ "$(cat "$build/obj/stamp" 2>/dev/null)" != "$stamp" ]; then
  flock 9
  rm -rf "$build/obj"
  if ! verilator --binary --timing --assert --timescale 1ns/1ps -j "$build_jobs" \
    --x-assign unique --x-initial unique --output-groups 0 \
    -MAKEFLAGS "OPT_FAST=$opt_fast OPT_SLOW=-O0" -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
    --Mdir "$build/obj" -o Vtf_tb_top +incdir+rtl/include $coverage_flags -f rtl/tf_top.f \
    "${sources[@]}" "${checkers[@]}" --top-module tf_tb_top >"$build/build.log" 2>&1; then
    tail -40 "$build/build.log"
    echo "FAIL $test_name: testbench build failed, see $build/build.log"
    exit 1
  fi
  echo "$stamp" >"$build/obj/stamp"
fi
if [ "$test_name" = --build ]; then
  echo "PASS top-level testbench build"
  exit 0
fi
flock -s 9
flock -u 8
exec 8>&-

# Registers start random, so a missing reset shows up instead of hiding
# behind zero.
exec "$binary" +test="$test_name" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +verilator+error+limit+1000 "$@" \
  ${TF_COVERAGE_DIR:+"+verilator+coverage+file+$TF_COVERAGE_DIR/$$.dat"}
