#!/usr/bin/env python3
"""Print the worst setup slack, cells and macros of the default build from its split synthesis."""
import re
import sys
from pathlib import Path

# split folder (core, model and top), then the number of cores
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


def estimate(path):
    return float(path.read_text().split()[0])


def timing(path, label):
    pattern = re.compile(rf"{re.escape(label)}: worst setup slack (-?[0-9.]+) ps from (.*)")
    for line in path.read_text().splitlines():
        match = pattern.match(line)
        if match:
            return float(match.group(1)), match.group(2)
    raise ValueError(f"no line '{label}' in {path}")


def port_slack(path):
    slacks = {}
    for line in path.read_text().splitlines():
        name, value = line.split()
        slacks[name] = None if value == "none" else float(value)
    if not slacks:
        raise ValueError(f"no port in {path}")
    return slacks


# model slack less netlist slack at every port bit that both time
def model_fit(netlist, model):
    if netlist.keys() != model.keys():
        raise ValueError("the model and the core's netlist differ in their port bits")
    untimed = [name for name in netlist if (netlist[name] is None) != (model[name] is None)]
    if untimed:
        raise ValueError(f"{len(untimed)} port bits timed on one side only, first {untimed[0]}")
    return sorted((model[name] - netlist[name], name) for name in netlist if netlist[name] is not None)


try:
    fit = model_fit(port_slack(root / "model" / "netlist_ports.txt"), port_slack(root / "model" / "model_ports.txt"))
    core_cells, core_macros, _ = counts(root / "core" / "cells.txt")
    top_cells, top_macros, top_models = counts(root / "top" / "cells.txt")
    core_estimate = estimate(root / "core" / "slack.txt")
    top_estimate = estimate(root / "top" / "slack.txt")
    core_budget, core_budget_path = timing(root / "model" / "timing.log", "core timing, port budgets")
    core_slack, core_path = timing(root / "model" / "timing.log", "core timing, internal")
    top_slack, top_path = timing(root / "top" / "timing.log", "top timing, all paths")
    crossing_slack, crossing_path = timing(root / "top" / "timing.log", "top timing, through a core pin")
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
print(f"core, one of {cores}: {core_cells:,} cells, {core_macros} macros")
print(f"  timing engine, internal paths: {core_slack:+.0f} ps from {core_path}")
print(f"  timing engine, with the port budgets: {core_budget:+.0f} ps from {core_budget_path}")
print(f"  synthesis estimate, with the port budgets: {core_estimate:+.0f} ps")
same = sum(1 for difference, _ in fit if abs(difference) < 0.1)
print(f"  model against the netlist at {len(fit)} port bits: {same} within 0.1 ps, "
      f"from {fit[0][0]:+.1f} ps ({fit[0][1]}) to {fit[-1][0]:+.1f} ps ({fit[-1][1]})")
print(f"top with {cores} core models: {top_cells - top_models:,} cells, {top_macros} macros")
print(f"  timing engine, all paths: {top_slack:+.0f} ps from {top_path}")
print(f"  timing engine, through a core pin: {crossing_slack:+.0f} ps from {crossing_path}")
print(f"  synthesis estimate: {top_estimate:+.0f} ps")
print(f"default build, timing engine: worst setup slack {worst:+.0f} ps, {cells:,} cells, {macros} macros")

failed = False
if worst < 0:
    print("a path of the default build misses the clock", file=sys.stderr)
    failed = True
if min(core_estimate, top_estimate) < 0:
    print("a synthesis estimate misses the clock", file=sys.stderr)
    failed = True
sys.exit(1 if failed else 0)
