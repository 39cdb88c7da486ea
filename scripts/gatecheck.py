#!/usr/bin/env python3
"""Lists the flops of the elaborated cj_dfr that run on the root clock."""

import argparse
import collections
import json
import re
import sys

TOP_CLOCK = "clk_i"
GATE = "cj_clock_gate"

# Structures that stay clocked in a quiet node, from the interface specification,
# section "Idle power": owner module, register path below it, bits per owner
LISTED = [
    ("cj_router", "time_q", 18, "time base"),
    ("cj_regs", "u_counters.sleep_time_q", 32, "sleep-time base"),
    ("cj_dfr", "u_reset_sync.sync_q", 2, "reset synchronizer"),
]

# Instances the product must contain, so a design that lost one cannot pass
REQUIRED = {
    "cj_dfr": 1,
    "cj_router": 1,
    "cj_power_mgr": 1,
    "cj_regs": 1,
    "cj_regs_counters": 1,
    "cj_reset_sync": 1,
    "cj_endpoint": 8,
    "cj_loopback": 1,
}

# Coarse flop cells that proc and opt_dff leave, all with CLK and the enabled ones with EN
FLOPS = {"$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$dffsr", "$dffsre", "$aldff", "$aldffe"}
MEMORY_PORTS = {"$memwr_v2", "$memwr", "$memrd_v2", "$memrd"}
LATCHES = {"$dlatch", "$adlatch", "$dlatchsr", "$sr"}
HARMLESS = {"$meminit_v2", "$meminit", "$scopeinfo"}
SCOPE_INDEX = r"\[\d+\](?=\.)"

# RAM macros, read as black boxes: clock pin, enable pin and role of each port
MACRO = re.compile(r"(fakeram7|fakeregfile)_(\d+)x(\d+)")
MACRO_PORTS = {
    "fakeram7": [("clk", "ce_in", "array")],
    "fakeregfile": [("wclk", "wen_in", "array"), ("rclk", "ren_in", "read port")],
}


def base_name(module):
    return module.split("$", 1)[0] if not module.startswith("$") else module


class Netlist:

    def __init__(self, data, top):
        self.modules = data["modules"]
        self.top = top
        self.drivers = {}
        self.names = {}
        self.resolved = {}
        self.problems = []
        self.macros = 0

    # Driver of every bit of one module
    def module_drivers(self, name):
        if name in self.drivers:
            return self.drivers[name]
        module = self.modules[name]
        drivers = {}
        for port, info in module["ports"].items():
            if info["direction"] in ("input", "inout"):
                for index, bit in enumerate(info["bits"]):
                    drivers[bit] = ("port", port, index)
        for cell_name, cell in module["cells"].items():
            directions = cell.get("port_directions", {})
            for port, bits in cell["connections"].items():
                if directions.get(port) == "output":
                    for index, bit in enumerate(bits):
                        drivers[bit] = ("cell", cell_name, port, index)
        self.drivers[name] = drivers
        return drivers

    # Net and index of a bit, preferring the RTL's own names and among them register names
    def bit_net(self, module_name, bit):
        if isinstance(bit, str):
            return (f"constant {bit}", None)
        if module_name not in self.names:
            module = self.modules[module_name]
            names = {}
            for net, info in module["netnames"].items():
                rank = (info.get("hide_name", 0), net in module["ports"], not net.endswith("_q"), len(net))
                for index, each in enumerate(info["bits"]):
                    if each not in names or rank < names[each][0]:
                        names[each] = (rank, net, index if len(info["bits"]) > 1 else None)
            self.names[module_name] = names
        found = self.names[module_name].get(bit)
        return found[1:] if found else (f"net {bit}", None)

    def bit_name(self, module_name, bit):
        net, index = self.bit_net(module_name, bit)
        return net if index is None else f"{net}[{index}]"

    # Enable of a flop by its RTL name, or by the source line of the logic that makes it
    def enable_name(self, module_name, bit):
        net, index = self.bit_net(module_name, bit)
        hidden = net.startswith("$") or net.startswith("net ")
        driver = self.module_drivers(module_name).get(bit)
        if hidden and driver and driver[0] == "cell":
            source = self.modules[module_name]["cells"][driver[1]]["attributes"].get("src", "")
            place = re.match(r"(?:[^|]*/)?([^/:|]+):(\d+)", source)
            if place:
                return f"logic at {place[1]}:{place[2]}"
            return "unnamed logic"
        return net if index is None else f"{net}[{index}]"

    # Source of a clock bit inside one module: an input port, a gate below, or a fault
    def resolve(self, module_name, bit):
        key = (module_name, bit)
        if key in self.resolved:
            return self.resolved[key]
        if isinstance(bit, str):
            result = ("bad", f"constant {bit}")
        else:
            driver = self.module_drivers(module_name).get(bit)
            if driver is None:
                result = ("bad", f"undriven {self.bit_name(module_name, bit)}")
            elif driver[0] == "port":
                result = ("in", driver[1], driver[2])
            else:
                result = self.resolve_cell(module_name, *driver[1:])
        self.resolved[key] = result
        return result

    def resolve_cell(self, module_name, cell_name, port, index):
        cell = self.modules[module_name]["cells"][cell_name]
        kind = cell["type"]
        if kind not in self.modules:
            return ("bad", f"{kind} {cell_name} drives a clock")

        connections = cell["connections"]
        if base_name(kind) == GATE and port == "clk_o":
            # A gate whose enable is tied high is no gate at all
            tied = [p for p in ("en_i", "test_en_i") if connections.get(p) == ["1"]]
            if not tied:
                return ("gate", (cell_name,))
            return self.resolve(module_name, connections["clk_i"][0])

        inner_bit = self.modules[kind]["ports"][port]["bits"][index]
        inner = self.resolve(kind, inner_bit)
        if inner[0] == "in":
            return self.resolve(module_name, connections[inner[1]][inner[2]])
        if inner[0] == "gate":
            return ("gate", (cell_name,) + inner[1])
        return ("bad", f"{cell_name}: {inner[1]}")


