#!/usr/bin/env python3
"""Run every SymbiYosys proof under dv/formal and print one line per proof."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
FORMAL = ROOT / "dv" / "formal"

# solver binaries behind the sby engine names
SOLVERS = {
    "smtbmc": "yices-smt2",
    "boolector": "boolector",
    "bitwuzla": "bitwuzla",
    "z3": "z3",
    "yices": "yices-smt2",
    "abc": "yosys-abc",
}


def read_sby(path):
    """Mode, depth and engine line of one .sby file."""
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        header = re.match(r"^\[(\w+)\]", line)
        if header:
            name = header.group(1)
            sections[name] = []
        elif name and line.strip() and not line.lstrip().startswith("#"):
            sections[name].append(line.strip())
    options = dict(line.split(None, 1) for line in sections.get("options", []) if " " in line)
    engines = sections.get("engines", [])
    if "tasks" in sections or len(engines) != 1:
        raise ValueError("expected one engine and no tasks")
    return options.get("mode", "bmc"), options.get("depth", "20"), engines[0]


def tools_for(engine):
    words = engine.split()
    tools = ["sby", "yosys"]
    if words[0] == "abc":
        tools.append("yosys-abc")
    elif words[0] == "smtbmc":
        solver = next((word for word in words[1:] if not word.startswith("-")), "yices")
        tools.append(SOLVERS.get(solver, solver))
    return tools


def proof_bound(mode, depth, engine):
    if mode == "bmc":
        return f"depth {depth}"
    if mode == "cover":
        return f"cover, depth {depth}"
    if engine.split()[0] == "abc":
        return "unbounded"
    return f"unbounded (k-induction, depth {depth})"


def proof_name(sby):
    """The folder name, or folder_file when a folder holds several proofs."""
    siblings = list(sby.parent.glob("*.sby"))
    return sby.parent.name if len(siblings) == 1 else f"{sby.parent.name}_{sby.stem.removeprefix('tf_')}"


# Each proof runs in its own process group, and they are all killed if the
# runner itself is stopped, or they would outlive it.
RUNNING = set()


def stop_all(signum, _frame):
    for pid in list(RUNNING):
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    sys.exit(128 + signum)


def run_proof(sby, timeout):
    name = proof_name(sby)
    work = ROOT / "build" / "formal" / name
    log = ROOT / "build" / "formal" / f"{name}.log"
    try:
        mode, depth, engine = read_sby(sby)
    except (OSError, ValueError) as error:
        return name, "FAIL", f"unreadable {sby.relative_to(ROOT)}: {error}", "-", "-", 0.0
    bound = proof_bound(mode, depth, engine)
    missing = [tool for tool in tools_for(engine) if shutil.which(tool) is None]
    if missing:
        return name, "FAIL", f"missing tool {', '.join(missing)}", engine, bound, 0.0

    start = time.monotonic()
    process = subprocess.Popen(
        ["sby", "-f", "-d", str(work), sby.name],
        cwd=sby.parent,
        stdin=subprocess.DEVNULL,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        start_new_session=True,
    )
    RUNNING.add(process.pid)
    try:
        output, _ = process.communicate(timeout=timeout)
        timed_out = False
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        timed_out = True
    RUNNING.discard(process.pid)
    seconds = time.monotonic() - start
    output = output.decode(errors="replace")
    log.write_text(output)

    # sby writes its verdict as the first word of <work>/status
    try:
        status = (work / "status").read_text().split()[0]
    except (OSError, IndexError):
        status = "none"
    if timed_out:
        return name, "FAIL", f"undecided, time-out after {timeout:.0f} s", engine, bound, seconds
    if process.returncode == 0 and status == "PASS":
        return name, "PASS", "", engine, bound, seconds
    # a failed assertion from abc pdr comes back without a trace, so sby
    # reports ERROR with the engine's FAIL in the log
    if "Status returned by engine: FAIL" in output or status == "FAIL":
        return name, "FAIL", "assertion failed", engine, bound, seconds
    return name, "FAIL", f"undecided, sby status {status}", engine, bound, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=600, help="seconds per proof")
    parser.add_argument("names", nargs="*", help="proof names (default: all)")
    args = parser.parse_args()

    proofs = sorted(FORMAL.glob("*/*.sby"))
    if args.names:
        proofs = [sby for sby in proofs if proof_name(sby) in args.names]
    (ROOT / "build" / "formal").mkdir(parents=True, exist_ok=True)
    for signum in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
        signal.signal(signum, stop_all)
    failed = 0
    ran = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_proof, sby, args.timeout) for sby in proofs]
        for future in concurrent.futures.as_completed(futures):
            name, status, reason, engine, bound, seconds = future.result()
            ran += 1
            detail = f", {reason}" if reason else ""
            print(f"formal {name}: {status}, {engine}, {bound}, {seconds:.0f} s{detail}", flush=True)
            failed += status != "PASS"
    if not ran:
        print("formal: no proof ran")
        return 1
    print(f"formal: {ran - failed} of {ran} proofs passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
