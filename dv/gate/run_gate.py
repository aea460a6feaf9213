#!/usr/bin/env python3
"""Gate-level check of a tf_map netlist in Icarus Verilog against the model's vectors."""

import argparse
import glob
import hashlib
import os
import re
import resource
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "units", "map"))
import run_map  # noqa: E402

# Largest K of the cases that are replayed by default, each netlist unit
# costing 0.1 to 0.25 s of CPU time a cycle
GATE_MAX_K = 1024

# The generator options of the stress and corner sets are not passed on, so
# only the sets of plain model vectors are offered.
SETS = {"ci": run_map.CI_CASES, "odd": run_map.ODD_CASES}


def build(netlist, out, mask):
    flow_home = os.environ.get("FLOW_HOME", "")
    cells = sorted(glob.glob(os.path.join(flow_home, "platforms", "asap7", "verilog", "stdcell",
                                          "*RVT*.v")))
    if not flow_home or not cells:
        raise RuntimeError("no ASAP7 cell models under FLOW_HOME")
    cells.append(os.path.join(flow_home, "platforms", "asap7", "verilog", "stdcell", "empty.v"))

    # The netlist top is renamed so that the RTL units can sit beside it.
    with open(netlist) as handle:
        text, count = re.subn(r"^module tf_map\s*\(", "module tf_map_gate(", handle.read(),
                              flags=re.M)
    if count != 1:
        raise RuntimeError("no module tf_map in %s" % netlist)
    renamed = os.path.join(out, "netlist.v")
    with open(renamed, "w") as handle:
        handle.write(text)

    binary = os.path.join(out, "tb_map_gate.vvp")
    include = os.path.join(ROOT, "rtl", "include")
    sources = [os.path.join(ROOT, "dv", "units", "map", "tb_map.sv"),
               os.path.join(ROOT, "dv", "gate", "tf_gate_map_slot.v"),
               os.path.join(ROOT, "dv", "gate", "tf_gate_macros.v"),
               renamed] + run_map.rtl_files() + cells
    command = ["iverilog", "-g2012", "-DTF_GATE=%d" % mask, "-o", binary, "-I", include,
               "-s", "tb_map"] + sources

    # An eight-unit build needs about 8 GB of memory, so the build
    # is used again while the command and every source are unchanged.
    digest = hashlib.sha256("\n".join(command).encode())
    for path in sources + sorted(glob.glob(os.path.join(include, "*"))):
        with open(path, "rb") as handle:
            digest.update(handle.read())
    stamp = binary + ".sha256"
    if os.path.exists(binary) and os.path.exists(stamp):
        with open(stamp) as handle:
            if handle.read() == digest.hexdigest():
                print("gate tf_map: sources unchanged, so %s is used again" % binary)
                return binary
    for path in (binary, stamp):
        if os.path.exists(path):
            os.unlink(path)

    result = subprocess.run(command, capture_output=True, text=True)
    # Icarus only declines the specify paths of the flop models, which a
    # zero-delay run does not use.
    errors = [line for line in (result.stdout + result.stderr).splitlines()
              if "error" in line.lower() or ("sorry" in line and "ifnone" not in line)]
    if result.returncode != 0 or errors or not os.path.exists(binary):
        raise RuntimeError("iverilog failed with exit code %d:\n%s" % (
            result.returncode, "\n".join(errors[:20])))
    with open(stamp, "w") as handle:
        handle.write(digest.hexdigest())
    return binary


def run_case(binary, out, set_name, index, case, passes, seed, timeout):
    code, correction, size, snr, scale, stall, interpose = case
    name = "%s_%s_c%d_k%d_snr%s" % (set_name, code, correction, size, snr)
    vectors = os.path.join(out, "vectors", name)
    generate = [sys.executable, run_map.GENERATOR, "--seed", str(seed + index), "--k", str(size),
                "--code", code, "--correction", str(correction), "--scale", str(scale),
                "--passes", str(passes), "--snr-db", str(snr), "--out", vectors]
    result = subprocess.run(generate, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        return name, None, "generator failed: " + result.stderr[-500:]

    command = ["vvp", "-n", binary, "+vectors=" + vectors, "+seed=%d" % (seed + index),
               "+stall=%d" % stall] + (["+interpose"] if interpose else [])
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return name, None, "timed out after %d s" % timeout
    output = result.stdout + result.stderr
    with open(os.path.join(out, name + ".log"), "w") as handle:
        handle.write(output)

    passed = re.search(r"^PASS tb_map .* in (\d+) cycles$", output, re.M)
    if result.returncode != 0 or not passed or not run_map.simulation_passed(output, "tb_map"):
        return name, None, output
    return name, int(passed.group(1)), output


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--mask", type=lambda text: int(text, 0), default=0x81,
                        help="units taken from the netlist, one bit each")
    parser.add_argument("--set", choices=sorted(SETS), default="ci",
                        help="map_model case set to replay, with its seeds")
    parser.add_argument("--max-k", type=int, default=GATE_MAX_K)
    parser.add_argument("--k", type=lambda text: [int(size) for size in text.split(",")],
                        help="the cases of these K, comma-separated, instead of --max-k")
    parser.add_argument("--passes", type=int, default=3)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    cases = [(index, case) for index, case in enumerate(SETS[args.set])
             if (case[2] in args.k if args.k else case[2] <= args.max_k)]
    print("gate tf_map: netlist %s, units %s from the netlist, %d case%s of the %s set" % (
        args.netlist, ",".join(str(unit) for unit in range(8) if args.mask >> unit & 1) or "none",
        len(cases), "" if len(cases) == 1 else "s", args.set))
    if not cases:
        print("FAIL gate tf_map: no case of the %s set is selected" % args.set)
        return 1
    try:
        binary = build(args.netlist, args.out, args.mask)
    except (OSError, RuntimeError) as error:
        print("FAIL gate tf_map: %s" % error)
        return 1

    failures = 0
    for index, case in cases:
        start = time.time()
        cpu_start = resource.getrusage(resource.RUSAGE_CHILDREN).ru_utime
        name, cycles, output = run_case(binary, args.out, args.set, index, case, args.passes,
                                        args.seed, args.timeout)
        times = "%.0f s, %.0f s CPU" % (time.time() - start,
                                         resource.getrusage(resource.RUSAGE_CHILDREN).ru_utime -
                                         cpu_start)
        if cycles is None:
            failures += 1
            print("bad  %s: %s" % (name, times))
            lines = output.splitlines()
            for line in lines[:24] + [line for line in lines[24:] if line.startswith("FAIL")]:
                print("     " + line)
        else:
            print("ok   %s: %d cycles, %s" % (name, cycles, times))
    if failures:
        print("FAIL gate tf_map: %d of %d cases failed" % (failures, len(cases)))
        return 1
    print("PASS gate tf_map: %d case%s" % (len(cases), "" if len(cases) == 1 else "s"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
