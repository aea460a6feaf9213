#!/usr/bin/env python3
"""Draw mutant rows for the RTL of some units and append them to mutants.tsv."""

import argparse
import csv
import random
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
DIALECT = {"delimiter": "\t", "quoting": csv.QUOTE_NONE, "escapechar": "\\", "lineterminator": "\n"}
COLUMNS = ["id", "file", "line", "operator", "old", "new", "unit", "kind", "test"]
HEADER = (
    "# Deliberate test bugs. run.py applies one row at a time to a copy of the\n"
    "# tree in build/mutants/<id>/ and never touches rtl/. A row is killed when\n"
    "# its test fails on that copy. A row whose test is eqy is instead proved\n"
    "# equivalent by prove.py with its own file in proofs/. A row whose test is\n"
    "# formal:NAME is killed only when that proof of make formal fails.\n"
)

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|pointer|ptr|enable|full|empty|busy|done|start|"
    r"rst|reset|clear|last|first|request|grant|select|mode|flag|pending|stall",
    re.IGNORECASE,
)
SKIP_LINE = re.compile(
    r"^\s*(//|`|\.|\)|\(|module\b|endmodule|input\b|output\b|inout\b|parameter\b|"
    r"localparam\b|reg\b|wire\b|integer\b|genvar\b|function\b|endfunction|task\b|endtask|$)"
)
RESET_IF = re.compile(r"\bif\s*\(\s*[!~]\s*\w*rst\w*\s*\)")
LITERAL = re.compile(r"(?<![\w$'.])(\d+)'([bdh])([0-9a-fA-F_]+)|(?<![\w$'.])(\d+)(?![\w'.])")


def code_part(line):
    return line.split("//")[0]


def outside_brackets(text, position):
    """True when position is outside [...] ranges and {N{...}} counts."""
    depth = 0
    for character in text[:position]:
        if character == "[":
            depth += 1
        elif character == "]":
            depth -= 1
    if depth:
        return False
    tail = text[position:]
    return not re.match(r"\d+\s*\{", tail)


def invert_condition(line):
    match = re.search(r"\bif\s*\(", line)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(line)):
        if line[index] == "(":
            depth += 1
        elif line[index] == ")":
            depth -= 1
            if depth == 0:
                condition = line[match.end():index]
                return line[:match.end()] + "!(" + condition + ")" + line[index:]
    return None


def swap_and_or(line):
    code = code_part(line)
    for old, new in (("&&", "||"), ("||", "&&"), (" & ", " | "), (" | ", " & ")):
        position = code.find(old)
        if position >= 0:
            return line[:position] + new + line[position + len(old):]
    return None


def constant_off_by_one(line):
    code = code_part(line)
    for match in LITERAL.finditer(code):
        if not outside_brackets(code, match.start()):
            continue
        if match.group(1):
            width, base, digits = int(match.group(1)), match.group(2), match.group(3)
            radix = {"b": 2, "d": 10, "h": 16}[base]
            try:
                value = int(digits.replace("_", ""), radix)
            except ValueError:
                continue
            value = (value + 1) % (1 << width)
            text = {"b": f"{value:b}", "d": f"{value}", "h": f"{value:x}"}[base]
            replacement = f"{width}'{base}{text}"
        else:
            replacement = str(int(match.group(4)) + 1)
        return line[:match.start()] + replacement + line[match.end():]
    return None


def less_to_less_equal(line):
    code = code_part(line)
    # a comparison, not a non-blocking assignment or a shift
    match = re.search(r"(?<![<=!>])<(?![<=])", code) or re.search(r"(?<![>=\-])>(?![>=])", code)
    if not match:
        return None
    return line[:match.end()] + "=" + line[match.end():]


def equal_to_not_equal(line):
    code = code_part(line)
    match = re.search(r"==|!=", code)
    if not match:
        return None
    new = "!=" if match.group() == "==" else "=="
    return line[:match.start()] + new + line[match.end():]


def swap_mux_arms(line):
    code = code_part(line)
    if code.count("?") != 1:
        return None
    match = re.search(r"\?\s*([^?:;]+?)\s*:\s*([^?:;]+?)\s*;", code)
    if not match:
        return None
    swapped = f"? {match.group(2)} : {match.group(1)};"
    return line[:match.start()] + swapped + line[match.end():]


def drop_reset_assignment(line):
    return "" if re.search(r"<=", code_part(line)) else None


OPERATORS = {
    "invert_condition": invert_condition,
    "swap_and_or": swap_and_or,
    "constant_off_by_one": constant_off_by_one,
    "less_to_less_equal": less_to_less_equal,
    "equal_to_not_equal": equal_to_not_equal,
    "swap_mux_arms": swap_mux_arms,
    "drop_reset_assignment": drop_reset_assignment,
}


