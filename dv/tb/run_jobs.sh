#!/usr/bin/env bash
# Usage: dv/tb/run_jobs.sh TEST SEED PROFILE [GENERATOR OPTION...] [-- PLUSARG...]
set -euo pipefail
cd "$(dirname "$0")/../.."

test_name=${1:?test name}
seed=${2:?seed}
profile=${3:?job profile}
shift 3

options=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do
  options+=("$1")
  shift
done
[ $# -gt 0 ] && shift

# Entries of one test that differ in their options get files of their own
jobs=build/tb/jobs/${test_name}_s${seed}_$(echo "$profile ${options[*]}" | sha1sum | cut -c1-8).txt
if ! python3 dv/tb/gen_jobs.py "$profile" --seed "$seed" "${options[@]}" --out "$jobs"; then
  echo "FAIL $test_name: job generation failed"
  exit 1
fi
exec dv/tb/run.sh "$test_name" "$seed" +jobs="$jobs" "$@"
