"""Prove a mutant row equivalent with a SymbiYosys miter of gold and gate.

This serves a module whose wide datapaths split into more eqy partitions than
can run in minutes. The RAM wrapper instances are cut out of both designs, and
every register of gate but the row's own takes gold's value, so the flattened
miter folds the logic the two designs share and k-induction proves the rest.
"""

import re
import subprocess
from pathlib import Path

RAMS = {
    "tf_ram_1r1w": ("(!{we} || ({wa} && {wd})) && (!{re} || {ra})",
                    {"we": "write_enable", "wa": "write_address", "wd": "write_data",
                     "re": "read_enable", "ra": "read_address"}),
    "tf_ram_1rw": ("(!{en} || {ad}) && (!({en} && {we}) || {wd})",
                   {"en": "enable", "we": "write_enable", "ad": "address",
                    "wd": "write_data"}),
}

STUBS = """(* blackbox *)
module tf_ram_1rw #(
    parameter WIDTH = 8,
    parameter DEPTH = 64,
    parameter ADDR_WIDTH = $clog2(DEPTH)
) (
    input                   clk,
    input                   rst_n,
    input                   enable,
    input                   write_enable,
    input  [ADDR_WIDTH-1:0] address,
    input  [     WIDTH-1:0] write_data,
    output [     WIDTH-1:0] read_data
);
endmodule

(* blackbox *)
module tf_ram_1r1w #(
    parameter WIDTH = 8,
    parameter DEPTH = 64,
    parameter ADDR_WIDTH = $clog2(DEPTH),
    parameter FORCE_MACRO = 0
) (
    input                   clk,
    input                   rst_n,
    input                   write_enable,
    input  [ADDR_WIDTH-1:0] write_address,
    input  [     WIDTH-1:0] write_data,
    input                   read_enable,
    input  [ADDR_WIDTH-1:0] read_address,
    output [     WIDTH-1:0] read_data
);
endmodule
"""


def read_sections(path):
    """Sections of proofs/ID.miter.

    [contract] holds Verilog that may drive dut_<input> in place of an input,
    from the inputs and from gold's registers (gold_<register>). [own] names
    one register of the row per line, and [invariants] holds immediate
    assertions over the gold_<register> and gate_<register> names. The
    optional [observe] names an output and its valid per line. Such an output
    is compared only while gold's valid is high, which suits a port whose every
    reader takes the payload only with its valid. A third field delays the
    valid by that many cycles through registers cleared by the reset, for a
    port read one or more cycles after a request. A delayed valid may also be
    an input, such as the request itself.
    """
    sections = {"contract": [], "own": [], "invariants": [], "observe": []}
    current = None
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"\[(\w+)\]\s*", line)
        if match:
            current = match.group(1)
            if current not in sections:
                raise SystemExit(f"FAIL prove: unknown section [{current}] in {path}")
        elif current is not None:
            sections[current].append(line)
        elif line.strip() and not line.startswith("#"):
            raise SystemExit(f"FAIL prove: text before the first section in {path}")
    return sections


def plain(name):
    return re.sub(r"\W", "_", name)


def escaped(name):
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else f"\\{name} "


def prepare(files, module, name, include, work, shared=None, own=None):
    """One design with its RAMs everted and its registers exposed.

    In gate every register named in shared is cut. Its value becomes an
    output, and its readers take the input <register>.i, which the miter ties
    to gold's register.
    """
    kept = [path for path in files if Path(path).stem not in RAMS]
    script = (f"read_slang +incdir+{include} {work / 'stubs.v'} {' '.join(kept)} --top {module}; "
              f"rename {module} {name}; hierarchy -top {name}; memory_map; opt_clean; "
              + "".join(f"tee -o {work / (name + '_' + ram + '.txt')} select -list {name}/t:{ram}; "
                        for ram in RAMS)
              + f"expose -evert {' '.join(f'{name}/t:{ram}' for ram in RAMS)}; "
              f"hierarchy -top {name}; opt_clean; ")
    if shared is None:
        script += f"expose -dff {name}; "
    else:
        (work / f"{name}_shared.sel").write_text("".join(f"{name}/{reg}\n" for reg in shared))
        (work / f"{name}_own.sel").write_text("".join(f"{name}/{reg}\n" for reg in own))
        script += (f"select -read {work / (name + '_shared.sel')}; expose -cut; select -clear; "
                   f"select -read {work / (name + '_own.sel')}; expose; select -clear; ")
    script += f"opt_clean; write_rtlil {work / (name + '.il')}"
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit(f"FAIL prove: yosys cannot prepare {name}\n{result.stderr[-2000:]}")
    ports = rtlil_ports(work / f"{name}.il", name)
    types = {}
    for ram in RAMS:
        for line in (work / f"{name}_{ram}.txt").read_text().split():
            if "/" in line:
                types[line.split("/", 1)[1]] = ram
    return ports, types


