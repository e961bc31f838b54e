#!/usr/bin/env python3
"""Print the cells, register bits and macros of each unit from synthesis cell counts."""
import re
import sys
from pathlib import Path

# folder of cell counts, build:label pairs, then unit:label pairs in table order
root = Path(sys.argv[1])
builds = [entry.split(":", 1) for entry in sys.argv[2].split(",")]
units = [entry.split(":", 1) for entry in sys.argv[3:]]
failed = False


def counts(path):
    cells = registers = macros = None
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] == "cells":
            cells = int(fields[0])
            registers = macros = 0
        elif len(fields) == 3 and cells is not None:
            number, name = int(fields[0]), fields[2]
            if name.startswith("fake"):
                macros += number
            elif re.match(r"(DFF|DHL|DLL|SDF|ASYNC_DFF)", name):
                registers += number
    if cells is None:
        raise ValueError(f"no cell count in {path}")
    return cells, registers, macros


print(".. list-table:: Cells, register bits and macros per unit")
print("   :header-rows: 1")
print("   :widths: " + " ".join(["28"] + ["12 12 10"] * len(builds)) + "\n")
print("   * - Unit")
for _, label in builds:
    print(f"     - Cells, {label}\n     - Register bits, {label}\n     - Macros, {label}")
for unit, label in units:
    print(f"   * - {label}")
    for build, _ in builds:
        path = root / build / unit / "cells.txt"
        try:
            row = counts(path)
        except (OSError, ValueError) as error:
            print(f"{path}: {error}", file=sys.stderr)
            failed = True
            row = ("not run",) * 3
        for value in row:
            print(f"     - {value:,}" if isinstance(value, int) else f"     - {value}")
sys.exit(1 if failed else 0)
