#!/usr/bin/env bash
# Maps a design to one ASAP7 netlist with its RAM macros, for gate-level simulation
#   syn/netlist.sh OUT TOP FILE-LIST
set -euo pipefail
out=${1:?usage: netlist.sh build-folder top file-list}
top=${2:?usage: netlist.sh build-folder top file-list}
list=${3:?usage: netlist.sh build-folder top file-list}
here=$(cd "$(dirname "$0")" && pwd)

[ -f "$list" ] || { echo "netlist: no file list $list"; exit 1; }
mkdir -p "$out"
rm -f "$out/$top.v" "$out/cells.txt"

# synth.sh maps every distinct module and joins them. The module cache is shared with make synth,
# and SYN_JOBS and SYN_MEMORY_GB bound the parallel Yosys runs.
SYN_TOP=$top SYN_FILES=$list SYN_MAP_ONLY=1 SYN_JOBS=${SYN_JOBS:-3} SYN_MEMORY_GB=${SYN_MEMORY_GB:-5} \
  "$here/synth.sh" "$out"
[ -s "$out/$top.v" ] || { echo "netlist: FAIL no netlist $out/$top.v"; exit 1; }

# Cell census
# Every instance must be an ASAP7 cell, a macro the wrappers use or a module of the netlist. A
# generic Yosys cell left unmapped would simulate as nothing.
python3 - "$out/$top.v" "$top" "$out/cells.txt" << 'PYTHON'
import collections
import re
import sys

netlist, top, report_file = sys.argv[1:]
body = collections.defaultdict(collections.Counter)
module = None
for line in open(netlist):
    start = re.match(r"module\s+(\S+)\s*\(", line)
    if start:
        module = start[1]
        continue
    if line.startswith("endmodule"):
        module = None
        continue
    instance = re.match(r"\s+(\S+)\s+(?:\\\S+|\S+)\s*\($", line.rstrip())
    if module and instance and instance[1] not in ("input", "output", "wire", "inout"):
        body[module][instance[1]] += 1


flat = {}


def flatten(name, seen=()):
    if name in flat:
        return flat[name]
    if name in seen:
        sys.exit(f"netlist: FAIL {name} instantiates itself")
    total = collections.Counter()
    for kind, count in body[name].items():
        if kind in body:
            for leaf, leaves in flatten(kind, seen + (name,)).items():
                total[leaf] += leaves * count
        else:
            total[kind] += count
    flat[name] = total
    return total


if top not in body:
    sys.exit(f"netlist: FAIL no module {top} in {netlist}")
leaves = flatten(top)
macros = re.compile(r"fakeram7_(256x256|64x256)|fakeregfile_(64x64|128x64)")
cells = sum(count for kind, count in leaves.items() if kind.endswith("_ASAP7_75t_R"))
unknown = {kind: count for kind, count in leaves.items()
           if not kind.endswith("_ASAP7_75t_R") and not macros.fullmatch(kind)}
with open(report_file, "w") as report:
    report.write(f"cells {cells}\n")
    for kind, count in sorted(leaves.items()):
        if macros.fullmatch(kind):
            report.write(f"{kind} {count}\n")
    for kind, count in sorted(unknown.items()):
        report.write(f"unknown {kind} {count}\n")
print("netlist: " + ", ".join(open(report_file).read().split("\n")[:-1]))
if unknown or not cells:
    sys.exit(f"netlist: FAIL unknown instances {unknown}")
PYTHON
