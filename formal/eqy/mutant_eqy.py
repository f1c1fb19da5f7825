#!/usr/bin/env python3
# =============================================================================
# mutant_eqy.py : equivalence proofs of surviving mutant rows
# =============================================================================
"""Proves a row of dv/mutants.tsv equivalent to the RTL with eqy.

Gold and gate read the same files, except that the mutated file is taken from
one snapshot under build/eqy/<id>/, unchanged for gold and with the row applied
for gate. With --control the proof is run once more on a change that does alter
the outputs, and that run must fail, to show the proof can see a difference.
"""
import argparse
import csv
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
WORK = os.path.join(ROOT, "build", "eqy")

# Out-of-range constant indices stay warnings, as in the simulator, and no
# array is turned into a memory, so that register names match between designs.
SLANG_FLAGS = "--no-implicit-memories -Wno-error=index-oob"

# -----------------------------------------------------------------------------
# Proofs: top, unit file lists, extra files, control change (old, new line)
# -----------------------------------------------------------------------------
PROOFS = {
    "9": {
        "top":     "cpd_ts_cordic",
        "lists":   [],
        "files":   ["rtl/ts/cpd_ts_cordic.sv"],
        "control": ("20'd5", "20'd6"),
    },
    "26": {
        "top":     "cpd_eq_flat",
        "lists":   ["rtl/common/common.f", "rtl/eq/eq.f"],
        "files":   ["formal/eqy/cpd_eq_flat.sv"],
        "control": ("scaled    = biased >>> 2;", "scaled    = biased >>> 1;"),
    },
}


def read_row(row_id):
    with open(TABLE) as fh:
        for row in csv.DictReader(fh, delimiter="\t"):
            if row["id"] == row_id:
                return row
    return None


def expand(proof):
    files = []
    for path in proof["lists"]:
        for raw in open(os.path.join(ROOT, path)):
            line = raw.split("//", 1)[0].strip()
            if line:
                files.append(line)
    return files + proof["files"]


def find_line(lines, number, old):
    """Index of the line holding old, at its number or, if moved, wherever it is unique."""
    if number is not None and number - 1 < len(lines) and lines[number - 1].strip() == old:
        return number - 1
    found = [n for n, text in enumerate(lines) if text.strip() == old]
    return found[0] if len(found) == 1 else None


def snapshot(source, folder, number, old, new):
    """Gold and gate copies of source in folder, the gate one with old replaced by new."""
    lines = open(os.path.join(ROOT, source)).read().split("\n")
    index = find_line(lines, number, old)
    if index is None:
        return None, None, None
    gold = os.path.join(folder, "gold", source)
    gate = os.path.join(folder, "gate", source)
    for path in (gold, gate):
        os.makedirs(os.path.dirname(path), exist_ok=True)
    open(gold, "w").write("\n".join(lines))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    open(gate, "w").write("\n".join(lines))
    return gold, gate, index + 1


def write_config(path, top, gold_files, gate_files):
    def section(name, files):
        return ("[%s]\nread_slang %s %s --top %s\nprep -top %s\nmemory_map\nopt_clean\n\n"
                % (name, SLANG_FLAGS, " ".join(files), top, top))
    with open(path, "w") as fh:
        fh.write(section("gold", gold_files))
        fh.write(section("gate", gate_files))
        fh.write("[strategy sby]\nuse sby\ndepth 5\nengine smtbmc bitwuzla\n")


def prove(name, top, gold_files, gate_files, jobs):
    """True when eqy proves the two designs equivalent."""
    folder = os.path.join(WORK, name)
    os.makedirs(folder, exist_ok=True)
    config = os.path.join(folder, name + ".eqy")
    write_config(config, top, gold_files, gate_files)
    log = os.path.join(folder, "eqy.log")
    with open(log, "w") as fh:
        rc = subprocess.call(["eqy", "-f", "-j", str(jobs), "-d", os.path.join(folder, "work"),
                              config], cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT)
    text = open(log).read()
    return rc == 0 and "Successfully proved designs equivalent" in text, log


def run(row_id, control, jobs):
    proof = PROOFS.get(row_id)
    row = read_row(row_id)
    if proof is None or row is None:
        print("FAIL row %s has no proof or no table entry" % row_id)
        return False
    files = expand(proof)
    if row["file"] not in files:
        print("FAIL row %s: %s is not read by the proof" % (row_id, row["file"]))
        return False

    # Mutant against the RTL
    folder = os.path.join(WORK, row_id)
    shutil.rmtree(folder, ignore_errors=True)
    gold_file, gate_file, line = snapshot(row["file"], folder, int(row["line"]), row["old"],
                                          row["new"])
    if gold_file is None:
        print("FAIL row %s: no single line of %s holds the old text" % (row_id, row["file"]))
        return False
    if line != int(row["line"]):
        print("note: row %s text found at line %d, not %s" % (row_id, line, row["line"]))
    gold_files = [gold_file if f == row["file"] else f for f in files]
    gate_files = [gate_file if f == row["file"] else f for f in files]
    equal, log = prove(row_id, proof["top"], gold_files, gate_files, jobs)
    print("%s row %s %s:%d equivalent %s (%s)" % ("PASS" if equal else "FAIL", row_id, row["file"],
                                                 line, "yes" if equal else "no",
                                                 os.path.relpath(log, ROOT)))
    if not equal or not control:
        return equal

    # Control change that must be found
    name = row_id + "_control"
    folder = os.path.join(WORK, name)
    shutil.rmtree(folder, ignore_errors=True)
    old, new = proof["control"]
    gold_file, gate_file, line = snapshot(row["file"], folder, None, old, new)
    if gold_file is None:
        print("FAIL row %s: no single line of %s holds '%s'" % (row_id, row["file"], old))
        return False
    gold_files = [gold_file if f == row["file"] else f for f in files]
    gate_files = [gate_file if f == row["file"] else f for f in files]
    control_equal, log = prove(name, proof["top"], gold_files, gate_files, jobs)
    print("%s row %s control at line %d found %s (%s)" % ("FAIL" if control_equal else "PASS",
                                                        row_id, line,
                                                        "no" if control_equal else "yes",
                                                        os.path.relpath(log, ROOT)))
    return not control_equal


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("rows", nargs="*", default=sorted(PROOFS, key=int))
    ap.add_argument("--control", action="store_true")
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    opts = ap.parse_args()
    if shutil.which("eqy") is None:
        print("FAIL eqy not found")
        return 1
    results = [run(row_id, opts.control, opts.jobs) for row_id in opts.rows]
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
