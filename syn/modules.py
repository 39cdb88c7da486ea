#!/usr/bin/env python3
"""Maps and repairs each distinct module of a hierarchical design on its own, in parallel and cached."""
import hashlib
import inspect
import os
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

HERE = Path(__file__).resolve().parent
CELL = re.compile(r"^(\s*cell )(\S+)( .*)$")
PORT_WIRE = re.compile(r"^(  wire .*\b(?:input|output|inout) )(\d+)( .*)$")
AUTO_NAME = re.compile(r"\$[^\s$\"]*\$[^\s\"]+")
CANONICAL = re.compile(r"\bm([0-9a-f]{20})\b")
INSTANCE = re.compile(r"^\s+(\S+) (\\\S+|\S+)\s*\(")


def fail(message):
    sys.exit(f"synth: FAIL {message}")


def digest(*parts):
    hasher = hashlib.sha256()
    for part in parts:
        hasher.update(part.encode() if isinstance(part, str) else part)
        hasher.update(b"\0")
    return hasher.hexdigest()[:20]


def tool_version(command):
    return subprocess.run(command, capture_output=True, text=True).stdout.strip()


# Job pool

def resident_mb(pid):
    """Resident memory of a process and its descendants."""
    total = 0
    pending = [str(pid)]
    while pending:
        current = pending.pop()
        try:
            for line in open(f"/proc/{current}/status"):
                if line.startswith("VmRSS:"):
                    total += int(line.split()[1])
            for task in os.listdir(f"/proc/{current}/task"):
                pending += open(f"/proc/{current}/task/{task}/children").read().split()
        except OSError:
            pass
    return total / 1024


def run_jobs(jobs, workers, memory_mb, finish):
    """Runs {name: (command, env, folder, estimate_mb, depends)}, calls finish(name, seconds, peak_mb).

    A job starts once the jobs it depends on are done, while the running jobs' memory estimates fit the
    budget. One job always runs, however large. Of the ready jobs, the one with the largest job above
    it goes first, so a small child does not hold back a large parent.
    """
    rank = {name: job[3] for name, job in jobs.items()}
    changed = True
    while changed:
        changed = False
        for name, job in jobs.items():
            for child in job[4]:
                if rank[child] < rank[name]:
                    rank[child] = rank[name]
                    changed = True
    waiting = dict(jobs)
    running = {}
    done = {}
    peak = defaultdict(float)
    peak_total = 0.0
    started = time.time()
    while waiting or running:
        ready = sorted((name for name, job in waiting.items() if all(d in done for d in job[4])),
                       key=lambda name: (-rank[name], -waiting[name][3]))
        for name in ready:
            command, env, folder, estimate, _ = waiting[name]
            in_use = sum(job[3] for job in running.values())
            if len(running) >= workers or (running and in_use + estimate > memory_mb):
                break
            log = open(folder / "run.log", "w")
            process = subprocess.Popen(command, env=env, cwd=folder, stdout=log, stderr=subprocess.STDOUT)
            running[name] = (process, log, time.time(), estimate)
            del waiting[name]
        if waiting and not running:
            fail(f"jobs wait on each other: {', '.join(sorted(waiting))}")
        time.sleep(0.5)
        in_use = 0.0
        for name, entry in running.items():
            memory = resident_mb(entry[0].pid)
            peak[name] = max(peak[name], memory)
            in_use += memory
        peak_total = max(peak_total, in_use)
        for name, (process, log, start, _) in list(running.items()):
            if process.poll() is None:
                continue
            log.close()
            del running[name]
            if process.returncode != 0:
                for other, entry in running.items():
                    entry[0].kill()
                tail = (jobs[name][2] / "run.log").read_text().splitlines()[-15:]
                fail(f"{name} stopped with code {process.returncode}:\n" + "\n".join(tail))
            done[name] = time.time() - start
            finish(name, done[name], peak[name])
    if jobs:
        print(f"synth: {len(jobs)} jobs in {time.time() - started:.0f} s, at most {peak_total / 1024:.1f} GB together")
    return done


