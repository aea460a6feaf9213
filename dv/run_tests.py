#!/usr/bin/env python3
"""Run every test registered in dv/**/tests.list and judge it from its log."""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# Verilator puts the simulation time in front of its messages ("[350] %Error:").
PASS_LINE = re.compile(r"^PASS")
FAIL_LINE = re.compile(r"^(\[[^\]]*\]\s*)?(FAIL|%Error|%Fatal)")

# With --coverage every Verilator build takes these flags from the
# environment, and every simulation writes its data into the test's folder.
COVERAGE_FLAGS = "--coverage-line --coverage-user"


def read_tests():
    tests = []
    problems = []
    seen = {}
    for path in sorted(ROOT.glob("dv/**/tests.list")):
        where = path.relative_to(ROOT)
        for number, line in enumerate(path.read_text().splitlines(), start=1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            name, tab, command = line.partition("\t")
            name = name.strip()
            if not tab or not name or not command.strip():
                problems.append(f"{where}:{number}: expected name<TAB>command")
                continue
            if name in seen:
                problems.append(f"{where}:{number}: test {name} already listed in {seen[name]}")
                continue
            seen[name] = where
            tests.append((name, command.strip()))
    return tests, problems


def read_known_failures():
    known = {}
    path = ROOT / "dv" / "known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            name, _, reason = line.partition("\t")
            known[name.strip()] = reason.strip()
    return known


def judge(returncode, output):
    lines = output.splitlines()
    if returncode != 0:
        return False, f"exit {returncode}"
    bad = next((line for line in lines if FAIL_LINE.match(line)), None)
    if bad is not None:
        return False, bad.strip()[:100]
    if not any(PASS_LINE.match(line) for line in lines):
        return False, "no PASS line"
    return True, ""


# Each test runs in its own process group. They are all killed if the runner
# itself is stopped, or they would outlive it.
RUNNING = set()
RUNNING_LOCK = threading.Lock()


def stop_all(signum, _frame):
    with RUNNING_LOCK:
        for pid in RUNNING:
            try:
                os.killpg(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
    sys.exit(128 + signum)


def coverage_folder(name):
    return ROOT / "build" / "coverage" / "data" / name


def run_one(name, command, timeout, coverage):
    log_path = ROOT / "build" / "tests" / f"{name}.log"
    env = None
    if coverage:
        data = coverage_folder(name)
        shutil.rmtree(data, ignore_errors=True)
        data.mkdir(parents=True)
        env = dict(os.environ, TF_COVERAGE_FLAGS=COVERAGE_FLAGS, TF_COVERAGE_DIR=str(data))
    start = time.monotonic()
    process = subprocess.Popen(
        command,
        shell=True,
        cwd=ROOT,
        env=env,
        stdin=subprocess.DEVNULL,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        start_new_session=True,
    )
    with RUNNING_LOCK:
        RUNNING.add(process.pid)
    try:
        output, _ = process.communicate(timeout=timeout)
        output = output.decode(errors="replace")
        passed, reason = judge(process.returncode, output)
    except subprocess.TimeoutExpired:
        # kill the whole process group, the command may be a pipeline
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        output = output.decode(errors="replace")
        passed, reason = False, f"time-out after {timeout} s"
    with RUNNING_LOCK:
        RUNNING.discard(process.pid)
    seconds = time.monotonic() - start
    log_path.write_text(
        f"# command: {command}\n# exit: {process.returncode}\n"
        f"# seconds: {seconds:.1f}\n{output}"
    )
    return passed, reason, seconds


def last_seconds(name):
    """Run time of the test's last log, or None."""
    try:
        with open(ROOT / "build" / "tests" / f"{name}.log") as log:
            for line in log:
                if line.startswith("# seconds:"):
                    return float(line.split(":", 1)[1])
                if not line.startswith("#"):
                    break
    except (OSError, ValueError):
        pass
    return None


def run_order(tests):
    """The top-level tests share one long build, so the first of them goes
    first to start it while the others wait behind the unit tests. Within
    each group the longest test of the last run goes first, and a test never
    run counts as long."""
    def longest_first(group):
        return sorted(group, key=lambda test: -(last_seconds(test[0]) or float("inf")))

    top = [test for test in tests if "dv/tb/run" in test[1]]
    rest = [test for test in tests if "dv/tb/run" not in test[1]]
    top = longest_first(top)
    return top[:1] + longest_first(rest) + top[1:]


def set_root(path):
    global ROOT
    ROOT = path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("patterns", nargs="*", help="test name globs (default: all)")
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=float, default=600, help="seconds per test")
    parser.add_argument("--list", action="store_true", help="list the selected tests only")
    parser.add_argument("--coverage", action="store_true",
                        help="coverage builds, data and status per test in build/coverage/data")
    parser.add_argument("--root", type=Path, default=ROOT, help=argparse.SUPPRESS)
    args = parser.parse_args()
    set_root(args.root.resolve())

    tests, problems = read_tests()
    known = read_known_failures()
    if args.patterns:
        tests = [t for t in tests if any(fnmatch.fnmatchcase(t[0], p) for p in args.patterns)]
    if args.list:
        for name, command in tests:
            print(f"{name}\t{command}")
        return 0

    (ROOT / "build" / "tests").mkdir(parents=True, exist_ok=True)
    if args.coverage and not args.patterns:
        shutil.rmtree(coverage_folder(""), ignore_errors=True)
    for signum in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
        signal.signal(signum, stop_all)
    for problem in problems:
        print(f"FAIL     {problem}", flush=True)

    passed = 0
    failed = len(problems)
    known_failing = 0
    now_passing = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {
            pool.submit(run_one, name, command, args.timeout, args.coverage): name
            for name, command in run_order(tests)
        }
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            ok, reason, seconds = future.result()
            if name in known:
                if ok:
                    status = "PASS"
                    now_passing += 1
                    passed += 1
                else:
                    status = "KNOWN"
                    known_failing += 1
            elif ok:
                status = "PASS"
                passed += 1
            else:
                status = "FAIL"
                failed += 1
            detail = f"  {reason}" if reason else ""
            if name in known:
                detail += "  now passing" if ok else f"  known failure: {known[name]}"
            print(f"{status:8} {name} ({seconds:.1f} s){detail}", flush=True)
            if args.coverage:
                (coverage_folder(name) / "status").write_text(status + "\n")

    listed = sorted(set(known) - {name for name, _ in read_tests()[0]})
    for name in listed:
        print(f"note: {name} is in dv/known_failures.txt but in no tests.list")

    if not tests:
        print("no tests ran")
    print(f"{passed} passed, {failed} failed")
    print(f"{known_failing + now_passing} known failures ({known_failing} still failing, "
          f"{now_passing} now passing)")
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
