#!/usr/bin/env python3
"""Scale the delays and setup times of a Liberty timing model by one factor."""
import re
import sys

# model in, model out, factor
source, target, factor = sys.argv[1], sys.argv[2], float(sys.argv[3])

# delay tables and setup checks grow by the factor; slews, hold checks and
# the zero clock tree arcs stay as written
timing_type = None
table = None
scaled = 0
lines = []
for line in open(source):
    stripped = line.strip()
    match = re.match(r"timing_type\s*:\s*(\w+)", stripped)
    if match:
        timing_type = match.group(1)
    match = re.match(r"(cell_rise|cell_fall|rise_constraint|fall_constraint|rise_transition|fall_transition)\s*\(", stripped)
    if match:
        table = match.group(1)
    if stripped.startswith("values(") and table is not None:
        delay = table.startswith("cell_") and timing_type in ("combinational", "rising_edge", "falling_edge")
        check = table.endswith("_constraint") and timing_type is not None and timing_type.startswith("setup_")
        if delay or check:
            numbers = re.search(r'"([^"]*)"', stripped).group(1)
            values = ",".join(f"{float(value) * factor:.5f}" for value in numbers.split(","))
            line = line.replace(numbers, values)
            scaled += 1
    if stripped.startswith("timing()") or stripped.startswith("timing ()"):
        timing_type = None
    lines.append(line)

if scaled == 0:
    print(f"{source}: no delay table found", file=sys.stderr)
    sys.exit(1)
with open(target, "w") as out:
    out.writelines(lines)
print(f"model scaled by {factor:.2f}: {scaled} tables")
