#!/usr/bin/env bash
# Usage: dv/tb/run.sh TEST [SEED] [PLUSARG...]
set -euo pipefail
cd "$(dirname "$0")/../.."

test_name=${1:?test name}
seed=${2:-1}
shift
[ $# -gt 0 ] && shift

build=build/tb
binary=$build/obj/Vtf_tb_top
sources=(dv/tb/tf_tb_pkg.sv dv/checkers/tf_axi_chk.sv dv/tb/tf_axil_master.sv
  dv/tb/tf_axi_mem.sv dv/tb/tf_axi_window_mon.sv dv/tb/tf_tb_host.sv dv/tb/tf_tb_tests.sv
  dv/tb/tf_tb_top.sv)
mkdir -p "$build"

# One build shared by every test. The lock is held exclusively while building and
# shared while a test runs, so a rebuild never removes a binary in use.
exec 9>"$build/build.lock"
flock 9
stamp=$(find rtl dv/tb dv/checkers/tf_axi_chk.sv -type f \
  \( -name '*.v' -o -name '*.vh' -o -name '*.sv' -o -name '*.f' \) | sort | xargs sha1sum | sha1sum)
if [ ! -x "$binary" ] || [ "$(cat "$build/obj/stamp" 2>/dev/null)" != "$stamp" ]; then
  rm -rf "$build/obj"
  if ! verilator --binary --timing --assert --timescale 1ns/1ps -j 2 \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
    --Mdir "$build/obj" -o Vtf_tb_top +incdir+rtl/include -f rtl/tf_top.f \
    "${sources[@]}" --top-module tf_tb_top >"$build/build.log" 2>&1; then
    tail -40 "$build/build.log"
    echo "FAIL $test_name: testbench build failed, see $build/build.log"
    exit 1
  fi
  echo "$stamp" >"$build/obj/stamp"
fi
flock -s 9

exec "$binary" +test="$test_name" +seed="$seed" +verilator+seed+"$seed" \
  +verilator+error+limit+1000 "$@"
