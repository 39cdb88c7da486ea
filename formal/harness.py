#!/usr/bin/env python3
"""Writes the miter harness of a gold and a gate module from Yosys's JSON netlist."""
import json
import sys


def escape(name):
    return name if name.replace("_", "a").isalnum() and not name[0].isdigit() else "\\" + name + " "


def main():
    netlist, reset, harness, interface_list = sys.argv[1:5]
    clock = sys.argv[5] if len(sys.argv) > 5 else None
    interface = {line.split("/", 1)[-1] for line in open(interface_list).read().split()}
    modules = json.load(open(netlist))["modules"]
    ports = modules["gold"]["ports"]
    gate_ports = modules["gate"]["ports"]
    if {n: (p["direction"], len(p["bits"])) for n, p in ports.items()} != \
            {n: (p["direction"], len(p["bits"])) for n, p in gate_ports.items()}:
        sys.exit("gold and gate ports differ")

    lines = ["module harness;"]
    connect = []
    checks = []
    starts = []
    for name, port in sorted(ports.items()):
        width = len(port["bits"])
        if port["direction"] == "input":
            signal = escape("in_" + name)
            lines.append(f"  (* anyseq *) wire [{width - 1}:0] {signal};")
            if name == reset:
                signal = f"($initstate ? 1'b0 : {signal})"
            # A clock low in the first step lets the clock-gate latches load their reset enable
            elif name == clock:
                signal = f"($initstate ? 1'b0 : {signal})"
            connect.append((name, signal, signal))
        else:
            gold = escape("gold_" + name)
            gate = escape("gate_" + name)
            lines.append(f"  wire [{width - 1}:0] {gold};")
            lines.append(f"  wire [{width - 1}:0] {gate};")
            connect.append((name, gold, gate))
            # Probes are compared only by the mutant's own helper properties
            if name.startswith("probe_"):
                continue
            checks.append(f"    assert ({gold} == {gate});")
            # Exposed flops start from one power-up value in both copies. Those with a reset
            # are equal at that point anyway, because the reset is asserted in the first step.
            if name not in interface:
                starts.append(f"    if ($initstate) assume ({gold} == {gate});")
    if reset not in ports:
        sys.exit(f"no reset input {reset}")

    for instance, column in (("gold", 1), ("gate", 2)):
        pins = ",\n".join(f"      .{escape(entry[0])}({entry[column]})" for entry in connect)
        lines.append(f"  {instance} u_{instance} (\n{pins}\n  );")

    lines.append("  always @* begin")
    lines.extend(starts)
    lines.extend(checks)
    lines.append("  end")
    lines.append("  `include \"helper.vh\"")
    lines.append("endmodule")
    open(harness, "w").write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
