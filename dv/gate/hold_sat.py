#!/usr/bin/env python3
"""Prove with Yosys SAT that the flops of tf_map netlist modules hold while enable is low."""

import argparse
import gzip
import os
import re
import subprocess
import sys
import tempfile

# Pipeline modules of tf_map whose every register loads only with enable
MODULES = ["tf_map_acs$tf_map.u_alpha_acs", "tf_map_acs$tf_map.u_beta_acs",
           "tf_map_llr$tf_map.u_llr_0", "tf_map_llr$tf_map.u_llr_1"]
LIBRARIES = ["AO_RVT_SS_nldm_211120", "INVBUF_RVT_SS_nldm_220122", "OA_RVT_SS_nldm_211120",
             "SIMPLE_RVT_SS_nldm_211120"]


def module_text(netlist, name):
    match = re.search(r"^module \\%s \(.*?^endmodule" % re.escape(name), netlist, re.M | re.S)
    if not match:
        raise RuntimeError("no module %s in the netlist" % name)
    return match.group(0)


def prove(folder, name, text, enable):
    """Yosys SAT of D == Q for every flop with a Q pin, at the given enable."""
    pairs = []
    for cell, body in re.findall(r"^\s*(DFF\w+_ASAP7_75t_R)\s+\S+\s*\((.*?)\);", text, re.M | re.S):
        pins = dict(re.findall(r"\.(\w+)\(\s*([^()]*?)\s*\)", body))
        if "Q" in pins:
            pairs.append((pins["D"], pins["Q"]))

    source = os.path.join(folder, "module.v")
    verdict = os.path.join(folder, "sat.log")
    with open(source, "w") as handle:
        handle.write(text)

    script = ["read_liberty -ignore_miss_func %s" % os.path.join(folder, lib + ".lib")
              for lib in LIBRARIES]
    script += ["read_verilog %s" % source, "hierarchy -top \\%s" % name, "flatten",
               "tee -q -o %s sat -ignore_unknown_cells -set enable %d %s" % (verdict, enable, " ".join(
                   "-prove %s %s" % (d, q) for d, q in pairs))]
    with open(os.path.join(folder, "hold.ys"), "w") as handle:
        handle.write("\n".join(script) + "\n")

    result = subprocess.run(["yosys", "-q", "-s", os.path.join(folder, "hold.ys")],
                            capture_output=True, text=True)
    output = result.stdout + result.stderr
    if os.path.isfile(verdict):
        with open(verdict) as handle:
            output = handle.read()
        os.unlink(verdict)

    if "SUCCESS!" in output:
        return len(pairs), True
    if "FAIL!" in output:
        return len(pairs), False
    raise RuntimeError("yosys gave no verdict for %s:\n%s" % (name, output[-1000:]))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    args = parser.parse_args()
    lib_folder = os.path.join(os.environ.get("FLOW_HOME", ""), "platforms", "asap7", "lib", "NLDM")
    with open(args.netlist) as handle:
        netlist = handle.read()
    failed = 0
    with tempfile.TemporaryDirectory() as folder:
        try:
            for lib in LIBRARIES:
                with gzip.open(os.path.join(lib_folder, "asap7sc7p5t_%s.lib.gz" % lib)) as packed:
                    with open(os.path.join(folder, lib + ".lib"), "wb") as handle:
                        handle.write(packed.read())
            for name in MODULES:
                text = module_text(netlist, name)
                flops, holds = prove(folder, name, text, 0)
                # With enable high the same claim must fail, or the proof says nothing.
                _, loads = prove(folder, name, text, 1)
                ok = holds and not loads
                failed += not ok
                print("%s %s: %d flops, hold with enable low %s, with enable high %s" % (
                    "ok  " if ok else "bad ", name, flops, "proved" if holds else "refuted",
                    "proved" if loads else "refuted"))
        except (OSError, RuntimeError) as error:
            print("FAIL hold_sat: %s" % error)
            return 1
    print("%s hold_sat: %d modules" % ("FAIL" if failed else "PASS", len(MODULES)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
