#!/usr/bin/env python3
"""Print worst and total negative slack and the worst paths of a make synth run."""
import re
import sys
from collections import OrderedDict
from pathlib import Path

SECTIONS = ("unclocked", "wns", "tns", "endpoints", "paths", "end")
SHOWN_GROUPS = 12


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
    for line in joined(lines):
        text = line.strip()
        m = re.match(r"^Startpoint: (\S+) \((.*)\)", text)
        if m:
            current = {"start": m.group(1), "start_kind": m.group(2), "lines": [line]}
            paths.append(current)
            continue
        if current is None:
            continue
        current["lines"].append(line)
        m = re.match(r"^Endpoint: (\S+) \((.*)\)", text)
        if m:
            current["end"] = m.group(1)
            current["end_kind"] = m.group(2)
        m = re.match(r"^(-?\d+(?:\.\d+)?)\s+slack \((VIOLATED|MET)\)", text)
        if m:
            current["slack"] = float(m.group(1))
            current = None
    for path in paths:
        if "end" not in path or "slack" not in path:
            fail(f"unparsed path from {path['start']}")
    return paths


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

    violations = [path for path in paths if path["slack"] < 0]
    print(f"cells (whole design, every instance counted): {cells}")
    print(f"area (cells and macros): {area:.0f} um2")
    print(f"WNS {wns:.0f} ps, TNS {tns:.0f} ps at 2604 ps, slow corner (worst slack {paths[0]['slack']:.0f} ps)")
    print(f"{len(violations)} of the {len(paths)} worst endpoints reported fail")

    groups = OrderedDict()
    for path in paths:
        key = (shape(path["start"], path["start_kind"]), shape(path["end"], path["end_kind"]))
        groups.setdefault(key, []).append(path)
    print(f"\nworst paths by kind (start -> end, worst slack, endpoints among the {len(paths)} reported)")
    for (start, end), members in list(groups.items())[:SHOWN_GROUPS]:
        print(f"  {members[0]['slack']:7.0f}  {start} -> {end}  ({len(members)})")

    print("\nworst path")
    print("\n".join(paths[0]["lines"]))


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit("usage: summary.py build-folder")
    main(sys.argv[1])
