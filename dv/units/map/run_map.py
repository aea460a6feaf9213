#!/usr/bin/env python3
"""Build and run the MAP-unit testbenches, the tf_map ones against model vectors."""

import argparse
import fcntl
import os
import random
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
BUILD = os.path.join(ROOT, "build", "map")
GENERATOR = os.path.join(ROOT, "dv", "model", "gen_map_vectors.py")

# Registers start random, seeded per run from the case seed
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "--build-jobs", "2",
             "--x-assign", "unique", "--x-initial", "unique",
             "+incdir+" + os.path.join(ROOT, "rtl", "include")]
VERILATOR += os.environ.get("TF_COVERAGE_FLAGS", "").split()
# Mutant rows set TF_TB_OPT_FAST=-O0 for tb_map, whose build costs more than
# its short runs gain from -Os. tb_maxstar keeps -Os for its 7 million checks.
MAP_OPT = (["-MAKEFLAGS", "OPT_FAST=%s OPT_SLOW=-O0" % os.environ["TF_TB_OPT_FAST"]]
           if os.environ.get("TF_TB_OPT_FAST") else [])


def random_state(seed):
    return ["+verilator+rand+reset+2", "+verilator+seed+%d" % seed]


def coverage_file(name):
    folder = os.environ.get("TF_COVERAGE_DIR")
    return ["+verilator+coverage+file+%s.dat" % os.path.join(folder, name)] if folder else []


def rtl_files():
    files = []
    for name in ("common.f", "map.f"):
        with open(os.path.join(ROOT, "rtl", name)) as listing:
            files += [os.path.join(ROOT, line.strip()) for line in listing
                      if line.strip() and not line.startswith("#")]
    return files


