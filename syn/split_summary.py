#!/usr/bin/env python3
"""Print the worst setup slack, cells and macros of the default build from its two synthesis runs."""
import re
import sys
from pathlib import Path

# split folder (core, model, top and the crossing path check), then the number of cores
root = Path(sys.argv[1])
cores = int(sys.argv[2])


def counts(path):
    cells = None
    macros = models = 0
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] == "cells":
            cells = int(fields[0])
        elif len(fields) == 3 and cells is not None:
            number, name = int(fields[0]), fields[2]
            if name.startswith("fake"):
                macros += number
            elif name == "msw_core":
                models += number
    if cells is None:
        raise ValueError(f"no cell count in {path}")
    return cells, macros, models


def slack(path):
    return float(path.read_text().split()[0])


def model_line(path):
    for line in path.read_text().splitlines():
        match = re.match(r"core model: cell derate ([0-9.]+), worst setup slack (-?[0-9.]+) ps", line)
        if match:
            return float(match.group(1)), float(match.group(2))
    raise ValueError(f"no model result in {path}")


def crossing_line(path):
    for line in path.read_text().splitlines():
        match = re.match(r"crossing paths: worst setup slack (-?[0-9.]+) ps from (.*)", line)
        if match:
            return float(match.group(1)), match.group(2)
    raise ValueError(f"no crossing path in {path}")


try:
    core_cells, core_macros, _ = counts(root / "core" / "cells.txt")
    top_cells, top_macros, top_models = counts(root / "top" / "cells.txt")
    core_slack = slack(root / "core" / "slack.txt")
    top_slack = slack(root / "top" / "slack.txt")
    derate, model_slack = model_line(root / "model" / "model.log")
    crossing_slack, crossing_path = crossing_line(root / "check.log")
except (OSError, ValueError, IndexError) as error:
    print(f"split synthesis incomplete: {error}", file=sys.stderr)
    sys.exit(1)

# every core of the top must be the model, or its pins were not timed
if top_models != cores:
    print(f"the top holds {top_models} core models, not {cores}", file=sys.stderr)
    sys.exit(1)

cells = top_cells - top_models + cores * core_cells
macros = top_macros + cores * core_macros
worst = min(core_slack, top_slack)
print(f"core, one of {cores}: {core_slack:+.0f} ps, {core_cells:,} cells, {core_macros} macros")
print(f"core model, timing engine at a cell derate of {derate:.2f}: {model_slack:+.0f} ps")
print(f"top with {cores} core models: {top_slack:+.0f} ps, {top_cells - top_models:,} cells, {top_macros} macros")
print(f"worst path through a core pin, timing engine at the same derate: {crossing_slack:+.0f} ps from {crossing_path}")
print(f"default build: worst setup slack {worst:+.0f} ps, {cells:,} cells, {macros} macros")
if crossing_slack < 0:
    print("a path through a core pin misses the clock", file=sys.stderr)
sys.exit(0 if worst >= 0 and crossing_slack >= 0 else 1)
