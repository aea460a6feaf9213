#!/bin/sh
# Builds the tf_qm_cpl testbench once into build/qm/cpl_tb and runs it with
# the plusargs given, for example: dv/units/qm/run_cpl.sh +seed=1
set -e
build=build/qm/cpl_tb
mkdir -p "$build"
flock "$build.lock" verilator --binary --timing --assert --timescale 1ns/1ps -j 2 -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --output-groups 0 \
  -MAKEFLAGS "OPT_FAST=${TF_TB_OPT_FAST:--Os} OPT_SLOW=-O0" \
  --Mdir "$build" -o Vtf_qm_cpl_tb +incdir+rtl/include rtl/common/tf_fifo.v rtl/common/tf_ram_1r1w.v \
  rtl/qm/tf_qm_cpl.v dv/tb/tf_tb_pkg.sv dv/checkers/tf_qm_cpl_chk.sv dv/checkers/tf_fifo_chk.sv \
  dv/checkers/tf_ram_1r1w_chk.sv dv/units/qm/tf_qm_cpl_tb.sv \
  $TF_COVERAGE_FLAGS --top-module tf_qm_cpl_tb >"$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }

# Registers start random, drawn from the test's own seed
seed=1
for arg in "$@"; do
  case "$arg" in
    +seed=*) seed=${arg#+seed=} ;;
  esac
done
exec "$build/Vtf_qm_cpl_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" "$@" \
  ${TF_COVERAGE_DIR:+"+verilator+coverage+file+$TF_COVERAGE_DIR/$$.dat"}
