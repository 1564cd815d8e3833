#!/usr/bin/env python3
# =============================================================================
# check.py
# Merges coverage data and checks the RTL figures
# =============================================================================

import argparse
import collections
import os
import re
import subprocess
import sys

RTL_PREFIX = "rtl/"
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*$", re.M)

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------


def read_points(path):
    # One line per point: C '<field-separated keys>' count
    points = []
    with open(path, errors="replace") as f:
        for line in f:
            if not line.startswith("C '"):
                continue
            key, _, count = line[3:].rstrip("\n").rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            fields["count"] = int(count)
            points.append(fields)
    return points


def read_exclusions(path):
    rules = []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 3)
            if len(words) < 4:
                sys.exit(f"{path}:{number}: expected 'file first[-last] kind reason'")
            first, _, last = words[1].partition("-")
            rules.append({"where": f"{path}:{number}", "file": words[0], "first": int(first),
                          "last": int(last or first), "kind": words[2], "reason": words[3],
                          "used": 0})
    return rules


def excluded(point, rules):
    line = int(point.get("l", 0))
    for rule in rules:
        if (point["f"] == rule["file"] and rule["first"] <= line <= rule["last"]
                and rule["kind"] in ("*", point.get("o"))):
            rule["used"] += 1
            return True
    return False

# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------


def merge_instances(points, kind):
    # Instances and builds of one source location count as one point
    merged = collections.defaultdict(int)
    for p in points:
        if p.get("t") == kind:
            merged[(p["f"], int(p.get("l", 0)), p.get("n", ""), p.get("o", ""))] += p["count"]
    return merged


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Merge coverage data and check the RTL figures")
    parser.add_argument("data", nargs="+", help="coverage .dat files")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--covers", required=True, help="source holding the cover statements")
    parser.add_argument("--runner-log", help="log of dv/run_tests.py --coverage")
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    problems = []

    # Every run that passed must have left its data
    if args.runner_log:
        names = {os.path.basename(path) for path in args.data}
        with open(args.runner_log) as f:
            for line in f:
                match = re.match(r"^(PASS|KNOWN) (\S+)", line)
                if not match or (match.group(1) == "KNOWN" and "(passes)" not in line):
                    continue
                if match.group(2).replace("/", "_") + ".dat" not in names:
                    problems.append(f"no coverage data from {match.group(2)}")

    # Merge and annotate with the standard tool
    merged_path = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged_path] + args.data, check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-points", merged_path], check=True, stdout=subprocess.DEVNULL)

    points = read_points(merged_path)
    rules = read_exclusions(args.exclusions)
    rtl = [p for p in points if p.get("f", "").startswith(RTL_PREFIX)]
    kept = []
    left_out = set()
    for p in rtl:
        if excluded(p, rules):
            left_out.add((p["f"], p.get("l"), p.get("n"), p.get("o"), p.get("t")))
        else:
            kept.append(p)
    for rule in rules:
        if rule["used"] == 0:
            problems.append(f"exclusion {rule['where']} matches no point")

    # Line and branch figures per file
    lines = merge_instances(kept, "line")
    branches = merge_instances(kept, "branch")
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    for index, points_of in ((0, lines), (2, branches)):
        for key, count in points_of.items():
            table[key[0]][index] += count > 0
            table[key[0]][index + 1] += 1
    missed_path = os.path.join(args.out, "missed.txt")
    with open(missed_path, "w") as f:
        for kind, points_of in (("line", lines), ("branch", branches)):
            for key, count in sorted(points_of.items()):
                if count == 0:
                    f.write(f"{key[0]}:{key[1]} {kind} {key[3]}\n")

    print(f"{'File':32s} {'Lines':>16s} {'Branches':>16s}")
    totals = [0, 0, 0, 0]
    for name in sorted(table):
        row = table[name]
        totals = [a + b for a, b in zip(totals, row)]
        print(f"{name:32s} {row[0]:5d}/{row[1]:5d} {percent(row[0], row[1]):5.1f}% "
              f"{row[2]:5d}/{row[3]:5d} {percent(row[2], row[3]):5.1f}%")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    print(f"{'Total':32s} {totals[0]:5d}/{totals[1]:5d} {line_pct:5.1f}% "
          f"{totals[2]:5d}/{totals[3]:5d} {branch_pct:5.1f}%")
    print(f"{len(left_out)} RTL points excluded by {len(rules)} rules, "
          f"uncovered points in {missed_path}")
    if line_pct < args.min_line:
        problems.append(f"line coverage {line_pct:.1f}% below {args.min_line:.0f}%")
    if branch_pct < args.min_branch:
        problems.append(f"branch coverage {branch_pct:.1f}% below {args.min_branch:.0f}%")

    # Cover statements, each hit at least once
    with open(args.covers) as f:
        labels = COVER_LABEL.findall(f.read())
    hits = collections.defaultdict(int)
    for p in points:
        if p.get("t") == "user" and p.get("f") == args.covers:
            hits[p.get("o", "").split(".")[-1]] += p["count"]
    if not labels:
        problems.append(f"no cover statements in {args.covers}")
    for label in labels:
        state = "missing" if label not in hits else hits[label]
        print(f"cover {label:28s} {state}")
        if label not in hits or hits[label] == 0:
            problems.append(f"cover point {label} not hit")

    for problem in problems:
        print(f"FAIL {problem}")
    print("coverage: " + ("FAIL" if problems else "pass"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
