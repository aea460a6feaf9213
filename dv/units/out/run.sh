#!/bin/sh
# Builds the tf_out testbench once into build/sch/out and runs it with the
# plusargs given, for example: dv/units/out/run.sh +seed=1
set -e
build=build/sch/out_tb
mkdir -p "$build"
flock "$build.lock" verilator --binary --timing --assert -j 2 -Wno-WIDTH \
  --x-assign unique --x-initial unique \
  --Mdir "$build" -o Vtf_out_tb +incdir+rtl/include \
  rtl/common/tf_fifo.v rtl/common/tf_ram_1r1w.v rtl/out/tf_out_read.v rtl/out/tf_out_write.v \
  rtl/out/tf_out.v dv/checkers/tf_fifo_chk.sv dv/checkers/tf_ram_1r1w_chk.sv \
  dv/checkers/tf_out_chk.sv dv/units/out/tf_out_tb.sv \
  $TF_COVERAGE_FLAGS --top-module tf_out_tb >"$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }

# Registers start random, drawn from the test's own seed
seed=1
for arg in "$@"; do
  case "$arg" in
    +seed=*) seed=${arg#+seed=} ;;
  esac
done
exec "$build/Vtf_out_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" "$@" \
  ${TF_COVERAGE_DIR:+"+verilator+coverage+file+$TF_COVERAGE_DIR/$$.dat"}
