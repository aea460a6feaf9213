#!/usr/bin/env python3
"""Prove a mutant row equivalent to the original module with eqy.

Gold is the module as committed and gate the same module with the row
applied, both in one wrapper that holds the module in reset for the first
cycle, so the proof covers every run that starts with a reset. A row that
brings proofs/ID.miter instead of an .eqy file is proved by miter.py. Prints
PASS or FAIL and exits non-zero unless every partition or the miter is proved.
"""

import argparse
import json
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw import TABLE, read_rows  # noqa: E402
import miter  # noqa: E402

PROOFS = Path(__file__).resolve().parent / "proofs"


def source_files(unit):
    lists = [ROOT / "rtl" / "common.f", ROOT / "rtl" / f"{unit}.f"]
    lists = [str(path) for path in lists if path.exists()] or [str(ROOT / "rtl" / "tf_top.f")]
    result = subprocess.run([sys.executable, str(ROOT / "syn" / "flist.py"), *lists],
                            cwd=ROOT, capture_output=True, text=True, check=True)
    return result.stdout.split()


def module_ports(files, module, work):
    script = (f"read_slang +incdir+{ROOT / 'rtl' / 'include'} {' '.join(files)} --top {module}; "
              f"hierarchy -top {module}; write_json {work / 'ports.json'}")
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"FAIL prove: yosys cannot read {module}\n{result.stderr[-2000:]}")
    design = json.loads((work / "ports.json").read_text())
    ports = design["modules"][module]["ports"]
    return [(name, port["direction"], len(port["bits"])) for name, port in ports.items()]


