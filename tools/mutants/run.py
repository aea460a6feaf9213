#!/usr/bin/env python3
"""Apply mutant rows to copies of the tree and run each row's test there."""

import argparse
import csv
import re
import shutil
import signal
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import FAIL_LINE, Job, Slots, dispatch, judge, run_command, stop_all  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw import DIALECT, TABLE, read_rows  # noqa: E402

WORK = ROOT / "build" / "mutants"
WAIVERS = Path(__file__).resolve().parent / "waivers.tsv"
MAX_WAIVERS = 2
KNOWN_SURVIVORS = Path(__file__).resolve().parent / "known_survivors.tsv"
COPY_IGNORE = shutil.ignore_patterns("build", ".git", "__pycache__", "obj_dir")
# a row whose test is formal:NAME is judged by that proof of make formal
FORMAL_TEST = "formal:"

ROW_ENV = {"TF_TB_OPT_FAST": "-O0"}

# Row tests that run once on an unmodified copy before their rows. This pays
# only where many rows rebuild a large testbench in a few of its files, as
# measured in doc/verification.rst (CI time). Elsewhere it costs one more run
# of the test.
UNMODIFIED_FIRST = {"tf_eng_short"}


# CPU seconds of the commands of the row that the thread runs
USAGE = threading.local()


KEEP_TREES = False


def run(command, cwd, timeout, env=None):
    code, output, timed_out, cpu = run_command(command, cwd, timeout, env)
    USAGE.cpu = getattr(USAGE, "cpu", 0.0) + cpu
    return code, output, timed_out


def test_command(tree, name):
    for path in sorted(tree.glob("dv/**/tests.list")):
        for line in path.read_text().splitlines():
            test, tab, command = line.partition("\t")
            if tab and test.strip() == name:
                return command.strip()
    return None


def is_top_level(row):
    if row["test"].strip().startswith(FORMAL_TEST):
        return False
    command = test_command(ROOT, row["test"].strip()) or ""
    return "dv/tb/run" in command


def prove_row(row, timeout, work):
    """A row whose test is eqy is settled by an equivalence proof instead."""
    command = f"{sys.executable} tools/mutants/prove.py {row['id']} --work {work / 'proofs'}"
    code, output, timed_out = run(command, ROOT, timeout)
    (work / "proofs").mkdir(parents=True, exist_ok=True)
    (work / "proofs" / f"{row['id']}.log").write_text(output)
    if not KEEP_TREES:
        prune(work / "proofs" / row["id"])
    if timed_out:
        return "time-out", f"no proof within {timeout} s (not a proof)"
    if code == 0 and any(line.startswith("PASS prove") for line in output.splitlines()):
        return "proved", "prove.py proves the mutant equivalent"
    return "survived", "prove.py does not prove the mutant equivalent"


def formal_verdict(name, output):
    """Only a failed assertion of the named proof is a kill. An undecided
    proof or a missing tool is neither a kill nor a survivor."""
    line = next((line for line in output.splitlines()
                 if line.startswith(f"formal {name}: ")), None)
    if line is None:
        return "no result", f"proof {name} gave no verdict"
    if ": PASS," in line:
        return "survived", f"proof {name} passes with the mutant"
    if line.endswith("assertion failed"):
        return "killed", line.strip()[:120]
    return "no result", line.strip()[:120]


def prune(tree):
    """Keeps the logs of a finished row and removes its copy and builds. The
    rows of a whole run would otherwise leave about 16 GB on the disk."""
    if not tree.exists():
        return
    if tree.parent.name == "proofs":
        for path in tree.iterdir():
            if path.is_dir():
                shutil.rmtree(path, ignore_errors=True)
        return
    for log in tree.glob("build/mutant_*.log"):
        shutil.copy(log, tree.parent / f"{tree.name}_{log.name.removeprefix('mutant_')}")
    shutil.rmtree(tree, ignore_errors=True)


def try_row(row, timeout, work):
    """Returns (status, detail) and removes the row's copy unless --keep."""
    try:
        return judge_row(row, timeout, work)
    finally:
        if not KEEP_TREES and row["test"].strip() != "eqy":
            prune(work / row["id"])


