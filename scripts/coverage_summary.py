#!/usr/bin/env python3
"""Line and branch coverage of one source folder from a Verilator coverage file.

Usage: coverage_summary.py DAT --root rtl/ --exclude '*_checker.sv' --goal 90

Points are merged over instances: a line or branch counts as covered when any
instance of its module reached it. Lines come from the spans of the block
points, branches from the if/else and case arms. A source under the folder that no test reached fails the check.
"""

import argparse
import collections
import fnmatch
import os
import sys


def points(path):
    for text in open(path, encoding="utf-8", errors="replace"):
        if not text.startswith("C '"):
            continue
        body, _, count = text.rstrip("\n").rpartition("' ")
        fields = {}
        for item in body[3:].split("\x01"):
            key, _, value = item.partition("\x02")
            if key:
                fields[key] = value
        yield fields, int(count)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--root", default="rtl/")
    parser.add_argument("--exclude", action="append", default=[])
    parser.add_argument("--goal", type=float, default=90.0)
    args = parser.parse_args()

    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    for fields, count in points(args.data):
        source = os.path.normpath(fields.get("f", ""))
        if not source.startswith(args.root) or any(
                fnmatch.fnmatch(source, pattern) for pattern in args.exclude):
            continue
        kind = fields.get("page", "").split("/")[0]
        if kind == "v_line":
            for span in fields.get("S", fields["l"]).split(","):
                first, _, last = span.partition("-")
                for number in range(int(first), int(last or first) + 1):
                    lines[source][number] = lines[source].get(number, 0) + count
        elif kind == "v_branch":
            key = (fields["l"], fields.get("n"), fields.get("o"))
            branches[source][key] = branches[source].get(key, 0) + count

    selected = sorted(set(lines) | set(branches))
    if not selected:
        print(f"coverage: FAILED, no data for {args.root}")
        return 1

    # Sources no test reached have no points at all
    missing = []
    for folder, _, names in os.walk(args.root):
        for name in names:
            source = os.path.normpath(os.path.join(folder, name))
            if (name.endswith((".v", ".sv")) and source not in selected
                    and not any(fnmatch.fnmatch(source, pattern) for pattern in args.exclude)):
                missing.append(source)

    totals = {"lines": [0, 0], "branches": [0, 0]}
    print(f"{'file':48s} {'lines':>13s} {'branches':>13s}")
    for source in selected:
        line_hit = sum(1 for hits in lines[source].values() if hits)
        branch_hit = sum(1 for hits in branches[source].values() if hits)
        totals["lines"][0] += line_hit
        totals["lines"][1] += len(lines[source])
        totals["branches"][0] += branch_hit
        totals["branches"][1] += len(branches[source])
        print(f"{source:48s} {line_hit:6d}/{len(lines[source]):<6d} "
              f"{branch_hit:6d}/{len(branches[source]):<6d}")

    for source in sorted(missing):
        print(f"{source:48s} not simulated")
    status = 1 if missing else 0
    for kind, (hit, count) in totals.items():
        percent = 100.0 * hit / count if count else 0.0
        verdict = "met" if percent >= args.goal else "BELOW GOAL"
        print(f"coverage: {kind} {percent:.1f}% ({hit} of {count}), goal {args.goal:g}%, {verdict}")
        if percent < args.goal:
            status = 1
    if missing:
        print(f"coverage: {len(missing)} files not simulated by any test")
    return status


if __name__ == "__main__":
    sys.exit(main())
