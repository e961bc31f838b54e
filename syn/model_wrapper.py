#!/usr/bin/env python3
"""Write a module msw_core_fit with the ports of the core's netlist and one msw_core inside."""
import re
import sys

netlist, target = sys.argv[1], sys.argv[2]

text = open(netlist).read()
match = re.search(r"^module msw_core\((.*?)\);", text, re.S | re.M)
if match is None:
    print(f"{netlist}: no module msw_core", file=sys.stderr)
    sys.exit(1)

# port declarations follow the header, before the first wire or cell
declarations = []
names = []
for line in text[match.end():].splitlines():
    port = re.match(r"\s*(input|output)\s*(\[[^\]]*\])?\s*(\\\S+ |\S+?)\s*;", line)
    if port:
        declarations.append(line)
        names.append(port.group(3).strip())
    elif line.strip():
        break
header_names = [name.strip() for name in match.group(1).split(",")]
if sorted(header_names) != sorted(names):
    print(f"{netlist}: {len(header_names)} ports in the header, {len(names)} declared", file=sys.stderr)
    sys.exit(1)


# an escaped name ends at a space
def spaced(name):
    return name + " " if name.startswith("\\") else name


connections = ",\n".join(f"      .{spaced(name)}({spaced(name)})" for name in names)
with open(target, "w") as out:
    out.write(f"module msw_core_fit ({', '.join(spaced(name) for name in names)});\n")
    out.write("\n".join(declarations) + "\n")
    out.write(f"  msw_core u_core (\n{connections}\n  );\nendmodule\n")
print(f"model wrapper: {len(names)} ports")