def judge_row(row, timeout, work):
    """Returns (status, detail). Only a failing test counts as a kill."""
    if not row["test"].strip():
        return "no test", "no catching test assigned"
    if row["test"].strip() == "eqy":
        return prove_row(row, timeout, work)
    tree = work / row["id"]
    if tree.exists():
        shutil.rmtree(tree)
    shutil.copytree(ROOT, tree, ignore=COPY_IGNORE)

    target = tree / row["file"]
    if not target.exists():
        return "line gone", f"{row['file']} no longer exists"
    lines = target.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1] != row["old"]:
        return "line gone", f"{row['file']}:{number} no longer reads as drawn"
    lines[number - 1] = row["new"]
    target.write_text("\n".join(lines))

    # The mutated module must still build, or a failing test proves nothing.
    module = re.search(r"^\s*module\s+(\w+)", target.read_text(), re.MULTILINE)
    if module is None:
        return "build error", f"no module in {row['file']}"
    lists = ["rtl/common.f", f"rtl/{row['unit']}.f"]
    lists = [name for name in lists if (tree / name).exists()] or ["rtl/tf_top.f"]
    lint = (f"verilator --lint-only +incdir+rtl/include "
            f"$({sys.executable} syn/flist.py {' '.join(lists)}) --top-module {module.group(1)}")
    code, output, _ = run(lint, tree, timeout)
    (tree / "build").mkdir(exist_ok=True)
    (tree / "build" / "mutant_lint.log").write_text(output)
    if code != 0:
        return "build error", "verilator lint fails on the mutated tree"

    # A row may name a proof of make formal instead of a test
    test = row["test"].strip()
    if test.startswith(FORMAL_TEST):
        proof = test[len(FORMAL_TEST):]
        command = (f"{sys.executable} dv/formal/run.py --jobs 1 --timeout {timeout:.0f} "
                   f"{proof}")
    else:
        command = test_command(tree, test)
    if command is None:
        return "no test", f"test {row['test']} is in no tests.list"
    code, output, timed_out = run(command, tree, timeout, ROW_ENV)
    (tree / "build" / "mutant_test.log").write_text(output)
    if timed_out:
        return "time-out", f"no result within {timeout} s (not a kill)"
    if test.startswith(FORMAL_TEST):
        return formal_verdict(proof, output)
    passed, reason = judge(code, output)
    if passed:
        return "survived", "test passes with the mutant"
    first = next((line.strip() for line in output.splitlines() if FAIL_LINE.match(line)), reason)
    return "killed", first[:120]


def try_unmodified(test, timeout, work):
    try:
        return run_unmodified(test, timeout, work)
    finally:
        if not KEEP_TREES:
            prune(work / "unmodified" / test)


def run_unmodified(test, timeout, work):
    """Runs a row test on an unmodified copy before the rows of that test.
    GCC writes a different precompiled header on every build, and every
    object compiled against it misses in ccache, so rows reuse the objects of
    their testbench only once one build has stored its header. A failure
    here means that no row of the test can be judged."""
    tree = work / "unmodified" / test
    if tree.exists():
        shutil.rmtree(tree)
    shutil.copytree(ROOT, tree, ignore=COPY_IGNORE)
    command = test_command(tree, test)
    if command is None:
        return "failed", f"test {test} is in no tests.list"
    code, output, timed_out = run(command, tree, timeout, ROW_ENV)
    (tree / "build").mkdir(exist_ok=True)
    (tree / "build" / "mutant_test.log").write_text(output)
    if timed_out:
        return "failed", f"no result within {timeout} s"
    passed, reason = judge(code, output)
    return ("passed", "") if passed else ("failed", reason)


