#!/usr/bin/env python3
"""Print worst and total negative slack and the worst paths of a make synth run."""
import math
import re
import sys
from collections import OrderedDict
from pathlib import Path

SECTIONS = ("unclocked", "wns", "tns", "counts", "kinds", "paths", "end")
SHOWN_GROUPS = 15
# A net with more loads than abc's buffer trees leave (about ten) that enters another module was
# not buffered, because abc maps each module alone. We estimate such a net at one buffered
# stage of this many ps per factor of ten in fanout.
WIDE_FANOUT = 16
BUFFERED_STAGE = 50


def fail(message):
    sys.exit(f"synth: FAIL {message}")


def sections_of(report):
    found = OrderedDict()
    current = None
    for line in report.read_text().splitlines():
        if line.startswith("== "):
            current = line[3:].strip()
            found[current] = []
        elif current is not None:
            found[current].append(line)
    for name in SECTIONS:
        if name not in found:
            fail(f"section '{name}' missing from {report}")
    return found


def count_value(lines, name):
    for line in lines:
        m = re.match(rf"^{name}\s+(\d+)\s*$", line.strip())
        if m:
            return int(m.group(1))
    fail(f"no '{name}' figure in the counts section")


def unit_of(name, pin=True):
    """Module instance holding a cell pin, or a flop or endpoint kind, with indices starred."""
    if pin and "/" in name:
        name = re.sub(r"/[^/\[\]]+$", "", name)
    return re.sub(r"\[\d+\]", "[*]", "/".join(name.split("/")[:-1])) or "(top)"


def kinds_of(lines):
    kinds = {}
    for line in lines:
        m = re.match(r"^(-?\d+) (\d+) (\S+)$", line.strip())
        if not m:
            fail(f"unparsed kind line: {line.strip()}")
        kinds[m.group(3)] = (int(m.group(1)), int(m.group(2)))
    if not kinds:
        fail("no endpoint in the kinds section")
    return kinds


def slack_value(lines, name):
    for line in lines:
        m = re.match(rf"^{name}\s+max\s+(-?\d+(?:\.\d+)?)\s*$", line.strip())
        if m:
            return float(m.group(1))
    fail(f"no '{name} max' figure in the {name} section")


def shape(name, kind):
    """Register or port with its indices and cell suffix removed, so the bits of one register count once."""
    where = name if "port" in kind else re.sub(r"_[A-Za-z0-9]+x\d+(?:p\d+)?_ASAP7.*$", "", name)
    return re.sub(r"\[\d+\]", "[*]", where)


def joined(lines):
    """OpenSTA wraps a start or end point with a long name onto a second line."""
    result = []
    for line in lines:
        if result and re.match(r"^\s+\(", line) and re.match(r"^(Startpoint|Endpoint): \S+$", result[-1].strip()):
            result[-1] = result[-1].rstrip() + " " + line.strip()
        else:
            result.append(line)
    return result


def paths_of(lines):
    paths = []
    current = None
    kind = None
    for line in joined(lines):
        text = line.strip()
        m = re.match(r"^kind (\S+)$", text)
        if m:
            if kind is not None:
                fail(f"no path reported to {kind}")
            kind = m.group(1)
            continue
        m = re.match(r"^Startpoint: (\S+) \((.*)\)", text)
        if m:
            if kind is None:
                fail(f"path from {m.group(1)} without its endpoint kind")
            current = {"kind": kind, "start": m.group(1), "start_kind": m.group(2), "lines": [line]}
            paths.append(current)
            kind = None
            continue
        if current is None:
            continue
        current["lines"].append(line)
        m = re.match(r"^(?:(\d+)\s+)?(-?\d+)\s+-?\d+\s+[v^]\s+(\S+)\s+\(", text)
        if m and "slack" not in current:
            current.setdefault("stages", []).append((int(m.group(1) or 0), int(m.group(2)), m.group(3)))
        m = re.match(r"^Endpoint: (\S+) \((.*)\)", text)
        if m:
            current["end"] = m.group(1)
            current["end_kind"] = m.group(2)
        m = re.match(r"^(-?\d+(?:\.\d+)?)\s+slack \((VIOLATED|MET)\)", text)
        if m:
            current["slack"] = float(m.group(1))
            current = None
    if kind is not None:
        fail(f"no path reported to {kind}")
    for path in paths:
        if "end" not in path or "slack" not in path or not path.get("stages"):
            fail(f"unparsed path from {path['start']}")
    return paths