class Walker:

    def __init__(self, netlist):
        self.netlist = netlist
        self.instances = {(): netlist.top}
        self.context = {}
        self.collect((), netlist.top)

    def collect(self, path, module_name):
        for cell_name, cell in self.netlist.modules[module_name]["cells"].items():
            kind = cell["type"]
            if kind in self.netlist.modules:
                child = path + (cell_name,)
                self.instances[child] = kind
                if base_name(kind) != GATE:
                    self.collect(child, kind)
            elif not kind.startswith("$") and not MACRO.fullmatch(kind):
                self.netlist.problems.append(f"black box {kind} at {'.'.join(path + (cell_name,))}")

    # Global source of a clock port bit of an instance: root, a gate instance, or a fault
    def source(self, path, result):
        if result[0] == "gate":
            gate = path + result[1]
            upstream = self.source(gate[:-1], self.netlist.resolve(
                self.instances[gate[:-1]],
                self.cell(gate)["connections"]["clk_i"][0]))
            return upstream if upstream[0] == "bad" else ("gate", gate)
        if result[0] == "bad":
            return ("bad", f"{'.'.join(path) or self.netlist.top}: {result[1]}")

        _, port, index = result
        if not path:
            if port == TOP_CLOCK:
                return ("root",)
            return ("bad", f"top input {port}[{index}] used as a clock")
        key = (path, port, index)
        if key not in self.context:
            bit = self.cell(path)["connections"][port][index]
            self.context[key] = self.source(path[:-1], self.netlist.resolve(self.instances[path[:-1]], bit))
        return self.context[key]

    def cell(self, path):
        return self.netlist.modules[self.instances[path[:-1]]]["cells"][path[-1]]


def flops_of(netlist, module_name):
    """Sequential cells of one module as (register, bits, clock bit, enable label)."""
    module = netlist.modules[module_name]
    found = []
    arrays = set()
    for cell_name, cell in module["cells"].items():
        kind = cell["type"]
        connections = cell["connections"]
        if kind in FLOPS:
            label = None
            if "EN" in connections:
                label = netlist.enable_name(module_name, connections["EN"][0])
                if not int(cell["parameters"].get("EN_POLARITY", "1"), 2):
                    label = "!" + label
            registers = collections.Counter(netlist.bit_net(module_name, bit)[0] for bit in connections["Q"])
            for register, bits in registers.items():
                found.append((register, bits, connections["CLK"][0], label))
        elif kind in MEMORY_PORTS:
            parameters = cell["parameters"]
            clocked = int(parameters.get("CLK_ENABLE", "1"), 2)
            if not clocked:
                continue
            memory = parameters["MEMID"].lstrip("\\")
            reading = kind.startswith("$memrd")
            bits = len(connections["DATA"])
            if not reading:
                # Storage bits are counted once, on the first write port of the array
                size = module.get("memories", {}).get(memory, {}).get("size")
                if size is None:
                    netlist.problems.append(f"memory {memory} of {base_name(module_name)} has no size")
                bits = 0 if memory in arrays else bits * int(size or 1)
                arrays.add(memory)
            enables = connections.get("EN", ["1"])
            label = None
            if any(bit != "1" for bit in enables):
                label = netlist.enable_name(module_name, next(bit for bit in enables if bit != "1"))
            register = f"{memory} ({'read port' if reading else 'array'})"
            found.append((register, bits, connections["CLK"][0], label))
        elif MACRO.fullmatch(kind) and kind in netlist.modules:
            family, words, width = MACRO.fullmatch(kind).groups()
            for clock, enable, role in MACRO_PORTS[family]:
                bits = int(words) * int(width) if role == "array" else int(width)
                label = netlist.enable_name(module_name, connections[enable][0])
                found.append((f"{cell_name} ({kind} {role})", bits, connections[clock][0], label))
            netlist.macros += 1
        elif kind in LATCHES:
            netlist.problems.append(f"latch {cell_name} in {base_name(module_name)}")
        elif kind.startswith("$") and kind not in HARMLESS and (
                "CLK" in connections or "ff" in kind or "mem" in kind):
            netlist.problems.append(f"unhandled sequential cell {kind} {cell_name} in {base_name(module_name)}")
    return found


