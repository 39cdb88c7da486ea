#!/usr/bin/env python3
"""Merge identical module copies in an RTLIL file written after read_slang --keep-hierarchy."""
import hashlib
import re
import sys
from collections import defaultdict

# read_slang names every instance's module after its path (cj_fifo$cj_dfr.u_router...), so the 256
# column buffers arrive as 256 modules. We merge copies whose bodies match once their children are
# merged, bottom up, and give each survivor a short name (cj_fifo, cj_fifo_1, ...).

IGNORED_ATTRIBUTES = ("\\src", "\\hdlname")
CELL = re.compile(r"^(\s*cell )(\S+)( .*)$")
AUTO_NAME = re.compile(r"\$[^\s$]*\$\S+")


def main(source_path, target_path):
    header = []
    modules = {}
    order = []
    current = None
    with open(source_path) as source:
        pending = []
        for line in source:
            if current is None:
                if line.startswith("module "):
                    current = line.split()[1]
                    modules[current] = pending + [line]
                    order.append(current)
                    pending = []
                elif line.startswith("attribute "):
                    pending.append(line)
                else:
                    header.append(line)
            else:
                modules[current].append(line)
                if line.rstrip() == "end":
                    current = None
    if current is not None or not modules:
        sys.exit("dedup: unterminated or empty RTLIL input")

    children = {}
    for name, lines in modules.items():
        children[name] = {m.group(2) for line in lines if (m := CELL.match(line)) and m.group(2) in modules}

    # Children before parents
    done = []
    seen = set()

    def visit(name):
        stack = [(name, iter(sorted(children[name])))]
        seen.add(name)
        while stack:
            node, it = stack[-1]
            child = next(it, None)
            if child is None:
                stack.pop()
                done.append(node)
            elif child not in seen:
                seen.add(child)
                stack.append((child, iter(sorted(children[child]))))

    for name in order:
        if name not in seen:
            visit(name)

    keeper = {}
    by_signature = {}
    used_names = defaultdict(int)
    for name in done:
        body = []
        for line in modules[name]:
            if line.startswith("module "):
                continue
            stripped = line.strip()
            if stripped.startswith("attribute ") and stripped.split()[1] in IGNORED_ATTRIBUTES:
                continue
            m = CELL.match(line)
            if m and m.group(2) in keeper:
                line = m.group(1) + keeper[m.group(2)] + m.group(3) + "\n"
            body.append(line)
        # Generated names ($procmux$9222_CMP) differ between copies, so they are numbered afresh
        local = {}
        text = AUTO_NAME.sub(lambda m: local.setdefault(m.group(0), f"$n{len(local)}"), "".join(body))
        signature = hashlib.sha256(text.encode()).hexdigest()
        if signature in by_signature:
            keeper[name] = by_signature[signature]
            continue
        base = name.split("$", 1)[0] if name.startswith("\\cj_") else name
        count = used_names[base]
        used_names[base] += 1
        new_name = base if count == 0 else f"{base}_{count}"
        keeper[name] = new_name
        by_signature[signature] = new_name

    kept = 0
    written = set()
    with open(target_path, "w") as target:
        target.writelines(header)
        for name in done:
            new_name = keeper[name]
            if new_name in written:
                continue
            written.add(new_name)
            kept += 1
            for line in modules[name]:
                if line.startswith("module "):
                    line = f"module {new_name}\n"
                else:
                    m = CELL.match(line)
                    if m and m.group(2) in keeper:
                        line = m.group(1) + keeper[m.group(2)] + m.group(3) + "\n"
                target.write(line)
    print(f"dedup: {len(modules)} modules in, {kept} out")


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: dedup.py IN.il OUT.il")
    main(sys.argv[1], sys.argv[2])
