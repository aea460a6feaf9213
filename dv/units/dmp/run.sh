#!/bin/sh
# usage: dv/units/dmp/run.sh directed|random|rate SEED [PLUSARG...]
set -e
kind=$1
seed=${2:-1}
shift 2
build=build/dmp/tb
vectors=build/dmp/${kind}_$seed.txt
mkdir -p "$build"

# the unit's own checker and the checkers of every wrapper it instantiates
modules=" $(cat rtl/common.f rtl/dmp.f | xargs sed -n 's/^ *module \([a-z0-9_]*\).*/\1/p' | tr '\n' ' ')"
checkers=""
for checker in dv/checkers/tf_*_chk.sv; do
  targets=$(sed -n 's/^bind \([a-z0-9_]*\).*/\1/p' "$checker")
  [ -n "$targets" ] || continue
  missing=0
  for target in $targets; do
    case "$modules" in *" $target "*) ;; *) missing=1 ;; esac
  done
  [ $missing -eq 0 ] && checkers="$checkers $checker"
done
# Mutant rows set TF_TB_OPT_FAST=-O0, because their tests are short.
flock "$build.lock" verilator --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal \
  ${TF_TB_OPT_FAST:+-MAKEFLAGS "OPT_FAST=$TF_TB_OPT_FAST OPT_SLOW=-O0"} \
  -Wno-lint -Wno-style --x-assign unique --x-initial unique \
  --Mdir "$build" -o Vtf_dmp_tb +incdir+rtl/include \
  -f rtl/common.f -f rtl/dmp.f $checkers dv/units/dmp/tf_dmp_tb.sv \
  $TF_COVERAGE_FLAGS --top-module tf_dmp_tb >"$build/build.log" 2>&1 || { cat "$build/build.log"; echo "FAIL dmp build"; exit 1; }
python3 dv/units/dmp/gen_dmp_vectors.py "$kind" --seed "$seed" --out "$vectors" ||
  { echo "FAIL dmp vectors"; exit 1; }
exec "$build/Vtf_dmp_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" +vectors="$vectors" \
  +seed="$seed" "$@" \
  ${TF_COVERAGE_DIR:+"+verilator+coverage+file+$TF_COVERAGE_DIR/$$.dat"}
