#!/bin/sh
# usage: dv/units/enc/run.sh SUITE SEED [PLUSARG...]
set -e
suite=$1
seed=${2:-1}
shift 2
build=build/enc/tb
vectors=build/enc/${suite}_$seed.txt
mkdir -p "$build"

# the unit's own checker and the checkers of every wrapper it instantiates
modules=" $(cat rtl/common.f rtl/enc.f | xargs sed -n 's/^ *module \([a-z0-9_]*\).*/\1/p' | tr '\n' ' ')"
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
flock "$build.lock" verilator --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal \
  -Wno-lint -Wno-style --x-assign unique --x-initial unique \
  --Mdir "$build" -o Vtf_enc_tb +incdir+rtl/include \
  -f rtl/common.f -f rtl/enc.f $checkers \
  dv/units/enc/tf_enc_tb.sv $TF_COVERAGE_FLAGS --top-module tf_enc_tb >"$build/build.log" 2>&1 ||
  { cat "$build/build.log"; echo "FAIL enc build"; exit 1; }
python3 dv/units/enc/gen_enc_vectors.py "$suite" --seed "$seed" --out "$vectors" ||
  { echo "FAIL enc vectors"; exit 1; }
exec "$build/Vtf_enc_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" +vectors="$vectors" \
  +seed="$seed" "$@" \
  ${TF_COVERAGE_DIR:+"+verilator+coverage+file+$TF_COVERAGE_DIR/$$.dat"}
