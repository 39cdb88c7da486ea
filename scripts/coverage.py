#!/usr/bin/env python3
"""Merges the coverage data of the test runs and checks it against the sign-off limits."""

import argparse
import collections
import os
import re
import subprocess
import sys

LINE_LIMIT = 90.0
BRANCH_LIMIT = 90.0
COVER_FILE = "dv/common/cj_cover.sv"
PLAN_FILE = "doc/test_plan.rst"
EXCLUSIONS = "dv/coverage_exclusions.txt"
KINDS = ("lines", "branch", "file", "cover", "test")

# Ternary arms are branches without lines of their own
EXPRESSION_ARMS = {"cond_then", "cond_else"}

Point = collections.namedtuple("Point", "file line column kind comment")


def run_lines(name):
    """Plusargs of every run of a test, as scripts/run_tests.sh reads them."""
    for root, _, files in os.walk("dv"):
        if os.path.basename(root) == name and "test.f" in files:
            args = os.path.join(root, "run.args")
            if not os.path.isfile(args):
                return [""]
            with open(args) as handle:
                return [line.strip() for line in handle
                        if line.strip() and not line.lstrip().startswith("#")]
    return None


def collect(tests_dir, names, uninstrumented, problems):
    """Data files of the passing runs, and the runs left out."""
    files, left_out = [], []
    for name in names:
        if name in uninstrumented:
            continue
        lines = run_lines(name)
        if lines is None:
            problems.append(f"no test folder for {name}")
            continue
        for index, line in enumerate(lines):
            run = f"{name} {line}".strip()
            result = os.path.join(tests_dir, name, f"result{index}")
            data = os.path.join(tests_dir, name, f"coverage{index}.dat")
            if not os.path.isfile(result):
                problems.append(f"no result for {run}")
            elif not open(result).read().startswith("PASS"):
                left_out.append(run)
            elif not os.path.isfile(data):
                problems.append(f"missing data file {data} ({run})")
            else:
                files.append(data)
    return files, left_out


def parse(path, problems):
    """Counts per point, summed over instances, with the source lines of each point."""
    counts = collections.Counter()
    spans = collections.defaultdict(set)
    names = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = pattern.match(text)
            if not match:
                problems.append(f"unparsed line {number} of {path}: {text[:80]}")
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            path = fields.get("f", "")
            if os.path.isabs(path):
                path = os.path.relpath(path)
            try:
                point = Point(path, int(fields["l"]), int(fields["n"]), fields["t"],
                              fields.get("o", ""))
            except (KeyError, ValueError):
                problems.append(f"unparsed line {number} of {path}: {text[:80]}")
                continue
            counts[point] += int(match.group(2))
            if point.kind == "user":
                names[point] = fields.get("page", "").split("/")[-1]
            if point.kind == "line" or (point.kind == "branch" and point.comment not in EXPRESSION_ARMS):
                spans[point] |= span_lines(fields.get("S", ""))
    return counts, spans, names


