#!/usr/bin/env python3
"""Build tb_map_acs once and run it over both codes and all corrections."""

import argparse
import os
import random
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
BUILD = os.path.join(ROOT, "build", "map_acs")
GENERATOR = os.path.join(ROOT, "dv", "units", "map", "gen_acs_vectors.py")

# Registers start random, seeded per run
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "--build-jobs", "2",
             "--x-assign", "unique", "--x-initial", "unique",
             "+incdir+" + os.path.join(ROOT, "rtl", "include")]
VERILATOR += os.environ.get("TF_COVERAGE_FLAGS", "").split()

SOURCES = [os.path.join(ROOT, "dv", "units", "map", "tb_map_acs.sv"),
           os.path.join(ROOT, "rtl", "eng", "tf_map_acs.v")]


def coverage_file(name):
    folder = os.environ.get("TF_COVERAGE_DIR")
    return ["+verilator+coverage+file+%s.dat" % os.path.join(folder, name)] if folder else []


def passed(output):
    lines = output.splitlines()
    return (any(line.startswith("PASS tb_map_acs") for line in lines) and
            not any(line.startswith(("FAIL", "%Error", "%Fatal")) or "%Error" in line
                    for line in lines))


def run_case(binary, case, pairs):
    seed, code, correction, stall = case
    name = "%s_c%d_s%d" % (code, correction, seed)
    vectors = os.path.join(BUILD, "vectors", name)
    result = subprocess.run([sys.executable, GENERATOR, "--seed", str(seed), "--code", code,
                             "--correction", str(correction), "--pairs", str(pairs),
                             "--out", vectors], cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        return name, False, "generator: " + (result.stdout + result.stderr)[-600:]
    command = [binary, "+vectors=" + vectors, "+pairs=%d" % pairs,
               "+code=%d" % (code == "ccsds"), "+correction=%d" % correction,
               "+stall=%d" % stall, "+seed=%d" % seed,
               "+verilator+rand+reset+2", "+verilator+seed+%d" % seed] + coverage_file(name)
    try:
        run = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=300)
    except subprocess.TimeoutExpired:
        return name, False, "simulation timed out"
    output = run.stdout + run.stderr
    return name, run.returncode == 0 and passed(output), result.stdout + output


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--pairs", type=int, default=3000)
    parser.add_argument("--runs", type=int, default=1, help="seeds per code and correction")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    directory = os.path.join(BUILD, "tb")
    os.makedirs(directory, exist_ok=True)
    build = subprocess.run(VERILATOR + ["--Mdir", directory, "-o", "Vtb_map_acs",
                                        "--top-module", "tb_map_acs"] + SOURCES,
                           cwd=ROOT, capture_output=True, text=True)
    binary = os.path.join(directory, "Vtb_map_acs")
    if build.returncode != 0 or not os.path.exists(binary):
        sys.stdout.write(build.stdout[-3000:] + build.stderr[-3000:])
        print("FAIL map acs: build failed")
        return 1

    rng = random.Random(args.seed)
    cases = [(args.seed * 1000 + len(code) * 10 + correction * 100 + run, code, correction,
              rng.choice([10, 25, 50]))
             for code in ("lte", "ccsds") for correction in (0, 1, 2)
             for run in range(args.runs)]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda case: run_case(binary, case, args.pairs), cases))
    failures = 0
    for name, ok, output in results:
        lines = [line for line in output.splitlines()
                 if line.startswith(("PASS", "FAIL", "forward", "backward", "mismatch",
                                     "corner", "%Error"))]
        if ok:
            print("ok   %s: %s" % (name, lines[-1] if lines else ""))
        else:
            failures += 1
            print("bad  %s" % name)
            for line in (lines or output.splitlines())[:20]:
                print("     " + line)
    if failures:
        print("FAIL map acs: %d of %d runs failed" % (failures, len(cases)))
        return 1
    print("PASS map acs: %d runs of %d pairs each way" % (len(cases), args.pairs))
    return 0


if __name__ == "__main__":
    sys.exit(main())
