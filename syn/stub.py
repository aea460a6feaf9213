#!/usr/bin/env python3
"""Print an empty module with the ports of one module of a Yosys netlist."""

import re
import sys
from pathlib import Path

netlist = Path(sys.argv[1]).read_text()
name = sys.argv[2]

start = re.search(rf"^module {re.escape(name)}\s*\(", netlist, re.MULTILINE)
if not start:
    sys.exit(f"{sys.argv[1]}: module {name} not found")
end = netlist.find("\nendmodule", start.start())
if end < 0:
    sys.exit(f"{sys.argv[1]}: module {name} has no end")
body = netlist[start.start():end]
header_end = body.find(");")
if header_end < 0:
    sys.exit(f"{sys.argv[1]}: module {name} has no port list")

print(body[:header_end + 2])
ports = [line for line in body[header_end + 2:].splitlines()
         if re.match(r"\s*(input|output|inout)\b", line)]
if not ports:
    sys.exit(f"{sys.argv[1]}: module {name} declares no ports")
print("\n".join(ports))
print("endmodule")
