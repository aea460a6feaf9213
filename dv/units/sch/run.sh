#!/bin/sh
# usage: dv/units/sch/run.sh +mode=fair +seed=1
set -e
build=build/sch/tb
mkdir -p "$build"
flock "$build.lock" verilator --binary --timing --assert -j 2 -Wno-WIDTH \
  --x-assign unique --x-initial unique \
  --Mdir "$build" -o Vtf_sch_tb +incdir+rtl/include \
  -f rtl/common.f -f rtl/sch.f dv/checkers/tf_sch_chk.sv dv/units/sch/tf_sch_tb.sv \
  $TF_COVERAGE_FLAGS --top-module tf_sch_tb >"$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }

# Registers start random, drawn from the test's own seed
seed=1
for arg in "$@"; do
  case "$arg" in
    +seed=*) seed=${arg#+seed=} ;;
  esac
done
exec "$build/Vtf_sch_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" "$@" \
  ${TF_COVERAGE_DIR:+"+verilator+coverage+file+$TF_COVERAGE_DIR/$$.dat"}
