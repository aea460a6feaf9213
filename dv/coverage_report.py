#!/usr/bin/env python3
"""Line, branch and cover-point report of a COVERAGE=1 test run."""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
TARGET = 90.0
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.tsv"
CHECKERS = "dv/checkers/"

# Tests that run no Verilator simulation and so write no coverage data
NO_SIMULATION = {
    "model_*": "NumPy model self-test",
    "ilv_formal": "SymbiYosys proof",
    "top_axi_chk_selftest": "self-test of the AXI checker, no RTL in the build",
}


def unit_of(file):
    """Unit of an rtl/ file: its folder, except that rtl/eng holds the
    engine, interleaver, iteration control and MAP units."""
    path = Path(file)
    if path.parent.name != "eng":
        return path.parent.name
    part = path.stem.split("_")[1]
    return "map" if part == "maxstar" else part


def relative(name):
    path = Path(name)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(ROOT))
        except ValueError:
            return name
    return name


def read_points(path, problems):
    """Points of a merged data file, summed over instances, keyed by file,
    line, column, type and arm (the bin's name for a covergroup)."""
    points = defaultdict(int)
    with open(path, errors="replace") as data:
        for number, line in enumerate(data, start=1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                          if "\x02" in item) if match else {}
            if not {"f", "l", "t"} <= fields.keys():
                problems.append(f"{path}:{number}: unparsed line")
                continue
            kind = fields["t"]
            if kind not in ("line", "branch", "user", "covergroup"):
                problems.append(f"{path}:{number}: point of type {kind}")
                continue
            arm = fields.get("h", "") if kind == "covergroup" else fields.get("o", "")
            where = (relative(fields["f"]), int(fields["l"]), int(fields.get("n", 0)), kind, arm)
            points[where] += int(match.group(2))
    return points


def read_exclusions(problems):
    rows = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        cells = line.split("\t")
        if len(cells) != 5 or not cells[4].strip():
            problems.append(f"{EXCLUSIONS.name}:{number}: expected file, line, arm, text and reason")
            continue
        file, line_number, arm, text, reason = cells
        if not (ROOT / file).is_file():
            problems.append(f"{EXCLUSIONS.name}:{number}: no file {file}")
            continue
        if line_number != "*":
            source = (ROOT / file).read_text().splitlines()
            if not line_number.isdigit() or int(line_number) > len(source) or \
                    text not in source[int(line_number) - 1]:
                problems.append(f"{EXCLUSIONS.name}:{number}: {file}:{line_number} no longer "
                                f"reads '{text}'")
                continue
            line_number = int(line_number)
        rows.append({"file": file, "line": line_number, "arm": arm, "reason": reason,
                     "where": f"{EXCLUSIONS.name}:{number}", "used": 0})
    return rows