def store(folder, target, note):
    """Moves a finished job into the cache, unless a run beside this one has stored it already."""
    (folder / "done").write_text(note + "\n")
    if not (target / "done").is_file():
        shutil.rmtree(target, ignore_errors=True)
        try:
            folder.rename(target)
            return
        except OSError:
            if not (target / "done").is_file():
                raise
    shutil.rmtree(folder)


# RTLIL after dedup.py

def read_rtlil(path):
    header, modules, blackboxes = [], {}, set()
    current, pending = None, []
    with open(path) as source:
        for line in source:
            if current is None:
                if line.startswith("module "):
                    current = line.split()[1]
                    modules[current] = [line]
                    if any(a.startswith("attribute \\blackbox ") for a in pending):
                        blackboxes.add(current)
                    pending = []
                elif line.startswith("attribute "):
                    pending.append(line)
                elif not line.startswith("autoidx"):
                    header.append(line)
            else:
                modules[current].append(line)
                if line.rstrip() == "end":
                    current = None
    if current is not None or not modules:
        fail(f"unterminated or empty RTLIL in {path}")
    return header, modules, blackboxes


def children_first(top, children):
    order, seen = [], set()
    stack = [(top, iter(sorted(children[top])))]
    seen.add(top)
    while stack:
        node, pending = stack[-1]
        child = next(pending, None)
        if child is None:
            stack.pop()
            order.append(node)
        elif child not in seen:
            seen.add(child)
            stack.append((child, iter(sorted(children[child]))))
    return order


def instance_counts(out, top):
    """Flat number of instances of every module under top, from the instance list of the netlist."""
    children = defaultdict(list)
    for line in (out / "instances.txt").read_text().splitlines():
        module, child, _ = line.split()
        children[module].append(child)
    counts = defaultdict(int)
    counts[top] = 1
    for module in reversed(children_first(top, defaultdict(set, {m: set(c) for m, c in children.items()}))):
        for child in children[module]:
            counts[child] += counts[module]
    return counts


def map_modules(out, cache, top, workers, memory_mb):
    header, modules, blackboxes = read_rtlil(out / "dedup.il")
    if top not in modules:
        fail(f"{top} not in {out / 'dedup.il'}")
    children = {}
    for name in modules:
        if name not in blackboxes:
            children[name] = {m.group(2) for line in modules[name]
                              if (m := CELL.match(line)) and m.group(2) in modules and m.group(2) not in blackboxes}
    order = children_first(top, children)

    # A module is mapped under a name made from its text and its children's names, so a copy of it
    # in another design or an earlier run finds its netlist. Source locations are dropped and the
    # names read_slang numbers across the whole design ($procmux$9222) are numbered afresh, so
    # neither an edit elsewhere nor another top changes the key. Ports are numbered afresh as well,
    # because read_slang does not always number them alike, and every instance connects them by name.
    recipe = digest(tool_version(["yosys", "-V"]), (HERE / "synth.tcl").read_text(),
                    *(Path(lib).name for lib in os.environ["SYN_CELL_LIBS"].split()),
                    *(Path(lib).name for lib in os.environ["SYN_MACRO_LIBS"].split()))
    key, text, ports_of = {}, {}, {}
    for name in order:
        lines = []
        ports = 0
        for line in modules[name][1:]:
            if line.strip().startswith("attribute \\src "):
                continue
            m = CELL.match(line)
            if m and m.group(2) in key:
                line = f"{m.group(1)}\\m{key[m.group(2)]}{m.group(3)}\n"
            m = PORT_WIRE.match(line)
            if m:
                ports += 1
                line = f"{m.group(1)}{ports}{m.group(3)}\n"
            lines.append(line)
        ports_of[name] = [line for line in lines if PORT_WIRE.match(line)]
        local = {}
        body = AUTO_NAME.sub(lambda m: local.setdefault(m.group(0), f"$n{len(local)}"), "".join(lines))
        key[name] = digest(recipe, body)
        text[name] = body

    jobs = {}
    for name in order:
        target = cache / "map" / key[name]
        if (target / "done").is_file():
            continue
        folder = cache / "map" / f"{key[name]}.work{os.getpid()}"
        shutil.rmtree(folder, ignore_errors=True)
        folder.mkdir(parents=True)

        with open(folder / "module.il", "w") as il:
            il.writelines(header)
            for child in sorted(children[name]):
                il.write(f"attribute \\blackbox 1\nmodule \\m{key[child]}\n")
                il.writelines(ports_of[child])
                il.write("end\n")
            il.write(f"module \\m{key[name]}\n{text[name]}")
        env = dict(os.environ, SYN_TOP=f"m{key[name]}", SYN_OUT=str(folder), SYN_INPUT=str(folder / "module.il"))
        estimate = 300 + len(text[name]) // 40000
        jobs[name] = (["yosys", "-q", "-l", "synth.log", "-c", str(HERE / "synth.tcl")], env, folder, estimate, [])

    print(f"synth: {len(order)} distinct modules, {len(jobs)} to map, {len(order) - len(jobs)} from the cache")
    def finish(name, seconds, memory):
        folder = jobs[name][2]
        if not (folder / f"m{key[name]}.v").is_file():
            fail(f"Yosys wrote no netlist for {name} in {folder}")
        store(folder, cache / "map" / key[name], f"{name.lstrip(chr(92))} {seconds:.0f} s {memory:.0f} MB")
    run_jobs(jobs, workers, memory_mb, finish)

    names = {key[name]: name.lstrip("\\") for name in order}
    with open(out / "modules.txt", "w") as listing:
        for name in order:
            listing.write(f"{name.lstrip(chr(92))} {key[name]} {' '.join(c.lstrip(chr(92)) for c in sorted(children[name]))}\n")
    write_netlist(out / f"{top.lstrip(chr(92))}.v", [cache / "map" / key[n] / f"m{key[n]}.v" for n in order], names)
    with open(out / "synth_check.txt", "w") as check:
        for name in order:
            check.write((cache / "map" / key[name] / "synth_check.txt").read_text().replace(f"m{key[name]}", name.lstrip("\\")))


