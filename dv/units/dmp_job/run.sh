#!/bin/sh
# usage: dv/units/dmp_job/run.sh +mode=basic +seed=1
set -e
build=build/dmp_job/tb
mkdir -p "$build"
flock "$build.lock" verilator --binary --timing --assert -j 2 -Wno-WIDTH \
  --x-assign unique --x-initial unique \
  --Mdir "$build" -o Vtf_dmp_job_tb +incdir+rtl/include \
  -f rtl/common.f rtl/dmp/tf_dmp_arb.v rtl/dmp/tf_dmp_job.v dv/checkers/tf_dmp_job_chk.sv \
  dv/units/dmp_job/tf_dmp_job_tb.sv \
  $TF_COVERAGE_FLAGS --top-module tf_dmp_job_tb >"$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }
exec "$build/Vtf_dmp_job_tb" +verilator+rand+reset+2 "$@" \
  ${TF_COVERAGE_DIR:+"+verilator+coverage+file+$TF_COVERAGE_DIR/$$.dat"}
