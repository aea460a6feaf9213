#!/bin/sh
# usage: dv/units/end_merge/run.sh +seed=1
set -e
build=build/end_merge/tb
mkdir -p "$build"
flock "$build.lock" verilator --binary --timing --assert -j 2 -Wno-WIDTH \
  --x-assign unique --x-initial unique \
  --Mdir "$build" -o Vtf_end_merge_tb +incdir+rtl/include \
  rtl/top/tf_end_merge.v dv/checkers/tf_end_merge_chk.sv dv/units/end_merge/tf_end_merge_tb.sv \
  $TF_COVERAGE_FLAGS --top-module tf_end_merge_tb >"$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }
exec "$build/Vtf_end_merge_tb" +verilator+rand+reset+2 "$@" \
  ${TF_COVERAGE_DIR:+"+verilator+coverage+file+$TF_COVERAGE_DIR/$$.dat"}
