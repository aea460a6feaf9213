#!/usr/bin/env python3
"""Run every test registered in dv/**/tests.list and judge it from its log."""

import argparse
import fnmatch
import os
import queue
import re
import select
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
# A known failure is judged on these lines and on the testbenches' own error
# lines, because the top-level FAIL line only counts the errors.
KNOWN_LINE = re.compile(r"^(\[[^\]]*\]\s*)?(FAIL|ERROR|%Error|%Fatal)")
KNOWN_FAILURES = "dv/known_failures.txt"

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
    """Entries name<TAB>pattern<TAB>reason. A line without all three fields,
    or with a pattern that does not compile, is a problem of the run."""
    known = {}
    problems = []
    path = ROOT / KNOWN_FAILURES
    if not path.exists():
        return known, problems
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split("\t")]
        where = f"{KNOWN_FAILURES}:{number}"
        if len(fields) != 3 or not all(fields):
            problems.append(f"{where}: expected name<TAB>pattern<TAB>reason")
            continue
        name, pattern, reason = fields
        if name in known:
            problems.append(f"{where}: test {name} already listed")
            continue
        try:
            known[name] = (re.compile(pattern), reason)
        except re.error as error:
            problems.append(f"{where}: pattern of {name} does not compile ({error})")
    return known, problems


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


def judge_known(returncode, output, expected):
    """A listed test fails as expected when it exits with 0 or 1 and every
    failure line of its log, of which there is at least one, matches the
    pattern of its entry. Anything else, such as another failure line, a
    crash or a missing PASS line alone, is its own failure."""
    if returncode not in (0, 1):
        return False, f"exit {returncode}, not the expected failure"
    lines = [line.strip() for line in output.splitlines() if KNOWN_LINE.match(line)]
    if not lines:
        return False, "no failure line, not the expected failure"
    other = next((line for line in lines if not expected.search(line)), None)
    if other is not None:
        return False, f"not the expected failure: {other[:100]}"
    return True, lines[0][:100]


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


def child_env(extra=None):
    """The environment of a test. Make's job-server flags are left out, so a
    Verilator build inside a test runs with its own -j and takes no token."""
    env = {key: value for key, value in os.environ.items()
           if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    env.update(extra or {})
    return env


def run_command(command, cwd, timeout, env=None):
    """Runs a shell command in its own process group. Returns the exit code,
    the output, whether it timed out and the CPU seconds (user and system) of
    the command and every process it waited for."""
    process = subprocess.Popen(command, shell=True, cwd=cwd, env=child_env(env),
                               stdin=subprocess.DEVNULL, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, start_new_session=True)
    with RUNNING_LOCK:
        RUNNING.add(process.pid)
    chunks = []
    reader = threading.Thread(target=lambda: chunks.append(process.stdout.read()))
    reader.start()

    # The whole process group is killed on a time-out, because the command
    # may be a pipeline.
    timed_out = threading.Event()

    def expire():
        timed_out.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, expire)
    timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    with RUNNING_LOCK:
        RUNNING.discard(process.pid)
    # a child left in the background must not keep the output open
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass
    reader.join()
    process.stdout.close()
    output = b"".join(chunks).decode(errors="replace")
    return process.returncode, output, timed_out.is_set(), usage.ru_utime + usage.ru_stime


def run_one(name, command, timeout, coverage, env=None, expected=None):
    """Runs a test and returns its status (PASS, FAIL, or KNOWN when it fails
    as its entry in the known failures expects), the reason, and its wall and
    CPU seconds."""
    log_path = ROOT / "build" / "tests" / f"{name}.log"
    env = dict(env or {})
    if coverage:
        data = coverage_folder(name)
        shutil.rmtree(data, ignore_errors=True)
        data.mkdir(parents=True)
        env.update(TF_COVERAGE_FLAGS=COVERAGE_FLAGS, TF_COVERAGE_DIR=str(data))
    start = time.monotonic()
    code, output, timed_out, cpu = run_command(command, ROOT, timeout, env)
    if timed_out:
        status, reason = "FAIL", f"time-out after {timeout:.0f} s"
    else:
        passed, reason = judge(code, output)
        status = "PASS" if passed else "FAIL"
        if not passed and expected is not None:
            matched, reason = judge_known(code, output, expected)
            status = "KNOWN" if matched else "FAIL"
    seconds = time.monotonic() - start
    log_path.write_text(
        f"# command: {command}\n# exit: {code}\n"
        f"# seconds: {seconds:.1f}\n# cpu: {cpu:.1f}\n{output}"
    )
    return status, reason, seconds, cpu


