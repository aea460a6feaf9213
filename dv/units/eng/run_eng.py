#!/usr/bin/env python3
"""Build the engine testbench, write the model vectors of a case list and run them."""

import argparse
import fcntl
import os
import random
import shlex
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
GENERATOR = os.path.join("dv", "model", "gen_eng_vectors.py")


def read_cases(path):
    """Lines of 'name load_status abort release_delay [table_status [cancel]] | generator args'."""
    cases = []
    with open(path) as src:
        for number, line in enumerate(src, start=1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            if "|" not in line:
                sys.exit("FAIL %s:%d: no '|' between case fields and generator arguments"
                         % (path, number))
            head, args = line.split("|", 1)
            fields = head.split()
            if len(fields) not in (4, 5, 6):
                sys.exit("FAIL %s:%d: expected name, load status, abort, release delay, and"
                         " optionally a table read status and a cancel" % (path, number))
            values = [int(v) for v in fields[1:]] + [0] * (6 - len(fields))
            cases.append((fields[0], values, shlex.split(args)))
    return cases


# The vector generator takes the QPP pair of K from the model's table. A case
# that names its own pair (--f1 F --f2 F) runs the generator with that pair
# entered in the table, which the model accepts only if it permutes.
PAIR_RUNNER = (
    "import runpy, sys; sys.path.insert(0, 'dv/model'); from tfmodel import qpp_table; "
    "k, f1, f2 = (int(v) for v in sys.argv[1:4]); qpp_table.KNOWN_PAIRS[k] = (f1, f2); "
    "assert qpp_table.pair(k) == (f1, f2), 'the pair does not permute'; "
    "sys.argv = [sys.argv[4]] + sys.argv[5:]; runpy.run_path(sys.argv[0], run_name='__main__')")


def generator_command(generator_args):
    """The generator, run through PAIR_RUNNER when the case names a QPP pair."""
    args = list(generator_args)
    pair = {}
    for name in ("--f1", "--f2"):
        if name in args:
            at = args.index(name)
            pair[name] = args[at + 1]
            del args[at:at + 2]
    if not pair:
        return [sys.executable, GENERATOR] + args
    if len(pair) != 2 or "--k" not in args:
        sys.exit("FAIL a QPP pair needs --k, --f1 and --f2")
    k = args[args.index("--k") + 1]
    return [sys.executable, "-c", PAIR_RUNNER, k, pair["--f1"], pair["--f2"], GENERATOR] + args


def build(obj):
    binary = os.path.join(obj, "Vtf_eng_tb")
    command = ["verilator", "--binary", "--timing", "--assert", "-j", "2", "--build-jobs", "2",
               "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O1", "--x-assign", "unique",
               "--x-initial", "unique", "--output-groups", "0", "--Mdir", obj,
               "+incdir+rtl/include", "-f", "rtl/common.f", "-f", "rtl/eng.f",
               "dv/checkers/tf_itc_chk.sv", "dv/checkers/tf_eng_chk.sv",
               "dv/checkers/tf_eng_result_chk.sv", "dv/checkers/tf_ram_1r1w_chk.sv",
               "dv/checkers/tf_ram_1rw_chk.sv",
               "dv/units/eng/tf_eng_tb.sv", "--top-module", "tf_eng_tb", "-o", "Vtf_eng_tb"]
    # Generated files are kept apart (--output-groups 0), so that ccache can
    # reuse every file that a mutant leaves unchanged.
    command += os.environ.get("TF_COVERAGE_FLAGS", "").split()
    # The fast code builds at -O1, which costs less than the -Os of Verilator
    # and runs the tests faster too (doc/verification.rst, CI time). Mutant
    # rows set TF_TB_OPT_FAST=-O0, because their tests are short.
    opt_fast = os.environ.get("TF_TB_OPT_FAST") or "-O1"
    command += ["-MAKEFLAGS", "OPT_FAST=%s OPT_SLOW=-O0" % opt_fast]
    # One build shared by every case list, locked while it is made
    os.makedirs(os.path.join(ROOT, obj), exist_ok=True)
    with open(os.path.join(ROOT, obj + ".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(os.path.join(ROOT, binary)):
        sys.stdout.write(result.stdout[-4000:])
        sys.stdout.write(result.stderr[-4000:])
        sys.exit("FAIL verilator build of the engine testbench")
    return binary


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", help="case list")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--watchdog", type=int, default=3000000)
    parser.add_argument("--build", default=os.path.join("build", "eng"),
                        help="build folder, relative to the repository root")
    parser.add_argument("--expect", action="append", default=[],
                        choices=["stall", "hold", "preload", "cancel"],
                        help="fail unless the run exercised this")
    args = parser.parse_args()

    name = os.path.splitext(os.path.basename(args.cases))[0]
    work = os.path.join(args.build, name)
    os.makedirs(os.path.join(ROOT, work), exist_ok=True)
    cases = read_cases(os.path.join(ROOT, args.cases))

    # @k and @snr draw a block size and a noise level from the seed
    draw = random.Random(args.seed)
    lines = []
    for case, (load_status, abort, release, table_status, cancel), generator_args in cases:
        generator_args = [str(8 * draw.randint(5, 1120)) if a == "@k" else
                          "%.2f" % draw.uniform(-1.0, 3.0) if a == "@snr" else a
                          for a in generator_args]
        out = os.path.join(work, case)
        shutil.rmtree(os.path.join(ROOT, out), ignore_errors=True)
        command = generator_command(generator_args) + ["--out", out]
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            sys.stdout.write(result.stderr[-2000:])
            sys.exit("FAIL model vectors of case %s" % case)
        print("case %s: %s" % (case, " ".join(generator_args)))
        lines.append("%s %d %d %d %d %d" % (out, load_status, abort, release, table_status, cancel))
    list_path = os.path.join(work, "cases.txt")
    with open(os.path.join(ROOT, list_path), "w") as dst:
        dst.write("\n".join(lines) + "\n")

    binary = build(os.path.join(args.build, "obj"))
    command = [os.path.join(ROOT, binary), "+list=" + list_path, "+seed=%d" % args.seed,
               "+watchdog=%d" % args.watchdog, "+verilator+rand+reset+2",
               "+verilator+seed+%d" % args.seed] + ["+expect_%s=1" % item for item in args.expect]
    if os.environ.get("TF_COVERAGE_DIR"):
        command.append("+verilator+coverage+file+%s/%s.dat" % (os.environ["TF_COVERAGE_DIR"], name))
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    sys.stdout.write(result.stdout)
    sys.stdout.write(result.stderr)
    passed = any(line.startswith("PASS") for line in result.stdout.splitlines())
    return result.returncode if passed else 1


if __name__ == "__main__":
    sys.exit(main())