def write_netlist(path, sources, names):
    """Joins module netlists under their design names and lists the instances of every module."""
    def rename(match):
        if match.group(1) not in names:
            fail(f"netlist {path} names an unknown module m{match.group(1)}")
        return names[match.group(1)]
    design_names = set(names.values())
    with open(path, "w") as netlist, open(path.parent / "instances.txt", "w") as instances:
        for source in sources:
            text = CANONICAL.sub(rename, source.read_text())
            netlist.write(text)
            module = None
            for line in text.splitlines():
                if line.startswith("module "):
                    module = re.match(r"module (\S+?)\s*\(", line).group(1)
                elif (m := INSTANCE.match(line)) and m.group(1) in design_names:
                    instances.write(f"{module} {m.group(1)} {m.group(2).lstrip(chr(92))}\n")


# Repair

def group(text, start):
    """The Liberty group that opens at or after start, braces included."""
    begin = text.index("{", start)
    depth = 0
    for position in range(begin, len(text)):
        depth += {"{": 1, "}": -1}.get(text[position], 0)
        if depth == 0:
            return text[start:position + 1]
    fail("unbalanced Liberty group")


def drive_of_buffer():
    """Header lines, table template, input capacitance and timing arc of BUFx2, from the cell library."""
    library = next(lib for lib in os.environ["SYN_CELL_LIBS"].split() if "_INVBUF_" in lib)
    text = Path(library).read_text()
    cell = group(text, text.index("cell (BUFx2_ASAP7_75t_R)"))
    pin_a = group(cell, cell.index("pin (A)"))
    pin_y = group(cell, cell.index("pin (Y)"))
    arc = group(pin_y, pin_y.index("timing ()")).replace('related_pin : "A"', 'related_pin : "model_drive"')
    template = re.search(r"\(([^)]+)\)", arc).group(1)
    table = group(text, text.index(f"lu_table_template ({template})"))
    header = [line for line in text[:text.index("{")+1 + text[text.index("{")+1:].index("{")].splitlines()
              if re.match(r"\s*(\w+_unit|capacitive_load_unit|delay_model|\w+_threshold_pct_\w+|slew_derate_\w+|"
                          r"default_max_transition|nom_\w+)\b", line)]
    capacitance = re.search(r"\bcapacitance : ([\d.]+);", pin_a).group(1)
    limit = re.search(r"\bmax_capacitance : ([\d.]+);", pin_y).group(0)
    return header, table, capacitance, f"{limit}\n{arc}"