def rtlil_ports(path, module):
    """Ports of a module, read from the wire lines of its RTLIL. A JSON netlist
    of the same design is twice the size and took gigabytes to parse."""
    ports = {}
    inside = False
    with open(path) as rtlil:
        for line in rtlil:
            if not inside:
                inside = line.rstrip() == f"module \\{module}"
                continue
            if line.startswith("end"):
                break
            fields = line.split()
            if fields[:1] != ["wire"]:
                continue
            direction = next((field for field in fields if field in ("input", "output", "inout")),
                             None)
            if direction is not None:
                width = int(fields[fields.index("width") + 1]) if "width" in fields else 1
                ports[fields[-1].removeprefix("\\")] = (direction, width)
    if not ports:
        raise SystemExit(f"FAIL prove: no ports of {module} in {path}")
    return ports


def miter_text(module_ports, gold_ports, rams, sections):
    contract = "\n".join(sections["contract"])
    own = {line.strip() for line in sections["own"] if line.strip() and not line.startswith("#")}
    unknown = own - set(gold_ports)
    if unknown:
        raise SystemExit(f"FAIL prove: own registers not in the design: {' '.join(sorted(unknown))}")
    observed = {}
    delays = {}
    for line in sections["observe"]:
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if len(fields) not in (2, 3) or (len(fields) == 3 and not fields[2].isdigit()):
            raise SystemExit(f"FAIL prove: [observe] wants an output, its valid and "
                             f"an optional delay: {line}")
        observed[fields[0]] = fields[1]
        delays[fields[0]] = int(fields[2]) if len(fields) == 3 else 0
    for port, valid in observed.items():
        if module_ports.get(port, ("",))[0] != "output":
            raise SystemExit(f"FAIL prove: [observe] names {port}, which is no output")
        kinds = ("output", "input") if delays[port] else ("output",)
        if module_ports.get(valid, ("",))[0] not in kinds:
            raise SystemExit(f"FAIL prove: [observe] guards {port} with {valid}, "
                             f"which is no {' or '.join(kinds)}")
        if valid in observed:
            raise SystemExit(f"FAIL prove: [observe] guards {port} with {valid}, itself guarded")
    read_ports = {f"{cell}.read_data" for cell in rams}
    ram_ports = {port for port in gold_ports for cell in rams if port.startswith(cell + ".")}
    inputs = [port for port in module_ports if module_ports[port][0] == "input"]
    outputs = [port for port in module_ports if module_ports[port][0] == "output"]
    registers = [port for port in gold_ports if gold_ports[port][0] == "output"
                 and port not in module_ports and port not in ram_ports]

    lines = ["module tf_mutant_miter ("]
    declarations = [f"    input [{module_ports[port][1] - 1}:0] {port}" for port in inputs]
    declarations += [f"    input [{gold_ports[port][1] - 1}:0] ram_{plain(port)}"
                     for port in sorted(read_ports)]
    lines.append(",\n".join(declarations))
    lines += [");", "  reg started = 1'b0;", "  always @(posedge clk) started <= 1'b1;",
              "  wire dut_rst_n = rst_n & started;", ""]
    for port in gold_ports:
        if gold_ports[port][0] == "output":
            width = gold_ports[port][1]
            lines.append(f"  wire [{width - 1}:0] gold_{plain(port)};")
            lines.append(f"  wire [{width - 1}:0] gate_{plain(port)};")
    # the contract may read gold's registers, which gate shares
    lines.append("")
    lines.append(contract)
    lines.append("")
    driven = set(re.findall(r"\bdut_(\w+)", contract))
    # a delayed valid, as the reader registers it, cleared by the reset
    guards = {}
    for port, valid in observed.items():
        source = (f"gold_{plain(valid)}" if module_ports[valid][0] == "output"
                  else f"dut_{valid}" if valid in driven else valid)
        guards[port] = source
        for stage in range(1, delays[port] + 1):
            name = f"observe_{plain(port)}_{stage}"
            lines += [f"  reg {name};", "",
                      "  always @(posedge clk or negedge dut_rst_n) begin",
                      f"    if (!dut_rst_n) {name} <= 1'b0;",
                      f"    else {name} <= {guards[port]};",
                      "  end", ""]
            guards[port] = name
    for side in ("gold", "gate"):
        lines.append(f"  tf_{side} u_{side} (")
        connections = []
        names = list(gold_ports) + ([f"{port}.i" for port in registers if port not in own]
                                    if side == "gate" else [])
        for port in names:
            direction = gold_ports[port][0] if port in gold_ports else "input"
            if port.endswith(".i") and port not in gold_ports:
                value = f"gold_{plain(port[:-2])}"
            elif port == "rst_n":
                value = "dut_rst_n"
            elif port in read_ports:
                value = f"ram_{plain(port)}"
            elif direction == "input":
                value = f"dut_{port}" if port in driven else port
            else:
                value = f"{side}_{plain(port)}"
            connections.append(f"      .{escaped(port)}({value})")
        lines.append(",\n".join(connections))
        lines.append("  );")
    lines.append("")

    def same(port):
        return f"(gold_{plain(port)} == gate_{plain(port)})"

    # Registers start equal, as from one power-up state, except the row's own.
    lines.append("  always @* begin")
    lines.append("    if (!started) begin")
    for port in registers:
        if port not in own:
            lines.append(f"      assume {same(port)};")
    lines.append("    end else begin")
    for port in outputs:
        if port in observed:
            lines.append(f"      assert (!{guards[port]} || {same(port)});")
        else:
            lines.append(f"      assert {same(port)};")
    for cell, ram in sorted(rams.items()):
        rule, names = RAMS[ram]
        enables = [f"{cell}.{names[key]}" for key in ("we", "re", "en") if key in names]
        for port in enables:
            lines.append(f"      assert {same(port)};")
        guarded = rule.format(**{key: (f"gold_{plain(cell + '.' + value)}"
                                       if key in ("we", "re", "en")
                                       else same(f"{cell}.{value}"))
                                 for key, value in names.items()})
        lines.append(f"      assert ({guarded});")
    for port in registers:
        if port not in own:
            lines.append(f"      assert {same(port)};")
    lines.append("    end")
    lines.append("  end")
    lines.append("")
    lines += sections["invariants"]
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def prove(row_id, module, ports, gold_files, gate_files, include, settings, work, depth, timeout):
    """Returns True only if sby proves the miter. ports: (name, direction, width)."""
    (work / "stubs.v").write_text(STUBS)
    sections = read_sections(settings)
    gold_ports, rams = prepare(gold_files, module, "tf_gold", include, work)
    module_ports = {name: (direction, width) for name, direction, width in ports}
    ram_ports = {port for port in gold_ports for cell in rams if port.startswith(cell + ".")}
    registers = [port for port in gold_ports if gold_ports[port][0] == "output"
                 and port not in module_ports and port not in ram_ports]
    own = {line.strip() for line in sections["own"] if line.strip() and not line.startswith("#")}
    gate_ports, _ = prepare(gate_files, module, "tf_gate", include, work,
                            [port for port in registers if port not in own],
                            [port for port in registers if port in own])
    expected = dict(gold_ports)
    expected.update({f"{port}.i": ("input", gold_ports[port][1])
                     for port in registers if port not in own})
    if gate_ports != expected:
        raise SystemExit("FAIL prove: gold and gate expose different registers")
    (work / "miter.sv").write_text(miter_text(module_ports, gold_ports, rams, sections))
    (work / "miter.sby").write_text("\n".join([
        "[options]", "mode prove", f"depth {depth}", "",
        "[engines]", "smtbmc bitwuzla", "",
        "[script]", "read_rtlil tf_gold.il", "read_rtlil tf_gate.il",
        "read_verilog -formal miter.sv", "prep -flatten -top tf_mutant_miter", "",
        "[files]", str(work / "tf_gold.il"), str(work / "tf_gate.il"), str(work / "miter.sv"),
        ""]))
    try:
        result = subprocess.run(["sby", "-f", "-d", str(work / "sby"), str(work / "miter.sby")],
                                cwd=work, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        print(f"FAIL prove {row_id}: no result within {timeout} s (not a proof)")
        return False
    (work / "sby.log").write_text(result.stdout + result.stderr)
    for line in result.stdout.splitlines()[-6:]:
        print(line)
    status = (work / "sby" / "status").read_text().split() if (work / "sby" / "status").exists() else []
    return result.returncode == 0 and status[:1] == ["PASS"]
