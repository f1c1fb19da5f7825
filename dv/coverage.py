#!/usr/bin/env python3
# =============================================================================
# coverage.py : merges test coverage and checks it against the plan
# =============================================================================
"""Reads the coverage of the last run of dv/run_tests.py --coverage.

Line and branch coverage count rtl/ only, per unit (folder) and in total, and
fail below the limit. Every test-plan cover point of cpd_plan_chk must be hit.
Exclusions are read from dv/coverage_exclusions.list, each with its reason.
"""
import argparse
import collections
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
RUN = os.path.join(ROOT, "build", "coverage", "run.tsv")
MERGED = os.path.join(ROOT, "build", "coverage", "merged.dat")
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage_exclusions.list")
LIMIT = 90.0
PLAN_SCOPE = "u_plan_chk"
BRANCH_ARMS = {"if", "else", "elsif", "case"}


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def read_run():
    if not os.path.exists(RUN):
        sys.exit("coverage: no coverage run found, run make test first")
    rows = []
    for raw in open(RUN):
        name, status, data = raw.rstrip("\n").split("\t")
        rows.append((name, status, os.path.join(ROOT, data)))
    return rows


def read_exclusions():
    """Returns {kind: [(target, reason)]} for kinds file, lines and cover."""
    found = collections.defaultdict(list)
    errors = []
    for number, raw in enumerate(open(EXCLUSIONS), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3 or fields[0] not in ("file", "lines", "cover"):
            errors.append("%s:%d: expected 'file|lines|cover target reason'" % (EXCLUSIONS, number))
            continue
        found[fields[0]].append((fields[1], fields[2]))
    if errors:
        sys.exit("\n".join(errors))
    return found


def parse_points(path):
    """Yields one dict per coverage point of a verilator_coverage data file."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for raw in open(path, errors="replace"):
        match = pattern.match(raw.rstrip("\n"))
        if not match:
            if raw.startswith("C "):
                sys.exit("coverage: unparsed line in %s: %s" % (path, raw[:120]))
            continue
        point = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                point[key] = value
        point["count"] = int(match.group(2))
        yield point


def line_set(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--limit", type=float, default=LIMIT)
    opts = ap.parse_args()

    rows = read_run()
    exclusions = read_exclusions()
    excluded_files = {target for target, _ in exclusions["file"]}
    excluded_lines = collections.defaultdict(set)
    for target, _ in exclusions["lines"]:
        path, _, span = target.partition(":")
        excluded_lines[path] |= line_set(span)
    excluded_covers = {target: reason for target, reason in exclusions["cover"]}

    # Merge
    data, missing = [], []
    for name, status, path in rows:
        if os.path.exists(path):
            data.append(path)
        else:
            missing.append((name, status))
    if not data:
        sys.exit("coverage: no coverage data in the last run")
    merge = subprocess.run(["verilator_coverage", "--write", MERGED] + data,
                           cwd=ROOT, capture_output=True, text=True)
    if merge.returncode != 0:
        sys.exit("coverage: verilator_coverage failed\n" + merge.stdout + merge.stderr)

    # Points of every instance fold onto their source location
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    seen_files = set()
    for point in parse_points(MERGED):
        path = point.get("f", "")
        kind = point.get("t", "")
        if kind == "user" and PLAN_SCOPE in point.get("h", ""):
            covers[point.get("o", "")] += point["count"]
            continue
        if not path.startswith("rtl/"):
            continue
        seen_files.add(path)
        if path in excluded_files:
            continue
        if kind == "line":
            for number in line_set(point.get("S", point.get("l", ""))):
                if number not in excluded_lines[path]:
                    lines[(path, number)] += point["count"]
        if kind == "branch" or (kind == "line" and point.get("o") in BRANCH_ARMS):
            if int(point.get("l", 0)) not in excluded_lines[path]:
                key = (path, point.get("l"), point.get("n"), point.get("o"))
                branches[key] += point["count"]

    # Per unit
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in lines.items():
        table[unit_of(path)][0] += count > 0
        table[unit_of(path)][1] += 1
    for (path, _, _, _), count in branches.items():
        table[unit_of(path)][2] += count > 0
        table[unit_of(path)][3] += 1
    total = [sum(row[i] for row in table.values()) for i in range(4)]

    print("%d tests, %d with coverage data" % (len(rows), len(data)))
    for name, status in missing:
        print("NO DATA %-40s %s (the simulation ended without writing coverage)" % (name, status))
    print("%-8s %15s %8s %15s %8s" % ("unit", "lines", "%", "branches", "%"))
    for unit in sorted(table):
        row = table[unit]
        print("%-8s %7d/%-7d %7.1f%% %7d/%-7d %7.1f%%" % (
            unit, row[0], row[1], percent(row[0], row[1]), row[2], row[3], percent(row[2], row[3])))
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    print("%-8s %7d/%-7d %7.1f%% %7d/%-7d %7.1f%%" % (
        "total", total[0], total[1], line_pct, total[2], total[3], branch_pct))

    # Exclusions
    for target, reason in exclusions["file"]:
        note = "" if target in seen_files else " (not in the build)"
        print("EXCLUDED file %s%s: %s" % (target, note, reason))
    for target, reason in exclusions["lines"]:
        print("EXCLUDED lines %s: %s" % (target, reason))

    # Plan cover points
    failures = []
    if not covers:
        failures.append("no cover point of %s in the data" % PLAN_SCOPE)
    for name in sorted(covers):
        hit = covers[name] > 0
        if hit:
            note = " (listed as excluded, the exclusion can go)" if name in excluded_covers else ""
            print("COVER %-28s hit %d%s" % (name, covers[name], note))
        elif name in excluded_covers:
            print("COVER %-28s EXCLUDED: %s" % (name, excluded_covers[name]))
        else:
            print("COVER %-28s MISSED" % name)
            failures.append("cover point %s not hit" % name)
    for name in sorted(set(excluded_covers) - set(covers)):
        failures.append("excluded cover point %s does not exist" % name)

    # Verdict
    hit_count = sum(1 for count in covers.values() if count > 0)
    print("FIGURE coverage_line_pct %.1f" % line_pct)
    print("FIGURE coverage_branch_pct %.1f" % branch_pct)
    print("FIGURE coverage_plan_points_hit %d of %d" % (hit_count, len(covers)))
    if line_pct < opts.limit:
        failures.append("line coverage %.1f%% below %.0f%%" % (line_pct, opts.limit))
    if branch_pct < opts.limit:
        failures.append("branch coverage %.1f%% below %.0f%%" % (branch_pct, opts.limit))
    for name, status in missing:
        if status == "PASS":
            failures.append("passing test %s left no coverage data" % name)
    for failure in failures:
        print("FAIL " + failure)
    print("coverage %s" % ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