def span_lines(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def check_regions(path):
    """Lines between `ifndef SYNTHESIS and its `else or `endif."""
    lines, stack = set(), []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            words = text.split()
            word = words[0] if words else ""
            if word in ("`ifdef", "`ifndef"):
                stack.append(word == "`ifndef" and words[1:2] == ["SYNTHESIS"])
            elif word in ("`else", "`elsif") and stack:
                stack[-1] = False
            elif word == "`endif" and stack:
                stack.pop()
            if any(stack):
                lines.add(number)
    return lines


def read_exclusions(problems):
    """Exclusions as (kind, target, reason). Kinds: checks, lines FILE:FIRST-LAST, branch FILE:LINE:ARM,
    file FILE, cover NAME, test NAME."""
    rules = []
    if not os.path.isfile(EXCLUSIONS):
        return rules
    with open(EXCLUSIONS) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            parts = text.split(None, 2) if not text.startswith("checks") else text.split(None, 1)
            if parts[0] == "checks" and len(parts) == 2:
                rules.append(("checks", "", parts[1].strip()))
            elif parts[0] in KINDS and len(parts) == 3 and parts[2].strip():
                rules.append((parts[0], parts[1], parts[2].strip()))
            else:
                problems.append(f"{EXCLUSIONS}:{number}: needs a kind, a target and a reason")
    return rules


def cover_names(problems):
    """Labels of the cover properties, wherever they sit on their lines."""
    with open(COVER_FILE) as handle:
        text = re.sub(r"//[^\n]*|/\*.*?\*/", " ", handle.read(), flags=re.S)
    names = re.findall(r"\b(\w+)\s*:\s*cover\s+property\b", text)
    if len(names) != len(re.findall(r"\bcover\s+property\b", text)):
        problems.append(f"{COVER_FILE} has a cover property without a label")
    return names


def plan_names(problems):
    """Cover points listed in the test plan's table, one ``name`` per row."""
    try:
        with open(PLAN_FILE) as handle:
            lines = handle.read().split("\n")
    except OSError:
        problems.append(f"no {PLAN_FILE}")
        return []
    names, borders, section = [], 0, False
    for number, text in enumerate(lines, 1):
        if number < len(lines) and re.fullmatch(r"-+", lines[number]) and text.strip():
            section = text.strip() == "Cover points"
            continue
        if not section or borders >= 3:
            continue
        if re.fullmatch(r"=+( +=+)+", text):
            borders += 1
        elif borders == 2:
            match = re.fullmatch(r"``(\w+)``\s+\S.*", text)
            if match:
                names.append(match.group(1))
            else:
                problems.append(f"unparsed line {number} of {PLAN_FILE}: {text[:80]}")
    if borders < 3 or not names:
        problems.append(f"no cover point table in {PLAN_FILE}")
    return names


def ranges(numbers):
    numbers = sorted(numbers)
    out, start = [], None
    for index, number in enumerate(numbers):
        if start is None:
            start = number
        if index + 1 == len(numbers) or numbers[index + 1] != number + 1:
            out.append(str(start) if start == number else f"{start}-{number}")
            start = None
    return ",".join(out)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests_dir")
    parser.add_argument("out")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    problems = []

    rules = read_exclusions(problems)
    uninstrumented = {target for kind, target, _ in rules if kind == "test"}
    files, left_out = collect(args.tests_dir, args.tests, uninstrumented, problems)
    merged = os.path.join(args.out, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    if files:
        subprocess.run(["verilator_coverage", "--write", merged] + files, check=False,
                       stdout=subprocess.DEVNULL)
    if not os.path.isfile(merged):
        print("FAIL coverage (no merged data)")
        for problem in problems:
            print("  " + problem)
        return 1
    counts, spans, names = parse(merged, problems)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-min", "1", merged], check=False, stdout=subprocess.DEVNULL)

    # Exclusions
    excluded = []
    arms = set()
    used = collections.Counter()
    for kind, target, _ in rules:
        if kind == "lines":
            path, _, lines = target.partition(":")
            excluded.append((target, path, span_lines(lines)))
        elif kind == "branch":
            arms.add(target)
        elif kind == "file":
            excluded.append((target, target, None))
    checks = any(kind == "checks" for kind, _, _ in rules)
    regions = {}

    def skipped(point):
        if checks:
            if point.file not in regions:
                regions[point.file] = check_regions(point.file) if os.path.isfile(point.file) else set()
            if point.line in regions[point.file]:
                used["checks"] += 1
                return True
        for target, path, lines in excluded:
            if point.file == path and (lines is None or point.line in lines):
                used[target] += 1
                return True
        arm = f"{point.file}:{point.line}:{point.comment}"
        if point.kind == "branch" and arm in arms:
            used[arm] += 1
            return True
        return False

    # Lines and branches of the RTL
    line_hits = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0, []])
    for point, count in counts.items():
        if not point.file.startswith("rtl/") or point.kind not in ("line", "branch") or skipped(point):
            continue
        for line in spans[point]:
            line_hits[point.file][line] = line_hits[point.file].get(line, False) or count > 0
        if point.kind == "branch":
            entry = branches[point.file]
            entry[0] += 1
            if count > 0:
                entry[1] += 1
            else:
                entry[2].append(f"{point.line}:{point.comment}")

    def used_key(kind, target):
        return "checks" if kind == "checks" else target

    for kind, target, _ in rules:
        key = used_key(kind, target)
        if kind in ("checks", "lines", "branch") and used[key] == 0:
            problems.append(f"exclusion {kind} {target} matches no point")

    # RTL with procedural code that no merged run built
    used_files = {target for kind, target, _ in rules if kind == "file"}
    for root, _, entries in os.walk("rtl"):
        for entry in sorted(entries):
            path = os.path.join(root, entry)
            if entry.endswith(".sv") and path not in line_hits and path not in used_files:
                with open(path) as handle:
                    if re.search(r"^\s*always", handle.read(), re.M):
                        problems.append(f"no coverage data for {path}")

    report = []
    table = []
    total_lines = total_hit = total_branches = total_taken = 0
    for path in sorted(set(line_hits) | set(branches)):
        lines = line_hits.get(path, {})
        missed = [line for line, hit in lines.items() if not hit]
        branch_count, taken, branch_missed = branches.get(path, [0, 0, []])
        total_lines += len(lines)
        total_hit += len(lines) - len(missed)
        total_branches += branch_count
        total_taken += taken
        table.append((len(missed) + branch_count - taken, path, len(lines), len(missed), branch_count, taken))
        if missed or branch_missed:
            report.append(f"{path}")
            if missed:
                report.append(f"  lines not run: {ranges(missed)}")
            if branch_missed:
                report.append("  branches not taken: " + " ".join(sorted(branch_missed, key=lambda b: int(b.split(':')[0]))))
    line_percent = 100.0 * total_hit / max(total_lines, 1)
    branch_percent = 100.0 * total_taken / max(total_branches, 1)

    # Cover points
    hits = collections.Counter()
    for point, count in counts.items():
        if point.kind == "user":
            hits[point.comment] += count
    waived = {target: reason for kind, target, reason in rules if kind == "cover"}
    expected = plan_names(problems)
    written = cover_names(problems)
    for name in sorted(set(expected) - set(written)):
        problems.append(f"cover point {name} of the test plan is not in {COVER_FILE}")
    for name in sorted(set(written) - set(expected)):
        problems.append(f"cover point {name} of {COVER_FILE} is not in the test plan")
    for name in sorted(set(hits) - set(expected)):
        problems.append(f"cover point {name} of the merged data is not in the test plan")
    for name in waived:
        if name not in expected:
            problems.append(f"exclusion cover {name} names no cover point")
    cover_rows = []
    for name in expected:
        note = ""
        if hits[name] == 0:
            if name in waived:
                note = f"  excluded: {waived[name]}"
            else:
                problems.append(f"cover point {name} never hit")
                note = "  NOT HIT"
        cover_rows.append(f"  {name:44s} {hits[name]:10d}{note}")

    lines_out = [f"runs merged: {len(files)}"]
    lines_out += [f"left out (failed run): {run}" for run in left_out]
    lines_out.append("")
    lines_out.append(f"{'file':44s} {'lines':>7s} {'missed':>7s} {'branches':>9s} {'missed':>7s}")
    for _, path, count, missed, branch_count, taken in sorted(table, key=lambda row: row[1]):
        lines_out.append(f"{path:44s} {count:7d} {missed:7d} {branch_count:9d} {branch_count - taken:7d}")
    lines_out.append(f"{'total':44s} {total_lines:7d} {total_lines - total_hit:7d} "
                     f"{total_branches:9d} {total_branches - total_taken:7d}")
    lines_out.append("")
    lines_out.append("exclusions")
    for kind, target, reason in rules:
        key = used_key(kind, target)
        amount = {"cover": f"{hits[target]} hits", "test": "not built with coverage"}.get(kind, f"{used[key]} points")
        lines_out.append(f"  {kind} {target or '`ifndef SYNTHESIS'} ({amount}): {reason}")
    lines_out.append("")
    lines_out.append("cover points (hits over all instances and runs)")
    lines_out += cover_rows
    lines_out.append("")
    lines_out.append(f"lines {line_percent:.1f}% ({total_hit} of {total_lines}), "
                     f"branches {branch_percent:.1f}% ({total_taken} of {total_branches})")
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write("\n".join(lines_out + ["", "uncovered"] + report) + "\n")
    print("\n".join(lines_out))

    if line_percent < LINE_LIMIT:
        problems.append(f"line coverage {line_percent:.1f}% is below {LINE_LIMIT:.0f}%")
    if branch_percent < BRANCH_LIMIT:
        problems.append(f"branch coverage {branch_percent:.1f}% is below {BRANCH_LIMIT:.0f}%")
    if problems:
        print(f"FAIL coverage, see {args.out}/report.txt")
        for problem in problems:
            print("  " + problem)
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