def write_model(folder, name, buffer):
    """Liberty view of a repaired module for its parent's run.

    Inputs carry the capacitance they load, and every output drives like a BUFx2, the cell the SDC puts
    on the far side of a port. OpenSTA's write_timing_model gives exact arcs, but its run time grows with
    the inputs times the module's size, and the parent's repair only needs loads and drive.
    """
    header, table, capacitance, arc = buffer
    buses = defaultdict(list)
    for line in (folder / "pins.txt").read_text().splitlines():
        pin, direction, load = line.split()
        m = re.match(r"^(.*)\[(\d+)\]$", pin)
        base, bit = (m.group(1), int(m.group(2))) if m else (pin, None)
        buses[base].append((bit, direction, float(load)))
    text = [f"library ({name}) {{", *header, table]
    cells = []
    for base, bits in buses.items():
        direction = bits[0][1]
        clock = "      clock : true;\n" if "clk_i" in base and direction == "input" else ""
        timing = arc if direction == "output" else ""
        if bits[0][0] is None:
            cells.append(f'    pin ("{base}") {{\n      direction : {direction};\n{clock}'
                         f'      capacitance : {bits[0][2]:.4f};\n{timing}\n    }}')
            continue
        low, high = min(bit for bit, _, _ in bits), max(bit for bit, _, _ in bits)
        text.append(f"  type (bus_{base}) {{\n    base_type : array;\n    data_type : bit;\n"
                    f"    bit_width : {high - low + 1};\n    bit_from : {high};\n    bit_to : {low};\n  }}")
        members = "\n".join(f'      pin ("{base}[{bit}]") {{\n        capacitance : {load:.4f};\n      }}'
                             for bit, _, load in bits)
        cells.append(f'    bus ("{base}") {{\n      bus_type : bus_{base};\n      direction : {direction};\n'
                     f'{clock}{timing}\n{members}\n    }}')
    text += [f"  cell ({name}) {{", "    area : 0;",
             f'    pin ("model_drive") {{\n      direction : input;\n      capacitance : {capacitance};\n    }}',
             *cells, "  }", "}"]
    (folder / f"{name}.lib").write_text("\n".join(text) + "\n")


def read_listing(out):
    modules = []
    for line in (out / "modules.txt").read_text().splitlines():
        name, key, *children = line.split()
        modules.append((name, key, children))
    return modules


def children_of(netlist):
    """Module of every child instance in a module netlist."""
    return {m.group(2): m.group(1) for m in re.finditer(r"^\s*(m[0-9a-f]{20}) (\\\S+|\S+)\s*\(", netlist.read_text(), re.M)}