def excluded(point, rows):
    file, line, _, _, arm = point
    for row in rows:
        if row["file"] == file and row["line"] in ("*", line) and row["arm"] in ("*", arm):
            row["used"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def data_files(out, problems, notes):
    """Data of every listed test that ran a simulation and passed."""
    tests, list_problems = run_tests.read_tests()
    problems += list_problems
    files = []
    for name, _ in tests:
        folder = out / "data" / name
        data = sorted(folder.glob("*.dat"))
        if not (folder / "status").exists():
            problems.append(f"{name}: not run with COVERAGE=1")
            continue
        status = (folder / "status").read_text().strip()
        quiet = next((reason for pattern, reason in NO_SIMULATION.items()
                      if fnmatch.fnmatchcase(name, pattern)), None)
        if quiet:
            if data:
                problems.append(f"{name}: wrote coverage data, but is listed as {quiet}")
        elif status == "KNOWN":
            notes.append(f"{name}: known failure, its data is not counted")
        elif status != "PASS":
            problems.append(f"{name}: {status}, its data is not counted")
        elif not data:
            problems.append(f"{name}: passed but wrote no coverage data")
        else:
            files += data
    return files


def table(rows, first):
    lines = [f"{first:40} {'lines':>18} {'branches':>18} {'excluded':>8}"]
    for name, counts in rows:
        line, branch = counts["line"], counts["branch"]
        lines.append(f"{name:40} {line[0]:6}/{line[1]:<5} {percent(*line):5.1f}%"
                     f" {branch[0]:6}/{branch[1]:<5} {percent(*branch):5.1f}% {counts['excluded']:8}")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "coverage")
    args = parser.parse_args()
    out = args.out if args.out.is_absolute() else ROOT / args.out
    out.mkdir(parents=True, exist_ok=True)
    problems = []
    notes = []
    files = data_files(out, problems, notes)
    if (ROOT / "coverage.dat").exists():
        problems.append("coverage.dat in the repository root: a simulation ran without its "
                        "+verilator+coverage+file")

    # merge, lcov and annotated sources with verilator_coverage
    merged = out / "merged.dat"
    merged.unlink(missing_ok=True)
    for command in (["--write", str(merged)], ["--write-info", str(out / "coverage.info")],
                    ["--annotate", str(out / "annotated"), "--annotate-min", "1"]):
        if not files:
            break
        try:
            result = subprocess.run(["verilator_coverage"] + command + [str(f) for f in files],
                                    cwd=ROOT, capture_output=True, text=True)
        except OSError as error:
            problems.append(f"verilator_coverage cannot run: {error}")
            break
        if result.returncode != 0:
            problems.append(f"verilator_coverage {command[0]} failed: "
                            f"{(result.stdout + result.stderr).strip()[-300:]}")
    points = read_points(merged, problems) if merged.exists() else {}
    if not points:
        problems.append("no coverage points")
    exclusions = read_exclusions(problems)

    # line and branch points of rtl/, per file and per unit
    per_file = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    per_unit = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    missed = []
    for point, count in sorted(points.items()):
        file, line, _, kind, _ = point
        if kind not in ("line", "branch") or not file.startswith("rtl/"):
            continue
        if excluded(point, exclusions):
            per_file[file]["excluded"] += 1
            per_unit[unit_of(file)]["excluded"] += 1
            continue
        for counts in (per_file[file], per_unit[unit_of(file)]):
            counts[kind][1] += 1
            counts[kind][0] += 1 if count else 0
        if not count:
            missed.append(point)
    for row in exclusions:
        if not row["used"] and row["line"] != "*":
            problems.append(f"{row['where']}: excludes no point")
    for path in sorted(ROOT.glob("rtl/**/*.v")):
        file = str(path.relative_to(ROOT))
        if file not in per_file:
            notes.append(f"{file}: no line or branch point")
    total = {"line": [sum(c["line"][i] for c in per_unit.values()) for i in (0, 1)],
             "branch": [sum(c["branch"][i] for c in per_unit.values()) for i in (0, 1)],
             "excluded": sum(c["excluded"] for c in per_unit.values())}
    report = table(sorted(per_unit.items()) + [("total", total)], "unit")
    for unit, counts in sorted(per_unit.items()):
        for kind, name in (("line", "lines"), ("branch", "branches")):
            if percent(*counts[kind]) < TARGET:
                problems.append(f"unit {unit}: {name} {percent(*counts[kind]):.1f}%, below the "
                                f"{TARGET:.0f}% target")
    (out / "files.txt").write_text("\n".join(table(sorted(per_file.items()), "file")) + "\n")

    # cover points and covergroup bins of the bound checkers
    covers = defaultdict(int)
    for (file, line, _, kind, arm), count in points.items():
        if kind in ("user", "covergroup") and file.startswith(CHECKERS):
            covers[(file, line, arm)] += count
    report.append("")
    for (file, line, arm), count in sorted(covers.items()):
        report.append(f"cover {'hit' if count else 'MISSED':6} {count:10}  {file}:{line}  {arm}")
        if not count:
            problems.append(f"cover point {file}:{line} {arm} missed")

    # every cover statement and covergroup of the checkers must be in the data
    for path in sorted((ROOT / CHECKERS).glob("*.sv")):
        file = str(path.relative_to(ROOT))
        for number, source in enumerate(path.read_text().splitlines(), start=1):
            group = re.match(r"\s*covergroup\s+(\w+)", source)
            if re.search(r"\bcover\s+property\b", source) and \
                    not any(f == file and l in (number - 1, number) for f, l, _ in covers):
                problems.append(f"{file}:{number}: cover property not in the data")
            if group and not any(f == file and a.split(".")[0] == group.group(1)
                                 for f, _, a in covers):
                problems.append(f"{file}:{number}: covergroup {group.group(1)} not in the data")

    # verdict
    with open(out / "missed.txt", "w") as listing:
        for file, line, column, kind, arm in missed:
            text = (ROOT / file).read_text().splitlines()[line - 1].strip()
            listing.write(f"{file}:{line}:{column} {kind} {arm:9} {text}\n")
    hit = sum(1 for count in covers.values() if count)
    report += [""] + [f"note: {note}" for note in notes] + [f"FAIL coverage: {p}" for p in problems]
    report.append(f"{'FAIL' if problems else 'PASS'} coverage: lines {percent(*total['line']):.1f}%, "
                  f"branches {percent(*total['branch']):.1f}% of rtl/ (target {TARGET:.0f}% in "
                  f"every unit), {hit} of {len(covers)} cover points hit, {len(files)} data files")
    (out / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
