#!/usr/bin/env python3
"""Check that the layout units of syn/pnr/units.tsv cover every part of the design.

Every module named in the table is laid out on its own and cut from the
units above it, so each of its parameter sets in the design needs a row.
"""

import argparse
import os
import subprocess
import sys
from pathlib import Path
from types import SimpleNamespace

sys.path.insert(0, str(Path(__file__).resolve().parent))
import hier_synth  # noqa: E402


def pairs(text):
    words = text.split()
    if text.strip() == "-":
        return {}
    if len(words) % 2:
        sys.exit(f"parameters {text!r} are not name and value pairs")
    return dict(zip(words[::2], words[1::2]))


def read_table(path):
    rows = []
    for line in Path(path).read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 5:
            sys.exit(f"{path}: a row needs five fields: {line!r}")
        unit, module, design, layout, utilization = fields
        rows.append(SimpleNamespace(unit=unit, module=module, design=pairs(design),
                                    reduced=layout.strip() != "=", utilization=utilization))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("table")
    parser.add_argument("--top", default="tf_top")
    parser.add_argument("--files", default="rtl/tf_top.f")
    parser.add_argument("--out", default="build/pnr/units")
    args = parser.parse_args()
    rows = read_table(args.table)

    flow_home = os.environ.get("FLOW_HOME", "")
    listing = subprocess.run([sys.executable, str(Path(__file__).resolve().parent / "flist.py"),
                              args.files], check=True, capture_output=True, text=True)
    files = listing.stdout.split()
    setup = SimpleNamespace(
        top=args.top, out=Path(args.out), files=files, include="rtl/include",
        parts=sorted({row.module for row in rows}), yosys=os.environ.get("YOSYS", "yosys"),
        macro_libs=sorted(str(path) for path in
                          Path(flow_home, "platforms/asap7/lib/NLDM").glob("fake*.lib")))
    parts = hier_synth.discover(setup, hier_synth.header_parameters(files))

    missing = []
    used = set()
    for part in parts.values():
        params = {key: str(value) for key, value in part.params}
        match = [row for row in rows if row.module == part.module and row.design == params]
        if len(match) != 1:
            missing.append(f"{part.module} {' '.join(f'{k} {v}' for k, v in part.params) or '-'}"
                           f" ({len(match)} rows)")
        used.update(row.unit for row in match)
    stale = [row.unit for row in rows if row.unit not in used]
    for text in missing:
        print(f"pnr_units: no single row for {text}")
    for unit in stale:
        print(f"pnr_units: row {unit} matches no part of the design")
    print(f"pnr_units: {len(parts)} parts of {args.top}, {len(rows)} rows, "
          f"{sum(row.reduced for row in rows)} at reduced size")
    return 1 if missing or stale else 0


if __name__ == "__main__":
    sys.exit(main())