def repair_modules(out, cache, top, workers, memory_mb):
    modules = read_listing(out)
    key = {name: k for name, k, _ in modules}
    recipe = digest(tool_version(["openroad", "-version"]), (HERE / "repair.tcl").read_text(),
                    inspect.getsource(write_model),
                    *(Path(lib).name for lib in os.environ["SYN_CELL_LIBS"].split()))

    # A module's repair depends on its own netlist and on its children's models
    repair_key = {}
    for name, map_key, child_names in modules:
        repair_key[name] = digest(recipe, map_key, *(repair_key[c] for c in child_names))

    jobs = {}
    for name, map_key, child_names in modules:
        target = cache / "repair" / repair_key[name]
        if (target / "done").is_file():
            continue
        folder = cache / "repair" / f"{repair_key[name]}.work{os.getpid()}"
        shutil.rmtree(folder, ignore_errors=True)
        folder.mkdir(parents=True)
        netlist = cache / "map" / map_key / f"m{map_key}.v"
        models = " ".join(str(cache / "repair" / repair_key[c] / f"m{key[c]}") for c in child_names)
        env = dict(os.environ, SYN_TOP=f"m{map_key}", SYN_NETLIST=str(netlist), SYN_MODELS=models,
                   SYN_OUT=str(folder))
        estimate = 400 + netlist.stat().st_size // 30000
        depends = [c for c in child_names if c in jobs]
        jobs[name] = (["openroad", "-no_init", "-no_splash", "-exit", str(HERE / "repair.tcl")], env, folder,
                      estimate, depends)
    print(f"synth: {len(modules)} modules, {len(jobs)} to repair, {len(modules) - len(jobs)} from the cache")

    # A parent reads its children's models from the cache, so each job moves there when it ends
    buffer = drive_of_buffer()
    def finish(name, seconds, memory):
        folder = jobs[name][2]
        for needed in (f"m{key[name]}.v", f"m{key[name]}.lef", "pins.txt", "counts.txt",
                       "joins_before.txt", "joins_after.txt"):
            if not (folder / needed).is_file():
                fail(f"OpenROAD wrote no {needed} for {name} in {folder}")
        write_model(folder, f"m{key[name]}", buffer)
        mapped = cache / "map" / key[name] / f"m{key[name]}.v"
        if children_of(mapped) != children_of(folder / f"m{key[name]}.v"):
            fail(f"repair of {name} changed the module of a child instance")
        store(folder, cache / "repair" / repair_key[name], f"{name} {seconds:.0f} s {memory:.0f} MB")
    run_jobs(jobs, workers, memory_mb, finish)

    names = {k: name for name, k in key.items()}
    write_netlist(out / f"{top}.repaired.v",
                  [cache / "repair" / repair_key[n] / f"m{key[n]}.v" for n, _, _ in modules], names)

    # Flat totals, each module's own figures times its number of instances
    count = instance_counts(out, top)
    totals = defaultdict(lambda: [0.0, 0.0])
    with open(out / "repair_modules.txt", "w") as listing, open(out / "joins.txt", "w") as joins:
        listing.write("module instances cells_before cells_after area_before area_after slew_before slew_after "
                      "cap_before cap_after seconds peak_mb\n")
        for name, _, child_names in modules:
            folder = cache / "repair" / repair_key[name]
            figures = dict(line.split() for line in (folder / "counts.txt").read_text().splitlines())
            row = [name, str(count[name])]
            for figure in ("cells", "area_um2", "slew_violations", "cap_violations"):
                before, after = float(figures[f"{figure}_before"]), float(figures[f"{figure}_after"])
                totals[figure][0] += before * count[name]
                totals[figure][1] += after * count[name]
                row += [f"{before:g}", f"{after:g}"]
            note = (folder / "done").read_text().split()
            row += [note[1], note[3]]
            listing.write(" ".join(row) + "\n")
            for stage in ("before", "after"):
                for line in (folder / f"joins_{stage}.txt").read_text().splitlines():
                    joins.write(f"{stage} {name} {count[name]} {CANONICAL.sub(lambda m: names[m.group(1)], line)}\n")
    with open(out / "repair_counts.txt", "w") as counts:
        for figure, (before, after) in totals.items():
            counts.write(f"{figure} {before:.0f} {after:.0f}\n")


if __name__ == "__main__":
    if len(sys.argv) != 3 or sys.argv[1] not in ("map", "repair"):
        sys.exit("usage: modules.py map|repair build-folder")
    build = Path(sys.argv[2])
    cache_folder = Path(os.environ.get("SYN_CACHE", build / "cache")).resolve()
    jobs_limit = int(os.environ.get("SYN_JOBS", os.cpu_count()))
    memory_limit = int(float(os.environ.get("SYN_MEMORY_GB", "12")) * 1024)
    design = os.environ.get("SYN_TOP", "cj_dfr")
    if sys.argv[1] == "map":
        map_modules(build, cache_folder, "\\" + design, jobs_limit, memory_limit)
    else:
        repair_modules(build, cache_folder, design, jobs_limit, memory_limit)
