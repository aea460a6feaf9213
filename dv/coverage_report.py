#!/usr/bin/env python3
"""Line, branch and cover-point report of a COVERAGE=1 test run."""

import argparse
import fnmatch
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
TARGET = 90.0
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.tsv"

# Tests that run no Verilator simulation and so write no coverage data
NO_SIMULATION = {
    "model_*": "NumPy model self-test",
    "ilv_formal": "SymbiYosys proof",
    "top_axi_chk_selftest": "self-test of the AXI checker, no RTL in the build",
}

# The cover points of the test plan are the cover statements of the bound checkers
COVER_FOLDER = "dv/checkers/"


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
    line, column, type and arm."""
    points = defaultdict(int)
    with open(path, errors="replace") as data:
        for number, line in enumerate(data, start=1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            if not (line.startswith("C '") and "' " in line):
                problems.append(f"{path}:{number}: unparsed line")
                continue
            key, _, count = line[3:].rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            if not count.isdigit() or not {"f", "l", "t"} <= fields.keys():
                problems.append(f"{path}:{number}: unparsed line")
                continue
            if fields["t"] not in ("line", "branch", "user"):
                problems.append(f"{path}:{number}: point of type {fields['t']}")
                continue
            where = (relative(fields["f"]), int(fields["l"]), int(fields.get("n", 0)),
                     fields["t"], fields.get("o", ""))
            points[where] += int(count)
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
    file, line, _, kind, arm = point
    for row in rows:
        if row["file"] == file and row["line"] in ("*", line) and row["arm"] in ("*", arm):
            row["used"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "coverage")
    args = parser.parse_args()
    out = args.out if args.out.is_absolute() else ROOT / args.out
    problems = []
    notes = []

    # data of every test that ran a simulation and passed
    tests, list_problems = run_tests.read_tests()
    problems += list_problems
    files = []
    for name, _ in tests:
        folder = out / "data" / name
        status_file = folder / "status"
        data = sorted(folder.glob("*.dat"))
        if not status_file.exists():
            problems.append(f"{name}: not run with COVERAGE=1")
            continue
        status = status_file.read_text().strip()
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
    if (ROOT / "coverage.dat").exists():
        problems.append("coverage.dat in the repository root: a simulation ran without its "
                        "+verilator+coverage+file")

    # merge, lcov and annotated sources with verilator_coverage
    merged = out / "merged.dat"
    if files:
        for command in (["--write", str(merged)], ["--write-info", str(out / "coverage.info")],
                        ["--annotate", str(out / "annotated"), "--annotate-min", "1"]):
            try:
                result = subprocess.run(["verilator_coverage"] + command + [str(f) for f in files],
                                        cwd=ROOT, capture_output=True, text=True)
            except OSError as error:
                problems.append(f"verilator_coverage cannot run: {error}")
                break
            if result.returncode != 0:
                problems.append(f"verilator_coverage {command[0]} failed: "
                                f"{(result.stdout + result.stderr).strip()[-300:]}")
    points = read_points(merged, problems) if merged.exists() and files else {}
    if not points:
        problems.append("no coverage points")
    exclusions = read_exclusions(problems)

    # line and branch points of rtl/, per file
    per_file = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    for path in sorted(p for p in ROOT.glob("rtl/**/*") if p.suffix in (".v", ".vh")):
        per_file[str(path.relative_to(ROOT))]
    missed = []
    for point, count in sorted(points.items()):
        file, line, _, kind, arm = point
        if kind == "user" or not file.startswith("rtl/"):
            continue
        if excluded(point, exclusions):
            per_file[file]["excluded"] += 1
            continue
        per_file[file][kind][1] += 1
        if count:
            per_file[file][kind][0] += 1
        else:
            missed.append(point)
    for row in exclusions:
        if not row["used"] and row["line"] != "*":
            problems.append(f"{row['where']}: excludes no point")

    report = [f"{'file':40} {'lines':>16} {'branches':>16} {'total':>7} {'excluded':>8}"]
    totals = {"line": [0, 0], "branch": [0, 0]}
    for file, counts in sorted(per_file.items()):
        for kind in totals:
            totals[kind][0] += counts[kind][0]
            totals[kind][1] += counts[kind][1]
        hit = counts["line"][0] + counts["branch"][0]
        total = counts["line"][1] + counts["branch"][1]
        if not total:
            reason = next((row["reason"] for row in exclusions
                           if row["file"] == file and row["line"] == "*"), "no points")
            report.append(f"{file:40} {'':>16} {'':>16} {'':>7} {counts['excluded']:8}  {reason}")
            continue
        report.append(
            f"{file:40} {counts['line'][0]:6}/{counts['line'][1]:<5} {percent(*counts['line']):4.0f}%"
            f" {counts['branch'][0]:6}/{counts['branch'][1]:<5} {percent(*counts['branch']):4.0f}%"
            f" {percent(hit, total):6.1f}% {counts['excluded']:8}")
    line_figure = percent(*totals["line"])
    branch_figure = percent(*totals["branch"])
    report.append(f"{'total':40} {totals['line'][0]:6}/{totals['line'][1]:<5} {line_figure:4.1f}%"
                  f" {totals['branch'][0]:6}/{totals['branch'][1]:<5} {branch_figure:4.1f}%"
                  f" {percent(totals['line'][0] + totals['branch'][0], totals['line'][1] + totals['branch'][1]):6.1f}%")

    # cover points of the bound checkers
    covers = defaultdict(int)
    for (file, line, column, kind, arm), count in points.items():
        if kind == "user" and file.startswith(COVER_FOLDER):
            covers[(file, line, column)] += count
    report.append("")
    if not covers:
        problems.append("no cover points in the data")
    for (file, line, _), count in sorted(covers.items()):
        text = (ROOT / file).read_text().splitlines()[line - 1].strip()
        report.append(f"cover {'hit' if count else 'MISSED':6} {count:10}  {file}:{line}  {text}")
        if not count:
            problems.append(f"cover point {file}:{line} missed")

    # verdict
    for kind, figure in (("lines", line_figure), ("branches", branch_figure)):
        if figure < TARGET:
            problems.append(f"{kind} {figure:.1f}% of rtl/, below the {TARGET:.0f}% target")
    report += [""] + [f"note: {note}" for note in notes] + [f"FAIL coverage: {p}" for p in problems]
    report.append(f"{'FAIL' if problems else 'PASS'} coverage: lines {line_figure:.1f}%, "
                  f"branches {branch_figure:.1f}% of rtl/ (target {TARGET:.0f}%), "
                  f"{sum(1 for c in covers.values() if c)} of {len(covers)} cover points hit, "
                  f"{len(files)} data files")
    out.mkdir(parents=True, exist_ok=True)
    sources = {}
    with open(out / "missed.txt", "w") as listing:
        for file, line, column, kind, arm in missed:
            if file not in sources:
                sources[file] = (ROOT / file).read_text().splitlines()
            listing.write(f"{file}:{line}:{column} {kind} {arm:9} {sources[file][line - 1].strip()}\n")
    (out / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