def listed_entry(walker, path, register):
    for depth in range(len(path) + 1):
        owner = base_name(walker.instances[path[:depth]])
        relative = ".".join(path[depth:] + (register,))
        for entry in LISTED:
            if entry[0] == owner and entry[1] == relative:
                return entry, path[:depth]
    return None, None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("--top", default="cj_dfr")
    arguments = parser.parse_args()

    with open(arguments.netlist) as handle:
        data = json.load(handle)
    if arguments.top not in data.get("modules", {}):
        print(f"FAIL gatecheck (no module {arguments.top} in {arguments.netlist})")
        return 1

    netlist = Netlist(data, arguments.top)
    walker = Walker(netlist)

    # Instance counts
    counts = collections.Counter(base_name(kind) for kind in walker.instances.values())
    for module, needed in REQUIRED.items():
        if counts[module] != needed:
            netlist.problems.append(f"{module}: {counts[module]} instances, expected {needed}")
    if counts[GATE] == 0:
        netlist.problems.append("no clock gates found")

    # Classify every flop bit
    totals = collections.Counter()
    root = collections.defaultdict(lambda: {"paths": set(), "bits": 0, "enables": set()})
    listed_bits = collections.Counter()
    cache = {}
    for path, module_name in sorted(walker.instances.items()):
        if base_name(module_name) == GATE:
            continue
        if module_name not in cache:
            cache[module_name] = flops_of(netlist, module_name)
        for register, bits, clock, enable in cache[module_name]:
            source = walker.source(path, netlist.resolve(module_name, clock))
            if source[0] == "gate":
                totals["gated"] += bits
                continue
            if source[0] == "bad":
                netlist.problems.append(f"{'.'.join(path)}.{register}: clock {source[1]}")
                totals["other"] += bits
                continue

            entry, owner = listed_entry(walker, path, register)
            if entry:
                listed_bits[(entry, owner)] += bits
                status = "listed"
            elif enable:
                status = "enable"
            else:
                status = "FAIL"
            totals["root " + status] += bits
            # Generate indices are folded, so one row covers every copy of a register
            row = root[(base_name(module_name), re.sub(SCOPE_INDEX, "[*]", register), status)]
            row["paths"].add(path)
            row["bits"] += bits
            row["enables"].add(re.sub(SCOPE_INDEX, "[*]", enable) if enable else "none")

    # The RAM wrappers must have taken their macro variant
    if netlist.macros == 0:
        netlist.problems.append("no RAM macro found, so the wrappers were read as flops")

    # Every listed structure must be there at its specified width
    for entry in LISTED:
        owners = [owner for (each, owner) in listed_bits if each == entry]
        if len(owners) != counts[entry[0]] or not owners:
            netlist.problems.append(f"{entry[3]} ({entry[0]} {entry[1]}) not found on the root clock")
        for owner in owners:
            if listed_bits[(entry, owner)] != entry[2]:
                netlist.problems.append(f"{entry[3]} has {listed_bits[(entry, owner)]} bits, expected {entry[2]}")

    print("== Instances")
    macros = sum(count for module, count in counts.items() if MACRO.fullmatch(module))
    print(f"instances {len(walker.instances)}, clock gates {counts[GATE]}, RAM macros {macros}, modules {len(counts)}")
    print()
    print("== Flop bits by clock")
    for kind in ("gated", "root listed", "root enable", "root FAIL", "other"):
        print(f"{kind:12} {totals[kind]}")
    print()
    print("== Flops on the root clock")
    print(f"{'status':7} {'module':22} {'instances':>9} {'bits':>6}  register: enable")
    for (module, register, status), row in sorted(root.items(), key=lambda item: (
            item[0][2] != "FAIL", item[0][2], item[0][0], item[0][1])):
        enables = sorted(row["enables"])
        if len(enables) > 3:
            enables = [f"{len(enables)} enables, as {enables[0]}"]
        print(f"{status:7} {module:22} {len(row['paths']):9} {row['bits']:6}  {register}: {', '.join(enables)}")
    print()
    print("== Problems")
    for problem in netlist.problems:
        print(problem)
    print()

    failed = totals["root FAIL"] > 0 or netlist.problems
    if failed:
        print(f"FAIL gatecheck ({totals['root FAIL']} flop bits load every cycle outside the listed structures, "
              f"{len(netlist.problems)} problems)")
        return 1
    print("PASS gatecheck")
    return 0


if __name__ == "__main__":
    sys.exit(main())
