#!/bin/sh
# Builds the tf_dma testbench once into build/dma and runs it with the
# plusargs given, for example: dv/units/dma/run.sh +mode=random +seed=1
set -e
build=build/dma/tb
mkdir -p "$build"
flock "$build.lock" verilator --binary --timing --assert -j 2 -Wno-WIDTH \
  --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" \
  --Mdir "$build" -o Vtf_dma_tb +incdir+rtl/include \
  -f rtl/common.f -f rtl/dma.f \
  dv/checkers/tf_dma_chk.sv \
  dv/units/dma/tf_dma_tb_pkg.sv dv/units/dma/tf_dma_tb_mem.sv dv/units/dma/tf_dma_tb.sv \
  $TF_COVERAGE_FLAGS --top-module tf_dma_tb >"$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }

# Registers start random, drawn from the test's own seed
seed=1
for arg in "$@"; do
  case "$arg" in
    +seed=*) seed=${arg#+seed=} ;;
  esac
done
exec "$build/Vtf_dma_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" "$@" \
  ${TF_COVERAGE_DIR:+"+verilator+coverage+file+$TF_COVERAGE_DIR/$$.dat"}