def timed(function, *args):
    start = time.monotonic()
    USAGE.cpu = 0.0
    status, detail = function(*args)
    return status, detail, time.monotonic() - start, USAGE.cpu


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="row ids (default: every row of --units)")
    parser.add_argument("--units", default="", help="space-separated unit names")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--top-jobs", type=int, default=2,
                        help="rows with a top-level test that may run at once")
    parser.add_argument("--timeout", type=float, default=900, help="seconds per row")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--work", type=Path, default=WORK, help=argparse.SUPPRESS)
    parser.add_argument("--keep", action="store_true",
                        help="keep each row's copy and build instead of its logs alone")
    args = parser.parse_args()
    global KEEP_TREES
    KEEP_TREES = args.keep

    rows = read_rows(args.table)
    units = args.units.split()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
        missing = set(args.ids) - {row["id"] for row in rows}
        if missing:
            sys.exit(f"run.py: no rows {' '.join(sorted(missing))}")
    elif units:
        rows = [row for row in rows if row["unit"] in units]
    else:
        print("run.py: no units selected (MUTANT_UNITS is empty), nothing to run")
        return 0
    if not rows:
        print(f"run.py: no rows for units {' '.join(units)}")
        return 1

    args.work.mkdir(parents=True, exist_ok=True)
    for signum in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
        signal.signal(signum, stop_all)
    # A row whose test runs at the top level builds the whole design, which
    # takes minutes and gigabytes, so at most --top-jobs of them run at once.
    # They go first, because they take the longest.
    results = {}
    work = args.work.resolve()
    top_rows = [row for row in rows if is_top_level(row)]
    unit_rows = [row for row in rows if not is_top_level(row)]

    tests = {}
    for row in top_rows + unit_rows:
        test = row["test"].strip()
        if test in UNMODIFIED_FIRST:
            tests.setdefault(test, "top" if row in top_rows else None)
    unmodified = [Job(f"unmodified {test}", lambda test=test: timed(try_unmodified, test,
                                                                    args.timeout, work), kind=kind)
                  for test, kind in tests.items()]

    def row_job(row, kind):
        test = row["test"].strip()
        after = f"unmodified {test}" if test in tests else None
        return Job(row["id"], lambda: timed(try_row, row, args.timeout, work), after, kind)

    jobs = unmodified + [row_job(row, "top") for row in top_rows] + [row_job(row, None)
                                                                     for row in unit_rows]
    unmodified_failed = []
    by_id = {row["id"]: row for row in rows}
    total_cpu = 0.0
    for row_id, (status, detail, seconds, cpu) in dispatch(jobs, Slots(args.jobs),
                                                           {"top": max(1, args.top_jobs)}):
        total_cpu += cpu
        if row_id not in by_id:
            if status != "passed":
                unmodified_failed.append(row_id)
            print(f"{'-':6} {status:12} {seconds:6.0f} s {cpu:6.0f} cpu  "
                  f"{row_id.removeprefix('unmodified ')} on the unmodified tree  {detail}",
                  flush=True)
            continue
        row = by_id[row_id]
        results[row_id] = (status, detail)
        print(f"{row_id:6} {status:12} {seconds:6.0f} s {cpu:6.0f} cpu  {row['file']}:{row['line']} "
              f"{row['operator']}  {detail}", flush=True)

    with open(args.work / "results.tsv", "w", newline="") as handle:
        writer = csv.writer(handle, **DIALECT)
        writer.writerow(["id", "unit", "kind", "test", "status", "detail"])
        for row in rows:
            writer.writerow([row["id"], row["unit"], row["kind"], row["test"], *results[row["id"]]])

    waived = read_waivers(WAIVERS)
    known = read_waivers(KNOWN_SURVIVORS)
    for row_id, (status, detail) in results.items():
        if status == "survived" and row_id in waived:
            results[row_id] = ("waived", waived[row_id])
            print(f"{row_id:6} waived       {waived[row_id]}")
        elif status == "survived" and row_id in known:
            results[row_id] = ("known", known[row_id])
            print(f"{row_id:6} known        {known[row_id]}")
    if len(waived) > MAX_WAIVERS:
        print(f"run.py: {len(waived)} waivers, at most {MAX_WAIVERS} are allowed")
        return 1

    counts = {}
    for status, _ in results.values():
        counts[status] = counts.get(status, 0) + 1
    print(", ".join(f"{counts[status]} {status}" for status in sorted(counts))
          + f", {total_cpu:.0f} CPU seconds")
    # A known survivor is an open test gap listed with the known issues. It
    # does not fail the run, but it is reported on every run until a test
    # kills it or a proof shows it equivalent.
    for name in unmodified_failed:
        print(f"run.py: {name.removeprefix('unmodified ')} fails on the unmodified tree, "
              "so its rows are not judged")
    settled = sum(counts.get(status, 0) for status in ("killed", "proved", "waived", "known"))
    return 0 if settled == len(rows) and not unmodified_failed else 1


def read_waivers(path):
    """Rows listed with a written reason, id<TAB>reason per line."""
    waived = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                row_id, _, reason = line.partition("\t")
                waived[row_id.strip()] = reason.strip()
    return waived


if __name__ == "__main__":
    sys.exit(main())
