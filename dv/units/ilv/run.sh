#!/bin/sh
# Builds the tf_ilv testbench once into build/tests/tf_ilv and runs it with
# the plusargs given, for example: dv/units/ilv/run.sh +seed=1 +cases=check
set -e
build=build/tests/tf_ilv
mkdir -p "$build"
# The C++ compiles at -O0. At the default -Os the build took about 300 CPU
# seconds, several times what the runs of every tf_ilv test gain from it.
flock "$build.lock" verilator --binary --timing --assert --x-assign unique --x-initial unique -j 2 \
  --output-groups 0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" \
  $TF_COVERAGE_FLAGS --Mdir "$build" -o Vtf_ilv_tb +incdir+rtl/include -f rtl/common.f \
  rtl/eng/tf_ilv_net.v rtl/eng/tf_ilv_qpp.v rtl/eng/tf_ilv_table.v rtl/eng/tf_ilv_load.v \
  rtl/eng/tf_ilv.v dv/checkers/tf_ilv_chk.sv dv/units/ilv/tf_ilv_tb.sv \
  --top-module tf_ilv_tb >"$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }

# Registers start random, drawn from the test's own seed
seed=1
for arg in "$@"; do
  case "$arg" in
    +seed=*) seed=${arg#+seed=} ;;
  esac
done
exec "$build/Vtf_ilv_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" "$@" \
  ${TF_COVERAGE_DIR:+"+verilator+coverage+file+$TF_COVERAGE_DIR/$$.dat"}
