#!/usr/bin/env python3
"""Line and branch coverage of one source folder, and the test plan's cover
points, from a Verilator coverage file.

Usage: coverage_summary.py DAT --root rtl/ --exclude '*_checker.sv' --goal 90
       [--plan dv/cover/plan.tsv] [--tests DIR]

Points are merged over instances: a line or branch counts as covered when any
instance of its module reached it. Lines come from the spans of the block
points, branches from the if/else and case arms. A source under the folder that no test reached fails the check.

Cover points are named by their label (cover property) or by covergroup,
coverpoint and bin (covergroup bins), and summed over every instance and
bench. Every point of the plan must be in the data, and reached unless the
plan excludes it with a reason. The per-test files in --tests, by default the
folder test/ beside DAT, name the tests that reached each point.
"""

import argparse
import collections
import fnmatch
import glob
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


def cover_name(fields):
    """Name of a user cover point, or None for line and branch points."""
    kind = fields.get("t", "")
    if kind == "user":
        return fields.get("o")
    if kind == "covergroup":
        return fields.get("h")
    return None


def read_plan(path):
    """Plan rows: name, then an optional exclusion reason after a tab."""
    plan = collections.OrderedDict()
    errors = []
    for number, text in enumerate(open(path, encoding="utf-8"), 1):
        text = text.rstrip("\n")
        if not text.strip() or text.startswith("#"):
            continue
        name, _, reason = text.partition("\t")
        name, reason = name.strip(), reason.strip()
        if not name or " " in name:
            errors.append(f"{path}:{number}: cannot parse \"{text}\"")
        elif name in plan:
            errors.append(f"{path}:{number}: {name} listed twice")
        else:
            plan[name] = reason
    return plan, errors


def cover_counts(path):
    counts = collections.defaultdict(int)
    for fields, count in points(path):
        name = cover_name(fields)
        if name:
            counts[name] += count
    return counts


def check_plan(args, merged):
    if not os.path.isfile(args.plan):
        print(f"coverage: FAILED, no test plan {args.plan}")
        return 1
    plan, errors = read_plan(args.plan)
    for error in errors:
        print(f"coverage: {error}")
    if errors or not plan:
        print(f"coverage: FAILED, test plan {args.plan} unreadable or empty")
        return 1

    tests_folder = args.tests or os.path.join(os.path.dirname(args.data), "test")
    reached_by = collections.defaultdict(list)
    for path in sorted(glob.glob(os.path.join(tests_folder, "*.dat"))):
        test = os.path.splitext(os.path.basename(path))[0]
        for name, count in cover_counts(path).items():
            if count:
                reached_by[name].append(test)

    status = 0
    reached = excluded = 0
    print()
    print(f"{'cover point':64s} {'count':>10s}  tests")
    for name, reason in plan.items():
        if name not in merged:
            print(f"{name:64s} {'-':>10s}  MISSING FROM DATA")
            status = 1
            continue
        count = merged[name]
        tests = reached_by.get(name, [])
        shown = ", ".join(tests[:4]) + (f" and {len(tests) - 4} more" if len(tests) > 4 else "")
        if count:
            reached += 1
            note = f"  (excluded, but reached: {reason})" if reason else ""
            print(f"{name:64s} {count:10d}  {shown}{note}")
        elif reason:
            excluded += 1
            print(f"{name:64s} {count:10d}  not reached, excluded: {reason}")
        else:
            print(f"{name:64s} {count:10d}  NOT REACHED")
            status = 1

    unplanned = sorted(set(merged) - set(plan))
    if unplanned:
        print(f"coverage: {len(unplanned)} cover points in the data are not in the plan "
              f"(coverpoints of crosses and the like): {', '.join(unplanned[:6])}"
              + (" ..." if len(unplanned) > 6 else ""))
    missing = sum(1 for name in plan if name not in merged)
    verdict = "met" if status == 0 else "NOT MET"
    print(f"coverage: test plan {reached} of {len(plan)} cover points reached, "
          f"{excluded} not reached and excluded with a reason, {missing} missing from the data, "
          f"{verdict}")
    return status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--root", default="rtl/")
    parser.add_argument("--exclude", action="append", default=[])
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--plan", default="dv/cover/plan.tsv")
    parser.add_argument("--tests", default=None)
    args = parser.parse_args()

    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    covers = collections.defaultdict(int)
    for fields, count in points(args.data):
        name = cover_name(fields)
        if name:
            covers[name] += count
            continue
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

    if check_plan(args, covers):
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
