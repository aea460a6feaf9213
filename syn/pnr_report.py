#!/usr/bin/env python3
"""Summary and verdict of one layout run of the stock flow per corner, or of every unit."""

import argparse
import json
import math
import os
import re
import subprocess
import sys

# The stock final report gives the worst timing over all corners only, so
# each corner is timed again from the final database and parasitics.
CORNER_TCL = """
define_corners {corners}
{liberty}
read_db {odb}
read_sdc {sdc}
read_spef {spef}
set unrouted 0
foreach net [[ord::get_db_block] getNets] {{
  if {{[$net isSpecial] || [$net getSigType] in {{POWER GROUND}}}} continue
  set pins [expr {{[llength [$net getITerms]] + [llength [$net getBTerms]]}}]
  if {{$pins > 1 && [$net getWire] eq "NULL"}} {{ incr unrouted }}
}}
puts "unrouted $unrouted"
puts "endpoints [expr {{[llength [all_registers -edge_triggered -data_pins]] + [llength [all_outputs]]}}]"
foreach corner {{{corners}}} {{
  puts "corner $corner [sta::worst_slack -corner $corner -max]\
 [sta::total_negative_slack -corner $corner -max]\
 [sta::worst_slack -corner $corner -min]\
 [sta::total_negative_slack -corner $corner -min]"
}}
exit
"""


class ReportError(Exception):
    pass


def need(path):
    if not os.path.isfile(path):
        raise ReportError("missing %s" % path)
    return path


def read_text(path):
    with open(need(path)) as handle:
        return handle.read()


def metric(path, key):
    try:
        return float(json.loads(read_text(path))[key])
    except (KeyError, TypeError, ValueError):
        raise ReportError("no %s in %s" % (key, path))


def corner_power(path):
    """Total power of each corner from the report_power section."""
    section = read_text(path).split("finish report_power", 1)
    if len(section) != 2:
        raise ReportError("no report_power section in %s" % path)
    power = {}
    for corner, block in re.findall(r"Corner: (\S+)\n(.*?)(?=Corner: |\n=+\n|$)", section[1], re.S):
        total = re.search(r"^Total[ \t]+\S+[ \t]+\S+[ \t]+\S+[ \t]+(\S+)", block, re.M)
        try:
            power[corner] = float(total.group(1))
        except (AttributeError, ValueError):
            raise ReportError("unparsed Total power of corner %s in %s" % (corner, path))
    return power


def corner_timing(results, log_path):
    """Setup and hold WNS and TNS of each corner, from openroad."""
    liberty = {}
    for corner, path in re.findall(r"^read_liberty -corner (\S+) (\S+)$", read_text(log_path), re.M):
        if path not in liberty.setdefault(corner, []):
            liberty[corner].append(path)
    if not liberty:
        raise ReportError("no read_liberty -corner lines in %s" % log_path)
    files = {name: os.path.join(results, "6_final." + name) for name in ("odb", "sdc", "spef")}
    for path in files.values():
        need(path)
    script = CORNER_TCL.format(
        corners=" ".join(liberty),
        liberty="\n".join("read_liberty -corner %s %s" % (corner, path)
                          for corner, paths in liberty.items() for path in paths),
        **files)
    try:
        result = subprocess.run(["openroad", "-no_init", "-no_splash"], input=script,
                                capture_output=True, text=True, timeout=3600)
    except (OSError, subprocess.TimeoutExpired) as error:
        raise ReportError("openroad corner timing failed: %s" % error)
    timing = {}
    unrouted = None
    endpoints = None
    for line in result.stdout.splitlines():
        fields = line.split()
        if len(fields) == 2 and fields[0] == "unrouted":
            unrouted = int(fields[1])
        if len(fields) == 2 and fields[0] == "endpoints":
            endpoints = int(fields[1])
        if len(fields) == 6 and fields[0] == "corner":
            try:
                timing[fields[1]] = [float(value) for value in fields[2:]]
            except ValueError:
                raise ReportError("unparsed openroad line: %s" % line)
    if result.returncode != 0 or set(timing) != set(liberty):
        raise ReportError("openroad corner timing failed:\n" + (result.stdout + result.stderr)[-2000:])
    if unrouted is None or not endpoints:
        raise ReportError("openroad gave no count of unrouted nets, or the unit has no flop or output")
    if list(timing) != ["WC", "BC"]:
        raise ReportError("corners %s, not WC and BC" % list(timing))
    if not all(math.isfinite(value) for values in timing.values() for value in values):
        raise ReportError("a slack that is not a number: %s" % timing)
    return timing, unrouted


