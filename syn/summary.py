#!/usr/bin/env python3
"""Print the repair counts, worst and total negative slack and the worst paths of a make synth run."""
import re
import sys
from collections import OrderedDict
from pathlib import Path

SECTIONS = ("repair", "unclocked", "wns", "tns", "counts", "kinds", "paths", "through", "end")
SHOWN_PAIRS = 20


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


def repair_counts(lines):
    counts = {}
    for line in lines:
        m = re.match(r"^(\w+) (\d+) (\d+)$", line.strip())
        if m:
            counts[m.group(1)] = (int(m.group(2)), int(m.group(3)))
    for name in ("cells", "area_um2", "slew_violations", "cap_violations"):
        if name not in counts:
            fail(f"no '{name}' figure in the repair section")
    return counts


def slack_value(lines, name):
    for line in lines:
        m = re.match(rf"^{name}\s+max\s+(-?\d+(?:\.\d+)?)\s*$", line.strip())
        if m:
            return float(m.group(1))
    fail(f"no '{name} max' figure in the {name} section")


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


def module_of(point, kind):
    """Port bus, or module instance holding a register, with indices starred."""
    if "port" in kind:
        return "pin " + re.sub(r"\[\d+\]", "", point)
    return re.sub(r"\[\d+\]", "[*]", "/".join(point.split("/")[:-1])) or "(top)"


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
            current = {"kind": kind, "start": module_of(m.group(1), m.group(2)), "lines": [line]}
            paths.append(current)
            kind = None
            continue
        if current is None:
            continue
        current["lines"].append(line)
        m = re.match(r"^Endpoint: (\S+) \((.*)\)", text)
        if m:
            current["end"] = module_of(m.group(1), m.group(2))
        m = re.match(r"^(-?\d+(?:\.\d+)?)\s+slack \((VIOLATED|MET)\)", text)
        if m:
            current["slack"] = float(m.group(1))
            current = None
    if kind is not None:
        fail(f"no path reported to {kind}")
    for path in paths:
        if "end" not in path or "slack" not in path:
            fail(f"unparsed path from {path['start']}")
    return paths


def main(out):
    out = Path(out)
    report = out / "timing.rpt"
    log = out / "timing.log"
    for needed in (report, log):
        if not needed.is_file() or needed.stat().st_size == 0:
            fail(f"{needed} missing or empty")

    # OpenROAD goes on after a missing cell or module, so its log is checked too
    for line in log.read_text().splitlines():
        if line.startswith("[ERROR") or re.search(r"not found|unknown|unlinked|undefined", line, re.I):
            fail(f"OpenROAD reported: {line.strip()}")

    found = sections_of(report)
    repair = repair_counts(found["repair"])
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

    cells_before, cells_after = repair["cells"]
    print(f"cells {cells_before} from Yosys, {cells_after} after ties and repair_design (every instance counted)")
    print("area {} um2 from Yosys, {} um2 after repair (cells and macros)".format(*repair["area_um2"]))
    for name in ("slew", "cap"):
        before, after = repair[f"{name}_violations"]
        print(f"max {name} violations {before} before repair, {after} after")
    print(f"WNS {wns:.0f} ps, TNS {tns:.0f} ps at 2604 ps, slow corner")
    print(f"{failing} of {endpoints} timing endpoints fail, in {sum(1 for _, n in kinds.values() if n)} of "
          f"{len(kinds)} register and port kinds (a kind is one register or bus, every bit and index counted)")

    # Worst path of each reported kind, grouped by the modules it starts and ends in
    pairs = {}
    for path in paths:
        key = (path["start"], path["end"])
        slack, count, kinds_failing = pairs.get(key, (path["slack"], 0, 0))
        pairs[key] = (min(slack, path["slack"]), count + kinds[path["kind"]][1], kinds_failing + 1)
    print(f"\nworst paths by start and end module, from the {len(paths)} worst kinds "
          "(worst slack, failing endpoints of those kinds)")
    for (start, end), (slack, count, _) in sorted(pairs.items(), key=lambda item: item[1][0])[:SHOWN_PAIRS]:
        print(f"  {slack:7.0f}  {start} -> {end}  ({count})")

    through = []
    for line in found["through"]:
        m = re.match(r"^(-?\d+) (\S+) (\S+)$", line.strip())
        if not m:
            fail(f"unparsed input-to-output line: {line.strip()}")
        through.append((int(m.group(1)), m.group(2), m.group(3)))
    print(f"\n{len(through)} pairs of input and output buses joined by a combinational path (worst slack)")
    for slack, source, target in sorted(through):
        print(f"  {slack:7d}  {source} -> {target}")

    print("\nworst path")
    print("\n".join(paths[0]["lines"]))


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit("usage: summary.py build-folder")
    main(sys.argv[1])
