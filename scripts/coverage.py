#!/usr/bin/env python3
"""Merge the coverage runs of a build and tabulate line and branch coverage per unit."""
import argparse
import collections
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
REASONS = os.path.join(ROOT, "dv", "coverage", "uncovered.txt")
TARGET = 90.0

UNITS = ["fe", "rsmp", "corr", "acq", "trk", "chest", "pnr", "fft", "eq", "sched", "regs", "top"]


def unit_of(path):
    name = os.path.basename(path)[len("hfs_"):-len(".sv")]
    for unit in UNITS:
        if name == unit or name.startswith(unit + "_"):
            return unit
    return "leaves"


def checker_lines(path):
    """Lines inside `ifndef SYNTHESIS regions: assertions and their helpers, not logic."""
    lines = set()
    inside = False
    with open(os.path.join(ROOT, path)) as handle:
        for number, text in enumerate(handle, 1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                inside = True
            if inside:
                lines.add(number)
            if inside and stripped.startswith("`endif"):
                inside = False
    return lines


def read_reasons():
    reasons = {}
    if not os.path.exists(REASONS):
        return reasons
    with open(REASONS) as handle:
        for text in handle:
            if not text.strip() or text.startswith("#"):
                continue
            place, reason = text.split(None, 1)
            path, span = place.rsplit(":", 1)
            first, _, last = span.partition("-")
            for number in range(int(first), int(last or first) + 1):
                reasons[(path, number)] = reason.strip()
    return reasons


def read_points(merged):
    """Points of the merged database: dict of fields and the hit count."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(merged, encoding="latin-1") as handle:
        for text in handle:
            match = pattern.match(text.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            yield fields, int(match.group(2))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("--largest", type=int, default=20)
    args = parser.parse_args()

    # Merge with the standard tool
    runs = []
    for folder, _, files in os.walk(args.build):
        if "coverage.dat" in files and "/sim/" not in folder + "/":
            runs.append(os.path.join(folder, "coverage.dat"))
    if not runs:
        print(f"no coverage.dat under {args.build}")
        print("RESULT: FAIL")
        return 1
    merged = os.path.join(args.build, "coverage_merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + sorted(runs), check=True,
                   stdout=subprocess.DEVNULL)
    print(f"{len(runs)} runs merged into {merged}")

    # Tests with a verdict but no run, such as proofs and model self-tests
    results = os.path.join(args.build, "results")
    if os.path.isdir(results):
        with_runs = {os.path.relpath(run, args.build).split(os.sep)[0] for run in runs}
        without = sorted(name[:-4] for name in os.listdir(results)
                         if name.endswith(".res") and name[:-4] not in with_runs)
        print(f"{len(without)} tests wrote no coverage: {' '.join(without)}")

    # Points of the design, summed over instances and runs
    hits = collections.Counter()
    spans = {}
    groups = collections.defaultdict(dict)
    checks = {}
    for fields, count in read_points(merged):
        kind = fields.get("t")
        path = fields.get("f", "")
        if kind == "covergroup":
            name = fields.get("page", "").split("/", 1)[-1]
            hier = fields.get("h", "")
            groups[name][hier] = groups[name].get(hier, 0) + count
            continue
        if kind not in ("line", "branch") or "rtl/" not in path:
            continue
        path = path[path.rindex("rtl/"):]
        if path not in checks:
            checks[path] = checker_lines(path) if os.path.exists(os.path.join(ROOT, path)) else set()
        number = int(fields["l"])
        if number in checks[path]:
            continue
        key = (path, number, fields.get("n", ""), kind, fields.get("o", ""))
        hits[key] += count
        spans[key] = fields.get("S", str(number))

    # An unreached point listed with a reason leaves the count. A listed line whose points
    # are all reached has a stale reason.
    reasons = read_reasons()
    totals = collections.defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    uncovered = []
    listed_open = set()
    listed_seen = set()
    for key, count in hits.items():
        path, number, _, kind, _ = key
        row = totals[unit_of(path)]
        listed = (path, number) in reasons
        if listed:
            listed_seen.add((path, number))
        if not count and listed:
            row[5] += 1
            listed_open.add((path, number))
            continue
        column = 0 if kind == "line" else 2
        row[column + 1] += 1
        if count:
            row[column] += 1
        else:
            row[4] += 1
            uncovered.append(key)
    stale = sorted(listed_seen - listed_open)

    # Table per unit
    status = 0
    print()
    print(f"{'unit':8} {'blocks':>15} {'branches':>15} {'uncovered':>9} {'excluded':>8}")
    for unit in UNITS + ["leaves"]:
        if unit not in totals:
            print(f"{unit:8} {'no points':>15}")
            status = 1
            continue
        line_hit, line_all, branch_hit, branch_all, unexplained, excluded = totals[unit]
        line_pct = 100.0 * line_hit / line_all if line_all else 100.0
        branch_pct = 100.0 * branch_hit / branch_all if branch_all else 100.0
        low = line_pct < TARGET or branch_pct < TARGET
        if low or unexplained:
            status = 1
        print(f"{unit:8} {line_hit:5}/{line_all:5} {line_pct:5.1f}% "
              f"{branch_hit:5}/{branch_all:5} {branch_pct:5.1f}% {unexplained:9} {excluded:8}"
              f"{'  below target' if low else ''}")

    # Uncovered blocks without a reason, largest first
    def size(key):
        lines = 0
        for part in spans[key].split(","):
            first, _, last = part.partition("-")
            lines += int(last or first) - int(first) + 1
        return lines

    if stale:
        status = 1
        print()
        print("lines listed as unreachable whose points are all reached:")
        for path, number in stale:
            print(f"  {path}:{number}")

    uncovered.sort(key=lambda key: (-size(key), key[0], key[1]))
    print()
    print(f"{len(uncovered)} uncovered points without a reason, the largest first:")
    for key in uncovered[:args.largest]:
        path, number, _, kind, comment = key
        print(f"  {path}:{number} {kind} {comment} ({size(key)} lines)")
    with open(os.path.join(args.build, "coverage_uncovered.txt"), "w") as handle:
        for key in sorted(uncovered):
            handle.write(f"{key[0]}:{key[1]} {key[3]} {key[4]} ({size(key)} lines)\n")

    # Covergroups: bins hit per group
    if groups:
        print()
        print(f"{'covergroup':40} {'bins':>11}")
        for name in sorted(groups):
            bins = groups[name]
            hit = sum(1 for count in bins.values() if count)
            print(f"{name:40} {hit:5}/{len(bins):5}")
            for hier in sorted(h for h, count in bins.items() if not count):
                print(f"    empty: {hier}")
    else:
        print("no covergroup points in the runs")

    print("RESULT: " + ("PASS" if status == 0 else "FAIL"))
    return status


if __name__ == "__main__":
    sys.exit(main())