def build(name, top, sources, options=()):
    """One build per testbench, shared by the sets. The lock keeps two sets
    that start together from building into one folder at once."""
    directory = os.path.join(BUILD, name)
    os.makedirs(directory, exist_ok=True)
    command = (VERILATOR + list(options) +
               ["--Mdir", directory, "-o", "V" + top, "--top-module", top] + sources)
    with open(directory + ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    binary = os.path.join(directory, "V" + top)
    if result.returncode != 0 or not os.path.exists(binary):
        sys.stdout.write(result.stdout[-3000:] + result.stderr[-3000:])
        return None
    return binary


def simulation_passed(output, word):
    lines = output.splitlines()
    passed = any(line.startswith("PASS " + word) for line in lines)
    failed = any(line.startswith(("FAIL", "%Error", "%Fatal")) or "%Error" in line
                 for line in lines)
    return passed and not failed


# Cases: (code, correction, K, snr_db, scale, stall percent, interpose)
CI_CASES = [
    ("lte", 2, 40, 0.5, 11, 20, True),
    ("ccsds", 1, 48, 1.0, 16, 30, False),
    ("lte", 0, 1024, 1.5, 12, 10, True),
    ("ccsds", 2, 8920, 12.0, 31, 20, True),
    ("lte", 1, 6144, 0.0, 11, 0, False),
    ("ccsds", 2, 8960, 2.0, 11, 15, False),
    ("ccsds", 0, 2512, 3.0, 13, 25, True),
]


# Odd sub-blocks (K = 40), odd segments with a last window of one step
# (K = 1,032, 1,048), short sub-blocks whose last window has one or three
# steps (K = 520, 536) and the odd windows of K = 8,920, both codes
ODD_CASES = [
    ("lte", 0, 40, 1.0, 16, 25, True),
    ("ccsds", 2, 40, 0.0, 11, 10, False),
    ("lte", 1, 520, 1.5, 12, 20, True),
    ("ccsds", 0, 536, 0.5, 16, 0, False),
    ("lte", 2, 1032, 0.8, 11, 15, False),
    ("ccsds", 1, 1032, 1.2, 13, 30, True),
    ("lte", 2, 1048, 10.0, 31, 10, True),
    ("ccsds", 2, 1048, 0.7, 11, 20, False),
    ("lte", 2, 8920, 1.0, 11, 10, False),
    ("ccsds", 1, 8920, 0.6, 12, 5, True),
]


# Rail inputs with the largest candidate spreads found, 16-state code first
STRESS_CASES = [
    ("ccsds", 2, 8920, 30.0, 16, 20, False),
    ("ccsds", 0, 536, 30.0, 16, 10, True),
    ("ccsds", 1, 520, 12.0, 11, 0, False),
    ("ccsds", 2, 1048, 30.0, 31, 30, False),
    ("ccsds", 2, 40, 30.0, 16, 15, True),
    ("lte", 2, 6144, 30.0, 16, 10, False),
    ("lte", 0, 1032, 30.0, 16, 25, True),
]


# Inputs steered so that both tree levels see x1 and x2 exactly, best fit, both codes
CORNER_CASES = [
    ("lte", 2, 1024, 1.0, 11, 10, False),
    ("ccsds", 2, 2000, 2.0, 16, 0, True),
    ("lte", 2, 1032, 1.5, 16, 20, False),
    ("ccsds", 2, 40, 1.0, 12, 10, False),
]


def sweep_cases(seed):
    rng = random.Random(seed)
    cases = []
    for code in ("lte", "ccsds"):
        sizes = [40, 48, 1024, 6144, 8960] + ([8920] if code == "ccsds" else [])
        sizes += [8 * rng.randint(5, 1120) for _ in range(2)]
        for correction in (0, 1, 2):
            for index, size in enumerate(sizes):
                # low and high SNR in turn, the high ones saturate most inputs
                if (index + correction) % 2:
                    snr = rng.uniform(8.0, 15.0)
                else:
                    snr = rng.uniform(-1.0, 1.5)
                cases.append((code, correction, size, round(snr, 2),
                              rng.choice([8, 11, 12, 16, 24, 31]), rng.choice([0, 10, 30]),
                              rng.random() < 0.5))
    return cases


SETS = {"ci": CI_CASES, "odd": ODD_CASES, "stress": STRESS_CASES, "corner": CORNER_CASES}


def read_stats(vectors):
    stats = {}
    with open(os.path.join(vectors, "stats.txt")) as src:
        for line in src:
            words = line.split()
            stats[tuple(words[:-1])] = int(words[-1])
    return stats


def run_case(binary, set_name, index, case, passes, seed):
    code, correction, size, snr, scale, stall, interpose = case
    name = "%s_%s_c%d_k%d_snr%s" % (set_name, code, correction, size, snr)
    vectors = os.path.join(BUILD, "vectors", name)
    generate = [sys.executable, GENERATOR, "--seed", str(seed + index), "--k", str(size),
                "--code", code, "--correction", str(correction), "--scale", str(scale),
                "--passes", str(passes), "--snr-db", str(snr), "--out", vectors]
    if set_name in ("corner", "stress"):
        generate.append("--" + set_name)
    result = subprocess.run(generate, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        return name, False, "generator failed: " + result.stderr[-500:], None
    stats = read_stats(vectors)
    command = [binary, "+vectors=" + vectors, "+seed=%d" % (seed + index), "+stall=%d" % stall]
    if set_name == "corner":
        command.append("+cover_x1_x2")
    command += random_state(seed + index) + coverage_file("%s_%d" % (name, index))
    if interpose:
        command.append("+interpose")
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=300)
    except subprocess.TimeoutExpired:
        return name, False, "simulation timed out", stats
    output = result.stdout + result.stderr
    ok = result.returncode == 0 and simulation_passed(output, "tb_map")
    if set_name == "stress" and ok:
        # the case must hold the searched worst case of the known state
        found = max(stats[("spread", "alpha")], stats[("spread", "beta")])
        if found < stats[("search", "known")]:
            ok = False
            output += "\nFAIL largest candidate spread %d below the search result %d\n" % (
                found, stats[("search", "known")])
    return name, ok, output, stats


def corner_hits(all_stats):
    """Both tree levels of both recursions must see 22 and 58 in the model of the set."""
    missing = 0
    for direction in ("alpha", "beta"):
        for level in ("1", "2"):
            for x in ("22", "58"):
                key = ("hits", direction, level, x)
                total = sum(stats.get(key, 0) for stats in all_stats if stats)
                print("     %s level %s compares at %s: %d" % (direction, level, x, total))
                if total == 0:
                    missing += 1
                    print("bad  no %s level-%s compare at %s in the case set" % (direction, level, x))
    return missing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("set", choices=["maxstar", "ci", "sweep", "odd", "stress", "corner"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--passes", type=int, default=3)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    os.makedirs(BUILD, exist_ok=True)

    if args.set == "maxstar":
        binary = build("maxstar", "tb_maxstar",
                       [os.path.join(ROOT, "dv", "units", "map", "tb_maxstar.sv"),
                        os.path.join(ROOT, "rtl", "eng", "tf_maxstar.v")])
        if binary is None:
            print("FAIL map maxstar: build failed")
            return 1
        result = subprocess.run([binary, "+seed=%d" % args.seed] + random_state(args.seed)
                                + coverage_file("maxstar"),
                                capture_output=True, text=True)
        output = result.stdout + result.stderr
        sys.stdout.write(output)
        if result.returncode != 0 or not simulation_passed(output, "tb_maxstar"):
            print("FAIL map maxstar")
            return 1
        print("PASS map maxstar")
        return 0

    checkers = ["tf_map_chk.sv"] + (["tf_maxstar_chk.sv"] if args.set == "corner" else [])
    binary = build("tb_map_corner" if args.set == "corner" else "tb_map", "tb_map",
                   [os.path.join(ROOT, "dv", "units", "map", "tb_map.sv")] +
                   [os.path.join(ROOT, "dv", "checkers", name) for name in checkers] + rtl_files(),
                   MAP_OPT)
    if binary is None:
        print("FAIL map %s: build failed" % args.set)
        return 1
    cases = SETS.get(args.set) or sweep_cases(args.seed)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda item: run_case(binary, args.set, item[0], item[1],
                                                      args.passes, args.seed),
                                enumerate(cases)))
    failures = 0
    overhead = set()
    for name, ok, output, _ in results:
        summary = [line for line in output.splitlines()
                   if line.startswith(("PASS", "FAIL", "pass ", "%Error", "tail", "mismatch",
                                       "max*"))]
        overhead.update(line.split("P = ")[-1] for line in output.splitlines()
                        if line.startswith("pass ") and "P = " in line)
        if ok:
            cycles = [line.split(": ")[-1] for line in summary if line.startswith("pass 0 ")]
            print("ok   %s: %s, pass 0 took %s" % (name, summary[-1] if summary else "",
                                              cycles[0] if cycles else "?"))
        else:
            failures += 1
            print("bad  %s" % name)
            for line in output.splitlines()[:30]:
                print("     " + line)
    # one pipeline depth P for every pass of every case
    if len(overhead) != 1:
        failures += 1
        print("bad  half-iteration overhead P differs between passes: %s" % sorted(overhead))
    if args.set == "corner":
        failures += corner_hits([stats for _, _, _, stats in results])
    if failures:
        print("FAIL map %s: %d of %d cases failed" % (args.set, failures, len(cases)))
        return 1
    print("PASS map %s: %d cases" % (args.set, len(cases)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
