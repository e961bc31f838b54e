#!/usr/bin/env python3
"""Fail a layout run on a missing report, an unparsed line or any violation."""
import json
import re
import sys
from pathlib import Path

work = Path(sys.argv[1])
config = Path(sys.argv[2])
problems = []


def config_value(name):
    match = re.search(rf"^export {name} *= *(.*)$", config.read_text(), re.M)
    return match.group(1).split() if match else []


nickname = config_value("DESIGN_NICKNAME") or config_value("DESIGN_NAME")
base = f"asap7/{nickname[0]}/base"
reports = work / "reports" / base
logs = work / "logs" / base
needed = {
    "signoff": reports / "6_signoff.rpt",
    "route drc": reports / "5_route_drc.rpt",
    "route metrics": logs / "5_2_route.json",
    "final metrics": logs / "6_report.json",
    "netlist": work / "synth" / "netlist.v",
    "final gds": work / "results" / base / "6_final.gds",
}
for name, path in needed.items():
    if not path.is_file():
        problems.append(f"missing {name} report {path}")
if problems:
    print("\n".join(problems))
    sys.exit(1)

# worst slack of each corner and delay, then the routed nets
slack = {}
nets = {}
key = None
for number, line in enumerate(needed["signoff"].read_text().splitlines(), 1):
    line = line.strip()
    if not line or re.fullmatch(r"-+", line) or re.fullmatch(r"Group\s+Slack", line):
        continue
    if match := re.fullmatch(r"corner (\w+) (max|min)", line):
        key = (match.group(1), match.group(2))
        continue
    if key and (match := re.fullmatch(r"(\S+)\s+(-?\d+(?:\.\d+)?)", line)):
        slack.setdefault(key, []).append(float(match.group(2)))
        continue
    if match := re.fullmatch(r"(signal|unrouted) nets (\d+)", line):
        nets[match.group(1)] = int(match.group(2))
        continue
    problems.append(f"unparsed line {number} of {needed['signoff'].name}: {line}")

corners = config_value("CORNERS")
if not corners:
    problems.append("no CORNERS in the config")
for corner in corners:
    for delay, check in (("max", "setup"), ("min", "hold")):
        values = slack.get((corner, delay))
        if not values:
            problems.append(f"no {check} slack at corner {corner}")
        elif min(values) < 0:
            problems.append(f"{check} slack {min(values):.2f} ps at corner {corner}")
if "signal" not in nets or "unrouted" not in nets:
    problems.append("no count of routed nets")
elif nets["unrouted"]:
    problems.append(f"{nets['unrouted']} of {nets['signal']} nets unrouted")

# router violations
drc_lines = [l for l in needed["route drc"].read_text().splitlines() if l.strip()]
if drc_lines:
    problems.append(f"route DRC report has {len(drc_lines)} lines")
route = json.loads(needed["route metrics"].read_text())
for name in ("detailedroute__route__drc_errors", "detailedroute__antenna__violating__nets"):
    if name not in route:
        problems.append(f"no {name} in the route metrics")
    elif route[name]:
        problems.append(f"{name} is {route[name]}")

# every macro in the netlist has its LEF and Liberty in the config
used = set(re.findall(r"^\s*(fake\w+)\s", needed["netlist"].read_text(), re.M))
listed = set(config_value("UNIT_MACROS"))
for macro in sorted(used - listed):
    problems.append(f"macro {macro} in the netlist is not in UNIT_MACROS")
for macro in sorted(listed - used):
    problems.append(f"macro {macro} in UNIT_MACROS is not in the netlist")

final = json.loads(needed["final metrics"].read_text())
summary = [f"{work.name}: {final.get('finish__design__instance__count', '?')} instances",
           f"area {final.get('finish__design__instance__area', '?')} um2",
           f"{len(used)} macro types"]
for corner in corners:
    for delay, check in (("max", "setup"), ("min", "hold")):
        if slack.get((corner, delay)):
            summary.append(f"{check} {corner} {min(slack[(corner, delay)]):+.2f} ps")
print(", ".join(summary))
if problems:
    print("\n".join(problems))
    sys.exit(1)
print(f"{work.name}: routed, no router violation, no negative slack")
