#!/bin/sh
# Builds the tf_qm register testbench once into build/qm/regs_tb and runs it
# with the plusargs given, for example: dv/units/qm/run.sh +seed=1
set -e
build=build/qm/regs_tb
mkdir -p "$build"
# Mutant rows set TF_TB_OPT_FAST=-O0, because their tests are short.
flock "$build.lock" verilator --binary --timing --assert --timescale 1ns/1ps -j 2 -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --output-groups 0 \
  -MAKEFLAGS "OPT_FAST=${TF_TB_OPT_FAST:--Os} OPT_SLOW=-O0" \
  --Mdir "$build" -o Vtf_qm_regs_tb +incdir+rtl/include -f rtl/common.f -f rtl/qm.f \
  dv/tb/tf_tb_pkg.sv dv/tb/tf_axil_master.sv dv/checkers/tf_qm_cpl_chk.sv \
  dv/checkers/tf_qm_head_chk.sv dv/checkers/tf_fifo_chk.sv dv/checkers/tf_ram_1rw_chk.sv \
  dv/checkers/tf_ram_1r1w_chk.sv dv/units/qm/tf_qm_regs_tb.sv \
  $TF_COVERAGE_FLAGS --top-module tf_qm_regs_tb >"$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }

# Registers start random, drawn from the test's own seed
seed=1
for arg in "$@"; do
  case "$arg" in
    +seed=*) seed=${arg#+seed=} ;;
  esac
done
exec "$build/Vtf_qm_regs_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" "$@" \
  ${TF_COVERAGE_DIR:+"+verilator+coverage+file+$TF_COVERAGE_DIR/$$.dat"}