def reset_lines(lines):
    """Line numbers of assignments inside an active-low reset branch."""
    inside = set()
    depth = None
    for number, line in enumerate(lines, start=1):
        code = code_part(line)
        if depth is None:
            if RESET_IF.search(code):
                if re.search(r"\bbegin\b", code):
                    depth = 1
                elif "<=" in code:
                    inside.add(number)
            continue
        # "end else begin" closes the reset branch
        if re.search(r"\bend\b", code):
            depth -= 1
            if depth == 0:
                depth = None
                continue
        if re.search(r"\bbegin\b", code):
            depth += 1
        if "<=" in code:
            inside.add(number)
    return inside


def macro_lines(lines):
    """Line numbers under `ifdef TF_ASAP7_MACROS, which no simulation reaches."""
    inside = set()
    depth = 0
    for number, line in enumerate(lines, start=1):
        stripped = line.strip()
        if depth:
            if stripped.startswith(("`ifdef", "`ifndef")):
                depth += 1
            elif stripped.startswith("`endif") or (depth == 1 and stripped.startswith("`else")):
                depth -= 1
            inside.add(number)
        elif stripped.startswith("`ifdef TF_ASAP7_MACROS"):
            depth = 1
    return inside


def line_kind(name, line):
    return "control" if name == "drop_reset_assignment" or CONTROL_WORDS.search(line) else "datapath"


def line_ranges(texts):
    """MODULE:FIRST-LAST[,FIRST-LAST...] per argument, as module -> set of lines."""
    ranges = {}
    for text in texts or []:
        module, colon, spans = text.partition(":")
        if not colon or not spans:
            sys.exit(f"draw.py: --lines wants MODULE:FIRST-LAST, not {text}")
        lines = ranges.setdefault(module, set())
        for span in spans.split(","):
            first, dash, last = span.partition("-")
            if not (first.isdigit() and (not dash or last.isdigit())):
                sys.exit(f"draw.py: bad line range {span} in {text}")
            lines.update(range(int(first), int(last if dash else first) + 1))
    return ranges


def candidates(units, modules=None, kind=None, ranges=None):
    found = []
    ranges = ranges or {}
    for unit in units:
        folder = ROOT / "rtl" / unit
        files = sorted(folder.glob("*.v"))
        if modules:
            files = [path for path in files if path.stem in modules]
        if not files:
            sys.exit(f"draw.py: no RTL files to draw from in rtl/{unit}")
        for path in files:
            lines = path.read_text().splitlines()
            in_reset = reset_lines(lines)
            in_macro = macro_lines(lines)
            for number, line in enumerate(lines, start=1):
                if SKIP_LINE.match(line) or "\t" in line or number in in_macro:
                    continue
                if path.stem in ranges and number not in ranges[path.stem]:
                    continue
                operators = []
                for name, operator in OPERATORS.items():
                    if name == "drop_reset_assignment" and number not in in_reset:
                        continue
                    if kind and line_kind(name, line) != kind:
                        continue
                    new = operator(line)
                    if new is not None and new != line:
                        operators.append((name, new))
                if operators:
                    found.append((unit, path.relative_to(ROOT).as_posix(), number, line, operators))
    return found


def read_rows(table):
    if not table.exists():
        return []
    with open(table, newline="") as handle:
        data = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(data, **DIALECT))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--modules", nargs="+", help="draw only from these files of the units")
    parser.add_argument("--kind", choices=["control", "datapath"],
                        help="draw only lines and operators of this kind")
    parser.add_argument("--lines", nargs="+", metavar="MODULE:FIRST-LAST",
                        help="draw only from these line ranges of the named files")
    args = parser.parse_args()
    if args.modules:
        known = {path.stem for unit in args.units for path in (ROOT / "rtl" / unit).glob("*.v")}
        unknown = sorted(set(args.modules) - known)
        if unknown:
            sys.exit(f"draw.py: no such files in the units: {' '.join(unknown)}")
    ranges = line_ranges(args.lines)
    outside = sorted(set(ranges) - set(args.modules or []))
    if outside:
        sys.exit(f"draw.py: --lines names files outside --modules: {' '.join(outside)}")

    rows = read_rows(args.table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)

    # one shuffle of every candidate line, like shuf with a fixed random source
    generator = random.Random(args.seed)
    pool = [entry for entry in candidates(args.units, args.modules, args.kind, ranges)
            if (entry[1], entry[2]) not in taken]
    generator.shuffle(pool)
    drawn = pool[: args.count]
    if len(drawn) < args.count:
        print(f"draw.py: only {len(drawn)} candidate lines left", file=sys.stderr)

    new_rows = []
    for unit, file, number, line, operators in drawn:
        name, new = generator.choice(operators)
        kind = line_kind(name, line)
        new_rows.append({
            "id": f"M{next_id:03d}", "file": file, "line": number, "operator": name,
            "old": line, "new": new, "unit": unit, "kind": kind, "test": "",
        })
        next_id += 1

    write_header = not args.table.exists()
    with open(args.table, "a", newline="") as handle:
        if write_header:
            handle.write(HEADER)
            handle.write("\t".join(COLUMNS) + "\n")
        writer = csv.DictWriter(handle, COLUMNS, **DIALECT)
        writer.writerows(new_rows)
    for row in new_rows:
        print(f"{row['id']} {row['file']}:{row['line']} {row['operator']} ({row['kind']})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
