#!/usr/bin/env python3
"""How dv/run_tests.py judges the tests of dv/known_failures.txt."""

import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

EXPECTED = "FAIL widget: rate 1.0 below 2.0"

# name, command, listed, status the runner must give
CASES = [
    ("plain_pass", "echo PASS plain_pass", False, "PASS"),
    ("plain_fail", f"echo '{EXPECTED}'", False, "FAIL"),
    ("expected", f"echo '{EXPECTED}'; exit 1", True, "KNOWN"),
    ("expected_exit_0", f"echo '[20] {EXPECTED}'", True, "KNOWN"),
    ("other_fail_line", f"echo '{EXPECTED}'; echo 'FAIL widget: data mismatch'; exit 1", True,
     "FAIL"),
    ("error_line", f"echo '[5] ERROR: data mismatch'; echo '{EXPECTED}'", True, "FAIL"),
    ("assertion", "echo '[9] %Error: chk.sv:3: Assertion failed in top.chk.a_rule'; exit 1", True,
     "FAIL"),
    ("crash", f"echo '{EXPECTED}'; kill -SEGV $$", True, "FAIL"),
    ("exit_2", f"echo '{EXPECTED}'; exit 2", True, "FAIL"),
    ("no_pass_line", "echo done", True, "FAIL"),
    ("time_out", f"echo '{EXPECTED}'; sleep 60", True, "FAIL"),
    ("now_passing", "echo PASS now_passing", True, "PASS"),
]
PATTERN = r"^(\[\d+\] )?FAIL widget: rate [\d.]+ below"
TIMEOUT = 3

checks = 0
errors = 0


def check(condition, message):
    global checks, errors
    checks += 1
    if not condition:
        errors += 1
        print(f"ERROR: {message}")


def run_runner(root, known_lines):
    (root / "dv" / "known_failures.txt").write_text("\n".join(known_lines) + "\n")
    result = subprocess.run(
        [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--root", str(root), "-j", "6",
         "--timeout", str(TIMEOUT)],
        capture_output=True, text=True, timeout=120)
    statuses = {}
    for line in result.stdout.splitlines():
        match = re.match(r"^(PASS|FAIL|KNOWN)\s+(\S+) \(", line)
        if match:
            statuses[match.group(2)] = match.group(1)
    return result, statuses


def main():
    with tempfile.TemporaryDirectory() as folder:
        root = Path(folder)
        (root / "dv").mkdir()
        (root / "dv" / "tests.list").write_text(
            "".join(f"{name}\t{command}\n" for name, command, _, _ in CASES))
        entries = [f"{name}\t{PATTERN}\tthe widget rate is below its target"
                   for name, _, listed, _ in CASES if listed]

        # every kind of failure against a well-formed list
        result, statuses = run_runner(root, ["# name<TAB>pattern<TAB>reason"] + entries)
        for name, _, _, status in CASES:
            check(statuses.get(name) == status,
                  f"{name}: runner says {statuses.get(name)}, expected {status}")
        check(result.returncode == 1, f"runner exit {result.returncode} with failing tests")
        check(re.search(r"^PASS +now_passing .*now passing$", result.stdout, re.MULTILINE)
              is not None, "a listed test that passes is not reported as now passing")

        # malformed lines are errors of the runner
        only = [f"{name}\t{command}\n" for name, command, _, _ in CASES
                if name in ("plain_pass", "expected")]
        (root / "dv" / "tests.list").write_text("".join(only))
        for line, what in (("expected\tthe widget rate is below its target", "no pattern"),
                           ("expected\t(unclosed\tthe widget rate is below its target",
                            "a pattern that does not compile"),
                           (f"expected\t{PATTERN}", "no reason")):
            result, statuses = run_runner(root, [line])
            check(result.returncode != 0, f"runner exit 0 with {what}")
            check(re.search(r"^FAIL +dv/known_failures.txt:1: ", result.stdout, re.MULTILINE)
                  is not None, f"no FAIL line for the entry with {what}")
            check(statuses.get("expected") == "FAIL",
                  f"expected: runner says {statuses.get('expected')} with {what}")

        # a well-formed list of passing and expected failures passes
        result, statuses = run_runner(root, [entries[0]])
        check(result.returncode == 0, f"runner exit {result.returncode} with the expected failure")

    # the project's own list
    run_tests.set_root(ROOT)
    known, problems = run_tests.read_known_failures()
    names = {name for name, _ in run_tests.read_tests()[0]}
    check(not problems, "; ".join(problems))
    for name in known:
        check(name in names, f"{name} of dv/known_failures.txt is in no tests.list")

    if errors:
        print(f"FAIL runner_known_failures: {errors} errors in {checks} checks")
        return 1
    print(f"PASS runner_known_failures: {checks} checks")
    return 0


if __name__ == "__main__":
    sys.exit(main())