def wrapper(module, ports):
    names = {name for name, _, _ in ports}
    if not {"clk", "rst_n"} <= names:
        sys.exit(f"FAIL prove: {module} has no clk and rst_n ports")
    lines = ["module tf_mutant_proof ("]
    declarations = []
    for name, direction, width in ports:
        kind = "input " if direction == "input" else "output"
        declarations.append(f"    {kind} [{width - 1}:0] {name}")
    lines.append(",\n".join(declarations))
    lines.append(");")
    lines.append("  reg started = 1'b0;")
    lines.append("  always @(posedge clk) started <= 1'b1;")
    lines.append(f"  {module} u_dut (")
    connections = []
    for name, _, _ in ports:
        value = "rst_n & started" if name == "rst_n" else name
        connections.append(f"      .{name}({value})")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def split_settings(text):
    """Takes the [blackbox] section (module and instance per line) out of a row's settings."""
    kept = []
    blackboxes = []
    section = None
    for line in text.splitlines():
        header = re.match(r"^\s*\[(.*)\]\s*$", line)
        if header:
            section = header.group(1).strip()
            if section == "blackbox":
                continue
        if section == "blackbox":
            fields = line.split()
            if fields and not fields[0].startswith("#"):
                if len(fields) != 2:
                    sys.exit(f"FAIL prove: [blackbox] wants a module and an instance: {line}")
                blackboxes.append(tuple(fields))
            continue
        kept.append(line)
    return "\n".join(kept), blackboxes


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("id", help="mutant row id")
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "mutants" / "proofs")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--settings", type=Path, help="match and strategy file (default proofs/ID.eqy)")
    parser.add_argument("--wrapper", type=Path, help="wrapper module (default proofs/ID.v if present)")
    parser.add_argument("--depth", type=int, default=1, help="induction depth of a miter proof")
    parser.add_argument("--timeout", type=int, default=1200, help="seconds for a miter proof")
    args = parser.parse_args()

    rows = [row for row in read_rows(args.table) if row["id"] == args.id]
    if not rows:
        sys.exit(f"FAIL prove: no row {args.id}")
    row = rows[0]
    settings = args.settings or PROOFS / f"{args.id}.eqy"
    if not args.settings and not settings.exists() and (PROOFS / f"{args.id}.miter").exists():
        settings = PROOFS / f"{args.id}.miter"
    if not settings.exists():
        sys.exit(f"FAIL prove: no match and strategy file {settings}")

    work = (args.work / args.id).resolve()
    shutil.rmtree(work, ignore_errors=True)
    (work / "gate").mkdir(parents=True)

    original = ROOT / row["file"]
    lines = original.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1] != row["old"]:
        sys.exit(f"FAIL prove: {row['file']}:{number} no longer reads as drawn")
    lines[number - 1] = row["new"]
    mutated = work / "gate" / original.name
    mutated.write_text("\n".join(lines))

    module = re.search(r"^\s*module\s+(\w+)", original.read_text(), re.MULTILINE).group(1)
    gold_files = source_files(row["unit"])
    gate_files = [str(mutated) if Path(name) == original.resolve() else name
                  for name in gold_files]
    ports = module_ports(gold_files, module, work)
    if settings.suffix == ".miter":
        proved = miter.prove(args.id, module, ports, gold_files, gate_files, ROOT / "rtl" / "include",
                             settings, work, args.depth, args.timeout)
        if proved:
            print(f"PASS prove {args.id}: {row['file']}:{row['line']} equivalent to the original")
            return 0
        print(f"FAIL prove {args.id}: not proved, see {work / 'sby.log'}")
        return 1
    # A row's own wrapper constrains a free port of the module to what its
    # neighbour drives, and keeps the reset and names of the generated one.
    own_wrapper = args.wrapper or PROOFS / f"{args.id}.v"
    if own_wrapper.exists():
        # a port left out of the wrapper would be undriven, which eqy reads as x
        text = own_wrapper.read_text()
        missing = [name for name, _, _ in ports if not re.search(rf"\.{name}\s*\(", text)]
        if missing:
            sys.exit(f"FAIL prove: {own_wrapper.name} does not connect {' '.join(missing)}")
        shutil.copy(own_wrapper, work / "wrapper.v")
    else:
        (work / "wrapper.v").write_text(wrapper(module, ports))

    settings_text, blackboxes = split_settings(settings.read_text())
    if any(module == Path(row["file"]).stem for module, _ in blackboxes):
        sys.exit(f"FAIL prove: {row['file']} holds the row and cannot be a black box")
    include = ROOT / "rtl" / "include"
    read = "read_slang +incdir+{} {} {} --top tf_mutant_proof" + "".join(
        f" --blackboxed-module {module}" for module, _ in blackboxes)
    # A black box must be untouched by the row and fully reset, so that it
    # drives the same outputs in gold and gate from the same inputs. Its reset
    # pin is tied off in the proof, because eqy would otherwise cut the reset
    # net at the box and start every partition from any state.
    boxes = []
    for module, instance in blackboxes:
        boxes += [f"select -assert-count 1 {instance} t:{module} %i",
                  f"connect -assert -port {instance} rst_n u_dut.rst_n",
                  f"connect -port {instance} rst_n 1'b1"]
    prepare = "\n".join(["prep -top tf_mutant_proof", "flatten", "cd tf_mutant_proof", *boxes,
                         "cd ..", "memory_map", "opt_clean"])
    # the wrapper's reset flop and reset nets fall into the partitions that use them
    config = ["[gold]", read.format(include, " ".join(gold_files), work / "wrapper.v"), prepare,
              "", "[gate]", read.format(include, " ".join(gate_files), work / "wrapper.v"),
              prepare, "", "[match tf_mutant_proof]", "gold-nomatch started",
              "gold-nomatch u_dut.*rst_n", "", settings_text]
    (work / "proof.eqy").write_text("\n".join(config) + "\n")

    result = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", str(work / "eqy"),
                             str(work / "proof.eqy")],
                            cwd=work, capture_output=True, text=True)
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    summary = [line for line in result.stdout.splitlines()
               if "equivalence" in line.lower() or "error" in line.lower()]
    for line in summary[-12:]:
        print(line)
    proved = result.returncode == 0 and any("Successfully proved designs equivalent" in line
                                            for line in result.stdout.splitlines())
    if proved:
        print(f"PASS prove {args.id}: {row['file']}:{row['line']} equivalent to the original")
        return 0
    print(f"FAIL prove {args.id}: not proved, see {work / 'eqy.log'}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
