#!/usr/bin/env python3
"""Summary of one layout run of the stock flow, per corner."""

import argparse
import json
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
    for line in result.stdout.splitlines():
        fields = line.split()
        if len(fields) == 6 and fields[0] == "corner":
            try:
                timing[fields[1]] = [float(value) for value in fields[2:]]
            except ValueError:
                raise ReportError("unparsed openroad line: %s" % line)
    if result.returncode != 0 or set(timing) != set(liberty):
        raise ReportError("openroad corner timing failed:\n" + (result.stdout + result.stderr)[-2000:])
    return timing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("flow", help="flow work folder (WORK_HOME)")
    parser.add_argument("unit")
    args = parser.parse_args()

    logs, reports, results = (os.path.join(args.flow, folder, "asap7", args.unit, "base")
                              for folder in ("logs", "reports", "results"))
    finish = os.path.join(logs, "6_report.json")
    try:
        drc = metric(os.path.join(logs, "5_2_route.json"), "detailedroute__route__drc_errors")
        figures = [metric(finish, "finish__design__" + key) for key in (
            "core__area", "instance__utilization", "instance__count__stdcell",
            "instance__count__macros")]
        power = corner_power(os.path.join(reports, "6_finish.rpt"))
        timing = corner_timing(results, os.path.join(logs, "6_report.log"))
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
    rows = [(name, ["%.1f" % timing[corner][index] for corner in corners]) for index, name in
            enumerate(("setup WNS (ps)", "setup TNS (ps)", "hold WNS (ps)", "hold TNS (ps)"))]
    rows.append(("power (mW)", ["%.3f" % (1e3 * power[corner]) for corner in corners]))
    rows.append(("router DRC count", ["%d" % drc]))
    rows.append(("core area (um2)", ["%.1f" % figures[0]]))
    rows.append(("utilization (%)", ["%.1f" % (100 * figures[1])]))
    rows.append(("standard cells", ["%d" % figures[2]]))
    rows.append(("macros", ["%d" % figures[3]]))
    print("Layout of %s, %s" % (args.unit, os.path.normpath(args.flow)))
    for name, values in [("figure", corners)] + rows:
        print("%-20s" % name + "".join("%14s" % value for value in values))
    return 0


if __name__ == "__main__":
    sys.exit(main())