def summary(folder, units):
    """One line per unit from its summary.txt, and failure unless every unit met."""
    print("%-22s %10s %10s %10s %10s %6s %9s %10s  %s" % (
        "unit", "setup WC", "setup BC", "hold WC", "hold BC", "DRC", "cells", "core um2", "verdict"))
    passed = 0
    for unit in units:
        path = os.path.join(folder, unit, "summary.txt")
        if not os.path.isfile(path):
            print("%-22s %s" % (unit, "no layout, the flow failed or did not run (flow.log)"))
            continue
        values = {}
        for line in read_text(path).splitlines():
            fields = line.split()
            if line.startswith("verdict: "):
                values["verdict"] = line[len("verdict: "):]
            elif len(fields) >= 3 and fields[0] in ("setup", "hold") and fields[1] == "WNS":
                values[fields[0]] = fields[3:]
            elif line.startswith("router DRC count"):
                values["drc"] = fields[-1]
            elif line.startswith("standard cells"):
                values["cells"] = fields[-1]
            elif line.startswith("core area"):
                values["area"] = fields[-1]
        if len(values) != 6 or len(values["setup"]) != 2 or len(values["hold"]) != 2:
            print("%-22s %s" % (unit, "unreadable summary " + path))
            continue
        print("%-22s %10s %10s %10s %10s %6s %9s %10s  %s" % (
            unit, *values["setup"], *values["hold"], values["drc"], values["cells"],
            values["area"], values["verdict"]))
        passed += values["verdict"] == "met"
    print("%d of %d units met" % (passed, len(units)))
    return 0 if passed == len(units) else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("flow", help="flow work folder (WORK_HOME), or with --summary the folder of every unit")
    parser.add_argument("unit", nargs="+")
    parser.add_argument("--summary", action="store_true")
    args = parser.parse_args()
    if args.summary:
        return summary(args.flow, args.unit)
    args.unit = args.unit[0]

    logs, reports, results = (os.path.join(args.flow, folder, "asap7", args.unit, "base")
                              for folder in ("logs", "reports", "results"))
    finish = os.path.join(logs, "6_report.json")
    try:
        drc = metric(os.path.join(logs, "5_2_route.json"), "detailedroute__route__drc_errors")
        figures = [metric(finish, "finish__design__" + key) for key in (
            "core__area", "instance__utilization", "instance__count__stdcell",
            "instance__count__macros")]
        power = corner_power(os.path.join(reports, "6_finish.rpt"))
        timing, unrouted = corner_timing(results, os.path.join(logs, "6_report.log"))
        if set(power) != set(timing):
            raise ReportError("power corners %s, timing corners %s" % (sorted(power), sorted(timing)))

        # The corners together must give the flow's own worst figures.
        for key, index in (("finish__timing__setup__ws", 0), ("finish__timing__hold__ws", 2)):
            flow_value = metric(finish, key)
            worst = min(values[index] for values in timing.values())
            if abs(worst - flow_value) > 0.01 * max(1.0, abs(flow_value)):
                raise ReportError("%s is %g in the flow, %g from the corners" % (key, flow_value, worst))
    except ReportError as error:
        print("pnr_report: %s" % error, file=sys.stderr)
        return 1

    corners = list(timing)
    misses = ["%s %s %.1f ps" % (corner, name, timing[corner][index])
              for corner in corners for name, index in (("setup", 0), ("hold", 2))
              if timing[corner][index] < 0]
    if drc:
        misses.append("%d router DRC violations" % drc)
    if unrouted:
        misses.append("%d unrouted nets" % unrouted)
    rows = [(name, ["%.1f" % timing[corner][index] for corner in corners]) for index, name in
            enumerate(("setup WNS (ps)", "setup TNS (ps)", "hold WNS (ps)", "hold TNS (ps)"))]
    rows.append(("power (mW)", ["%.3f" % (1e3 * power[corner]) for corner in corners]))
    rows.append(("router DRC count", ["%d" % drc]))
    rows.append(("unrouted nets", ["%d" % unrouted]))
    rows.append(("core area (um2)", ["%.1f" % figures[0]]))
    rows.append(("utilization (%)", ["%.1f" % (100 * figures[1])]))
    rows.append(("standard cells", ["%d" % figures[2]]))
    rows.append(("macros", ["%d" % figures[3]]))
    print("Layout of %s, %s" % (args.unit, os.path.normpath(args.flow)))
    for name, values in [("figure", corners)] + rows:
        print("%-20s" % name + "".join("%14s" % value for value in values))
    print("verdict: " + ("missed, " + ", ".join(misses) if misses else "met"))
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