def fanout_excess(path):
    """Delay above a buffered estimate on wide nets that leave the driving module."""
    excess = 0
    stages = path["stages"]
    for (fanout, delay, pin), (_, _, load) in zip(stages, stages[1:]):
        if fanout >= WIDE_FANOUT and unit_of(pin) != unit_of(load):
            excess += max(0, delay - BUFFERED_STAGE * math.ceil(math.log10(fanout)))
    return excess


def main(out):
    out = Path(out)
    report = out / "timing.rpt"
    stat = out / "synth_stat.txt"
    for needed in (report, stat):
        if not needed.is_file() or needed.stat().st_size == 0:
            fail(f"{needed} missing or empty")

    found = sections_of(report)
    # A flop without a clock is never timed, so its paths would be missing from the figures
    unclocked = [line.strip() for line in found["unclocked"] if line.strip()]
    if unclocked:
        fail(f"registers without a clock, first: {unclocked[0]}")
    wns = slack_value(found["wns"], "wns")
    tns = slack_value(found["tns"], "tns")
    endpoints = count_value(found["counts"], "endpoints")
    failing = count_value(found["counts"], "failing")
    kinds = kinds_of(found["kinds"])
    if sum(count for _, count in kinds.values()) != failing:
        fail("the failing counts of the endpoint kinds do not add up to OpenSTA's count")
    paths = paths_of(found["paths"])
    if not paths:
        fail("no timed path in the paths section")
    # A hierarchical design ends with the totals of the whole hierarchy
    text = stat.read_text()
    if "=== design hierarchy ===" in text:
        text = text.split("=== design hierarchy ===", 1)[1]
    cells = None
    area = None
    for line in text.splitlines():
        m = re.match(r"^\s*(\d+)\s+(?:[\d.Ee+-]+\s+)?cells\s*$", line)
        if m:
            cells = int(m.group(1))
        m = re.match(r"^\s*Chip area for (?:top )?module .*: ([\d.]+)\s*$", line)
        if m:
            area = float(m.group(1))
    if cells is None:
        fail(f"no cell count in {stat}")
    if area is None:
        fail(f"no chip area in {stat}")

    # OpenSTA goes on after a missing cell or module, so its log is checked too
    log = out / "sta.log"
    if not log.is_file():
        fail(f"{log} missing")
    for line in log.read_text().splitlines():
        if line.startswith("Error") or re.search(r"not found|unknown|unlinked|undefined", line, re.I):
            fail(f"OpenSTA reported: {line.strip()}")

    print(f"cells (whole design, every instance counted): {cells}")
    print(f"area (cells and macros): {area:.0f} um2")
    print(f"WNS {wns:.0f} ps, TNS {tns:.0f} ps at 2604 ps, slow corner")
    failing_kinds = {kind: value for kind, value in kinds.items() if value[1] > 0}
    print(f"{failing} of {endpoints} timing endpoints fail, in {len(failing_kinds)} of {len(kinds)} register and "
          "port kinds (a kind is one register or bus, every bit and instance index counted together)")

    units = {}
    for kind, (slack, count) in failing_kinds.items():
        worst, total = units.get(unit_of(kind, pin=False), (slack, 0))
        units[unit_of(kind, pin=False)] = (min(worst, slack), total + count)
    print("\nfailing endpoints by the module instance they end in (worst slack, failing endpoints)")
    for unit, (slack, count) in sorted(units.items(), key=lambda item: item[1][0]):
        print(f"  {slack:7.0f}  {unit}  ({count})")

    # A failing kind whose worst path would pass with its cross-module fanout buffered is counted apart
    failing_paths = [path for path in paths if path["slack"] < 0]
    fanout_only = [path for path in failing_paths if path["slack"] + fanout_excess(path) >= 0]
    print(f"\n{len(fanout_only)} of the {len(failing_paths)} failing kinds reported "
          f"({sum(kinds[path['kind']][1] for path in fanout_only)} endpoints) fail only by unbuffered fanout into "
          f"other modules (more than {WIDE_FANOUT} loads, estimated at {BUFFERED_STAGE} ps per factor of ten)")

    print(f"\nworst path of the {SHOWN_GROUPS} worst kinds (slack, slack with cross-module fanout buffered, "
          "start -> end kind, failing endpoints of the kind)")
    for path in paths[:SHOWN_GROUPS]:
        start = shape(path["start"], path["start_kind"])
        print(f"  {path['slack']:7.0f} {path['slack'] + fanout_excess(path):7.0f}  {start} -> {path['kind']}  "
              f"({kinds[path['kind']][1]})")

    print("\nworst path")
    print("\n".join(paths[0]["lines"]))


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit("usage: summary.py build-folder")
    main(sys.argv[1])
