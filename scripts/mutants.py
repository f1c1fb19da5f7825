#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL faults
# =============================================================================
"""Mutation runs on the committed table dv/mutants.tsv.

draw  picks new lines with shuf from the units that have no rows yet and
      appends rows (old text, new text, the test that must catch it).
run   applies each active row to a copy of the tree and runs its test there.

A row is killed when its test fails in the copy (a failed check, an assertion or
the cycle watchdog). A build error or a wall-clock time-out is not a kill and is
reported as such. Rows of units listed in dv/mutants_active.list join the run.
"""
import argparse
import concurrent.futures as cf
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
ACTIVE = os.path.join(ROOT, "dv", "mutants_active.list")
WAIVED = os.path.join(ROOT, "dv", "mutants_waived.list")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"), (">=", ">"),
    ("<=", "<"), (" < ", " <= "), (" > ", " >= "), (" + ", " - "), (" - ", " + "),
    ("1'b1", "1'b0"), ("1'b0", "1'b1"), (">>>", ">>"), ("<<", ">>"), (" & ", " | "),
    (" | ", " & "), ("~", ""), ("!", ""),
]
NONBLOCKING = re.compile(r"^\s*[\w.\[\]:+\-' ]+?\s*<=")
CONTROL = re.compile(r"\b(if|case|state|valid|ready|req|gnt|start|last|first|done|busy|full|empty|"
                     r"count|counter|enable|flush|drop|overrun)\b|_q\s*<=\s*1'b|==|!=")