class Slots:
    """Job slots of a runner. The runner always has one slot of its own.
    Started by make -jN from a recipe marked with +, it takes one token of
    make's job server for every further job, so it shares the N cores with
    the other recipes of that make. Otherwise it runs up to jobs at once."""

    def __init__(self, jobs):
        self.changed = threading.Condition()
        self.own_free = True
        self.spare = max(1, jobs) - 1
        self.server = None
        auth = re.findall(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if auth:
            try:
                self.server = os.open(auth[-1], os.O_RDWR | os.O_NONBLOCK)
            except OSError:
                self.server = None

    def take(self):
        """Waits for a slot. The wait polls, because the own slot comes back
        through give() and a token through the job server, in either order."""
        while True:
            with self.changed:
                if self.own_free:
                    self.own_free = False
                    return "own"
                if self.server is None:
                    if self.spare > 0:
                        self.spare -= 1
                        return "spare"
                    self.changed.wait(0.5)
                    continue
                try:
                    token = os.read(self.server, 1)
                except BlockingIOError:
                    token = b""
                if token:
                    return token
            select.select([self.server], [], [], 0.5)

    def give(self, slot):
        with self.changed:
            if slot == "own":
                self.own_free = True
            elif slot == "spare":
                self.spare += 1
            else:
                os.write(self.server, slot)
            self.changed.notify_all()


class Job:
    """A command of a run. It may start once the job named in after has ended,
    and at most caps[kind] jobs of one kind run at once."""

    def __init__(self, key, run, after=None, kind=None):
        self.key, self.run, self.after, self.kind = key, run, after, kind


def dispatch(jobs, slots, caps=None):
    """Runs jobs in the order given as slots come free and yields (key,
    result) as each ends. A job that raises stops the run."""
    caps = caps or {}
    pending = list(jobs)
    running = {}
    ended = set()
    done = queue.Queue()

    def start(job, slot):
        try:
            result = job.run()
        except Exception as error:  # noqa: BLE001, raised again below
            result = error
        slots.give(slot)
        done.put((job.key, result))

    def ready():
        kinds = list(running.values())
        return [job for job in pending
                if (job.after is None or job.after in ended)
                and (job.kind not in caps or kinds.count(job.kind) < caps[job.kind])]

    def collect(block):
        try:
            key, result = done.get(block=block)
        except queue.Empty:
            return None
        if isinstance(result, Exception):
            raise result
        del running[key]
        ended.add(key)
        return key, result

    while pending or running:
        if not ready():
            yield collect(True)
            continue
        slot = slots.take()
        while (item := collect(False)) is not None:
            yield item
        candidates = ready()
        if not candidates:
            slots.give(slot)
            continue
        job = candidates[0]
        pending.remove(job)
        running[job.key] = job.kind
        threading.Thread(target=start, args=(job, slot), daemon=True).start()


def last_seconds(name):
    """CPU seconds of the test's last log, or its wall seconds for a log
    without them, or None."""
    seconds = None
    try:
        with open(ROOT / "build" / "tests" / f"{name}.log") as log:
            for line in log:
                if not line.startswith("#"):
                    break
                key, _, value = line[1:].partition(":")
                if key.strip() in ("cpu", "seconds"):
                    seconds = float(value)
    except (OSError, ValueError):
        pass
    return seconds


TIMES = "dv/test_times.tsv"


def committed_times():
    times = {}
    path = ROOT / TIMES
    if path.exists():
        for line in path.read_text().splitlines():
            name, _, seconds = line.partition("\t")
            if name and not name.startswith("#"):
                times[name] = float(seconds)
    return times


def write_times(tests):
    print("# CPU seconds of each test in its last run, from dv/run_tests.py --write-times.")
    print("# The runner starts the longest tests first.")
    for name, _ in sorted(tests):
        seconds = last_seconds(name)
        if seconds is not None:
            print(f"{name}\t{seconds:.0f}")
    return 0


TB_RUN = "dv/tb/run"
TB_BUILD = "build dv/tb"
# On two cores the top-level build shares them with a mutant's build, so
# its time-out is longer than a test's.
TB_BUILD_TIMEOUT = 5400


def plan(tests, timeout, coverage, build_jobs, known):
    """Jobs of the run, longest first by the last log or else by
    dv/test_times.tsv. A test never timed counts as long, a top-level one as
    the longest. The top-level testbench is built by a job of its own that
    goes first, and its tests wait for it without holding a slot."""
    times = committed_times()
    expected = {name: last_seconds(name) or times.get(name) or float("inf") for name, _ in tests}
    built = {}

    def run_test(name, command):
        def run():
            if TB_RUN in command and not built.get(TB_BUILD, True):
                return "FAIL", "testbench build failed, see build/tests/build_tb.log", 0.0, 0.0
            expected = known[name][0] if name in known else None
            return run_one(name, command, timeout, coverage, expected=expected)
        return run

    def build_tb():
        env = {"TF_TB_BUILD_JOBS": str(build_jobs)}
        if coverage:
            env["TF_COVERAGE_FLAGS"] = COVERAGE_FLAGS
        result = run_one("build_tb", "dv/tb/run.sh --build", max(timeout, TB_BUILD_TIMEOUT),
                         False, env)
        built[TB_BUILD] = result[0] == "PASS"
        return result

    jobs = []
    if any(TB_RUN in command for _, command in tests):
        jobs.append(Job(TB_BUILD, build_tb))
    for name, command in sorted(tests, key=lambda test: (-expected[test[0]], TB_RUN not in test[1])):
        jobs.append(Job(name, run_test(name, command), after=TB_BUILD if TB_RUN in command else None))
    return jobs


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
    parser.add_argument("--build-jobs", type=int, default=2,
                        help="threads of the top-level testbench build")
    parser.add_argument("--write-times", action="store_true",
                        help="print the CPU seconds of every test's last log, for dv/test_times.tsv")
    parser.add_argument("--root", type=Path, default=ROOT, help=argparse.SUPPRESS)
    args = parser.parse_args()
    set_root(args.root.resolve())

    tests, problems = read_tests()
    known, known_problems = read_known_failures()
    problems += known_problems
    if args.patterns:
        tests = [t for t in tests if any(fnmatch.fnmatchcase(t[0], p) for p in args.patterns)]
    if args.list:
        for name, command in tests:
            print(f"{name}\t{command}")
        return 0
    if args.write_times:
        return write_times(tests)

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
    total_cpu = 0.0
    slots = Slots(args.jobs)
    for name, (status, reason, seconds, cpu) in dispatch(
            plan(tests, args.timeout, args.coverage, args.build_jobs, known), slots):
        total_cpu += cpu
        if name == TB_BUILD:
            if status != "PASS":
                failed += 1
            label = "BUILD" if status == "PASS" else "FAIL"
            detail = "" if status == "PASS" else f"  {reason}"
            print(f"{label:8} top-level testbench ({seconds:.1f} s, cpu {cpu:.1f} s){detail}",
                  flush=True)
            continue
        if status == "PASS":
            passed += 1
        elif status == "KNOWN":
            known_failing += 1
        else:
            failed += 1
        detail = f"  {reason}" if reason else ""
        if name in known:
            if status == "PASS":
                now_passing += 1
                detail += "  now passing"
            elif status == "KNOWN":
                detail += f"  known failure: {known[name][1]}"
            else:
                detail += "  listed as a known failure, but this is not the listed failure"
        print(f"{status:8} {name} ({seconds:.1f} s, cpu {cpu:.1f} s){detail}", flush=True)
        if args.coverage:
            (coverage_folder(name) / "status").write_text(status + "\n")

    listed = sorted(set(known) - {name for name, _ in read_tests()[0]})
    for name in listed:
        print(f"note: {name} is in dv/known_failures.txt but in no tests.list")

    if not tests:
        print("no tests ran")
    print(f"{passed} passed, {failed} failed, {total_cpu:.0f} CPU seconds")
    print(f"{known_failing + now_passing} known failures ({known_failing} still failing, "
          f"{now_passing} now passing)")
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
