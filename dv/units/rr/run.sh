#!/bin/sh
# Builds the tf_rr testbench once into build/rr, writes the vectors of a case
# list and runs them: dv/units/rr/run.sh dv/tests/cases/rr_ci.txt 1
set -e
cases=$1
seed=${2:-1}
shift 2
build=build/rr/tb
out=build/rr/$(basename "$cases" .txt)_$seed
mkdir -p "$build"
# Mutant rows set TF_TB_OPT_FAST=-O0, because their tests are short.
flock "$build.lock" verilator --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal \
  -Wno-lint -Wno-style -O1 --x-assign unique --x-initial unique \
  ${TF_TB_OPT_FAST:+-MAKEFLAGS "OPT_FAST=$TF_TB_OPT_FAST OPT_SLOW=-O0"} \
  --Mdir "$build" -o Vtf_rr_tb +incdir+rtl/include \
  -f rtl/common.f -f rtl/rr.f dv/checkers/tf_fifo_chk.sv dv/checkers/tf_ram_1r1w_chk.sv \
  dv/checkers/tf_rr_chk.sv dv/units/rr/tf_rr_tb.sv \
  $TF_COVERAGE_FLAGS --top-module tf_rr_tb >"$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }
python3 dv/units/rr/gen_rr_vectors.py "$cases" --seed "$seed" --out "$out" >"$out.log" ||
  { cat "$out.log"; echo "FAIL vectors of $cases"; exit 1; }
exec "$build/Vtf_rr_tb" +vectors="$out" +seed="$seed" +verilator+rand+reset+2 \
  +verilator+seed+"$seed" "$@" \
  ${TF_COVERAGE_DIR:+"+verilator+coverage+file+$TF_COVERAGE_DIR/$$.dat"}