# Unit directory, its test regex for the run, control and data shares of the 30 draws
UNITS = {
    "regs":  ("regs_.*", 2, 1),
    "fe":    ("fe_.*", 1, 2),
    "ts":    ("ts_.*", 1, 2),
    "fft":   ("fftu_.*|fft_.*", 2, 2),
    "pilot": ("pilot_.*", 1, 2),
    "acq":   ("acq_.*", 2, 1),
    "loop":  ("loop_.*", 1, 1),
    "est":   ("est_.*", 2, 1),
    "eq":    ("eq_.*", 1, 2),
    "fmt":   ("fmt_.*", 2, 1),
    "meas":  ("meas_.*", 1, 1),
}


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as fh:
        return list(csv.DictReader(fh, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as fh:
        out = csv.DictWriter(fh, FIELDS, delimiter="\t", lineterminator="\n")
        out.writeheader()
        out.writerows(rows)


def read_list(path):
    if not os.path.exists(path):
        return {}
    items = {}
    for raw in open(path):
        line = raw.strip()
        if line and not line.startswith("#"):
            key, _, reason = line.partition(" ")
            items[key] = reason.strip()
    return items


def logic_lines(path):
    """Numbered lines that hold logic, outside comments and declarations."""
    lines = []
    in_block = False
    for number, text in enumerate(open(path), start=1):
        code = text.split("//", 1)[0]
        if "/*" in code:
            in_block = True
        if in_block:
            in_block = "*/" not in code
            continue
        stripped = code.strip()
        if not stripped or stripped.startswith(("`", "import", "module", "localparam",
                                                  "parameter", "input", "output", "typedef")):
            continue
        if mutate(code) is not None:
            lines.append((number, code.rstrip("\n")))
    return lines


def mutate(code):
    """First operator of the list that applies, outside a nonblocking assignment."""
    assign = NONBLOCKING.match(code)
    for old, new in OPERATORS:
        start = 0
        while True:
            at = code.find(old, start)
            if at < 0:
                break
            if not (old == "<=" and assign and at == assign.end() - 2):
                return code[:at] + new + code[at + len(old):]
            start = at + len(old)
    return None


def shuf(items, seed):
    """Order items with coreutils shuf from a fixed random source."""
    source = os.path.join(ROOT, "build", "shuf_seed_%s" % seed)
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as fh:
        fh.write((seed * 4096).encode())
    text = "\n".join(items) + "\n"
    out = subprocess.run(["shuf", "--random-source=" + source], input=text, text=True,
                         capture_output=True, check=True).stdout
    return [line for line in out.split("\n") if line]


def draw(_opts):
    rows = read_table()
    taken = {(r["file"], r["old"]) for r in rows}
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for unit, (test, control_share, data_share) in UNITS.items():
        folder = os.path.join(ROOT, "rtl", unit)
        if not os.path.isdir(folder):
            continue
        candidates = {"control": [], "data": []}
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv") or "_rom" in name or "_coef" in name or "_table" in name:
                continue
            rel = os.path.join("rtl", unit, name)
            for number, code in logic_lines(os.path.join(ROOT, rel)):
                kind = "control" if CONTROL.search(code) else "data"
                candidates[kind].append("%s:%d" % (rel, number))
        if not candidates["control"] and not candidates["data"]:
            continue
        # Rows only join the table: a unit's share is topped up after rows left
        wanted = {"control": control_share, "data": data_share}
        for kind in ("control", "data"):
            missing = wanted[kind] - sum(1 for r in rows if r["unit"] == unit and r["kind"] == kind)
            picked = []
            for item in shuf(candidates[kind], unit + kind):
                rel, number = item.rsplit(":", 1)
                text = open(os.path.join(ROOT, rel)).read().split("\n")[int(number) - 1]
                if len(picked) < missing and (rel, text.strip()) not in taken:
                    picked.append(item)
            for item in picked:
                rel, number = item.rsplit(":", 1)
                text = open(os.path.join(ROOT, rel)).read().split("\n")[int(number) - 1]
                mutated = mutate(text.split("//", 1)[0])
                if mutated is not None:
                    rows.append({"id": str(next_id), "unit": unit, "kind": kind, "file": rel,
                                 "line": number, "old": text.strip(), "new": mutated.strip(),
                                 "test": test})
                    next_id += 1
    write_table(rows)
    print("%d rows in %s" % (len(rows), os.path.relpath(TABLE, ROOT)))
    return 0


def run_one(row, jobs):
    work = os.path.join(ROOT, "build", "mutants", row["id"])
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    # Cases are shared read-only through a link, so that each copy stays small
    cases = os.path.join(ROOT, "dv", "tests", "cases")
    for part in ("rtl", "dv", "scripts", "include"):
        if os.path.isdir(os.path.join(ROOT, part)):
            shutil.copytree(os.path.join(ROOT, part), os.path.join(work, part),
                            ignore=lambda folder, names: [n for n in names if n == "__pycache__"
                                                          or os.path.join(folder, n) == cases])
    if os.path.isdir(cases):
        os.symlink(cases, os.path.join(work, "dv", "tests", "cases"))
    path = os.path.join(work, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Edits above the line move it, so look for its text once in the file
        matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    proc = subprocess.run([sys.executable, "dv/run_tests.py", "--jobs", str(jobs), row["test"]],
                          cwd=work, capture_output=True, text=True)
    log = proc.stdout
    open(os.path.join(work, "run.log"), "w").write(log + proc.stderr)
    shutil.rmtree(os.path.join(work, "build"), ignore_errors=True)
    if "build failed" in log:
        return "does not build"
    results = [l.split()[0] for l in log.split("\n") if l[:5] in ("PASS ", "FAIL ", "KNOWN")]
    if not results:
        return "no result"
    if any(r == "FAIL" for r in results):
        if all("wall-clock" in l for l in log.split("\n") if l.startswith("FAIL")):
            return "time-out"
        return "killed"
    return "survived"


def run(opts):
    rows = read_table()
    if not rows:
        print("mutant table missing or empty: %s" % TABLE)
        return 1
    active = read_list(ACTIVE)
    waived = read_list(WAIVED)
    chosen = [r for r in rows if r["unit"] in active and r["id"] not in waived]
    for row in rows:
        if row["id"] in waived:
            print("%-3s %-5s %-7s %-14s %s:%s %s" % (row["id"], row["unit"], row["kind"], "waived",
                                                    row["file"], row["line"], waived[row["id"]]))
    print("%d of %d rows active (units: %s)" % (len(chosen), len(rows), " ".join(sorted(active))))
    if not chosen:
        print("no active mutant rows")
        return 1
    per_job = 2
    with cf.ThreadPoolExecutor(max_workers=max(1, opts.jobs // per_job)) as pool:
        outcomes = list(pool.map(lambda r: run_one(r, per_job), chosen))
    bad = 0
    for row, outcome in zip(chosen, outcomes):
        if outcome != "killed":
            bad += 1
        print("%-3s %-5s %-7s %-14s %s:%s" % (row["id"], row["unit"], row["kind"], outcome,
                                             row["file"], row["line"]))
    killed = sum(1 for o in outcomes if o == "killed")
    print("FIGURE mutants_killed %d of %d run, %d waived" % (killed, len(chosen), len(waived)))
    # Rows proved equivalent do not count against the two waivers
    if sum(1 for reason in waived.values() if not reason.startswith("Proved equivalent")) > 2:
        print("more than two waivers")
        return 1
    return 1 if bad else 0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("action", choices=["draw", "run"])
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    opts = ap.parse_args()
    return draw(opts) if opts.action == "draw" else run(opts)


if __name__ == "__main__":
    sys.exit(main())
