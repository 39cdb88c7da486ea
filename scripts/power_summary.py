#!/usr/bin/env python3
"""Idle against loaded dynamic power from two OpenSTA report_power outputs."""
import re
import sys

GROUPS = ("Sequential", "Combinational", "Clock", "Macro", "Pad")


def read_report(path):
    """Internal, switching and leakage power of each group and the total, in watts."""
    rows = {}
    number = r"([-+0-9.eE]+)"
    pattern = re.compile(rf"^\s*(\w+)\s+{number}\s+{number}\s+{number}\s+{number}(?:\s+[0-9.]+%)?\s*$")
    with open(path) as report:
        for line in report:
            if "Error" in line:
                sys.exit(f"power: OpenSTA reported an error in {path}: {line.strip()}")
            match = pattern.match(line)
            if match and match.group(1) in GROUPS + ("Total",):
                rows[match.group(1)] = [float(value) for value in match.groups()[1:4]]
    missing = [name for name in GROUPS + ("Total",) if name not in rows]
    if missing:
        sys.exit(f"power: {path} has no row for {', '.join(missing)}")
    return rows


load = read_report(sys.argv[1])
idle = read_report(sys.argv[2])
print(f"{'group':<14}{'load dynamic mW':>17}{'idle dynamic mW':>17}{'load leakage mW':>17}")
for name in GROUPS + ("Total",):
    print(f"{name:<14}{1e3 * sum(load[name][:2]):>17.4f}{1e3 * sum(idle[name][:2]):>17.4f}"
          f"{1e3 * load[name][2]:>17.4f}")
load_dynamic = sum(load["Total"][:2])
idle_dynamic = sum(idle["Total"][:2])
if load_dynamic <= 0:
    sys.exit("power: no dynamic power in the load window")
ratio = idle_dynamic / load_dynamic
print(f"idle dynamic power is {100 * ratio:.2f}% of the power at 50% load (target at most 10%)")
sys.exit(0 if ratio <= 0.10 else 1)
