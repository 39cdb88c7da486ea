#!/usr/bin/env python3
"""Sign-off figures of the layout units from the flow's reports."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
LINES = {
    "corner": re.compile(r"corner (\w+) setup (-?[\d.]+) hold (-?[\d.]+)$"),
    "nets": re.compile(r"nets (\d+) unrouted (\d+)$"),
    "cells": re.compile(r"cells (\d+) macros (\d+)$"),
    "area": re.compile(r"area cells ([\d.]+) macros ([\d.]+) die ([\d.]+)$"),
}


def read_unit(out, unit):
    base = ("asap7", unit, "base")
    corners_report = out.joinpath("reports", *base, "6_corners.rpt")
    route_metrics = out.joinpath("logs", *base, "5_2_route.json")
    for path in (corners_report, route_metrics):
        if not path.is_file():
            raise ValueError(f"missing {path}")

    figures = {"slack": {}}
    for line in corners_report.read_text().splitlines():
        if not line.strip():
            continue
        for kind, pattern in LINES.items():
            match = pattern.match(line)
            if match:
                break
        else:
            raise ValueError(f"{corners_report}: unparsed line '{line}'")
        values = match.groups()
        if kind == "corner":
            figures["slack"][values[0]] = (float(values[1]), float(values[2]))
        elif kind == "nets":
            figures["nets"], figures["unrouted"] = int(values[0]), int(values[1])
        elif kind == "cells":
            figures["cells"], figures["macros"] = int(values[0]), int(values[1])
        else:
            figures["cell_area"], figures["macro_area"], figures["die_area"] = map(float, values)
    missing = [c for c in CORNERS if c not in figures["slack"]]
    missing += [k for k in ("nets", "cells", "cell_area") if k not in figures]
    if missing:
        raise ValueError(f"{corners_report}: no figure for {', '.join(missing)}")

    metrics = json.loads(route_metrics.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ValueError(f"{route_metrics}: no {key}")
    figures["drc"] = int(metrics[key])
    return figures


def run_times(out):
    times = {}
    runs = out / "runs.txt"
    if runs.is_file():
        for line in runs.read_text().splitlines():
            unit, status, seconds = line.split()
            times[unit] = (int(status), int(seconds))
    return times


def main():
    out = Path(sys.argv[1])
    units = sys.argv[2:]
    times = run_times(out)
    failed = []
    header = ("unit", "cells", "macros", "area um2", "nets", "unrouted", "drc",
              "WC setup", "WC hold", "BC setup", "BC hold", "minutes")
    print(("{:<14}" + "{:>10}" * (len(header) - 1)).format(*header))
    for unit in units:
        status, seconds = times.get(unit, (None, None))
        try:
            figures = read_unit(out, unit)
        except ValueError as error:
            print(f"{unit:<14}no figures: {error}")
            failed.append(unit)
            continue
        slack = [s for c in CORNERS for s in figures["slack"][c]]
        minutes = f"{seconds / 60:.0f}" if seconds is not None else "-"
        row = (unit, figures["cells"], figures["macros"],
               f"{figures['cell_area'] + figures['macro_area']:.0f}", figures["nets"],
               figures["unrouted"], figures["drc"], *[f"{s:.0f}" for s in slack], minutes)
        print(("{:<14}" + "{:>10}" * (len(row) - 1)).format(*row))
        if status not in (0, None) or figures["unrouted"] or figures["drc"] or min(slack) < 0:
            failed.append(unit)
    if failed:
        print(f"pnr: failed: {' '.join(failed)}")
        return 1
    print("pnr: every unit routed, no DRC violation, no negative slack")
    return 0


if __name__ == "__main__":
    sys.exit(main())
