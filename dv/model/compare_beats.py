#!/usr/bin/env python3
# =============================================================================
# compare_beats.py : output beats of a top-level run against a case
# =============================================================================
"""Summarizes how the beats of out_cells.txt (the last run after any reset)
differ from expected.txt of a case: count, largest I/Q and weight difference,
first differing beat with its symbol and carrier, and MER against
tx_cells.txt for both the run and expected.txt."""

import argparse
import math
import os
import sys


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def read_beats(path, last_run=True):
    runs = [[]]
    for line in open(path):
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if fields[0] == "R":
            runs.append([])
            continue
        runs[-1].append((int(fields[0], 16), int(fields[1], 16), int(fields[2])))
    return runs[-1] if last_run else [beat for run in runs for beat in run]


def fields(beat):
    tdata, tuser, tlast = beat
    return {"i": signed16(tdata & 0xFFFF), "q": signed16(tdata >> 16), "weight": tuser & 0xFF,
            "k": (tuser >> 8) & 0xFFFFF, "seq": (tuser >> 28) & 0xFFFF,
            "preamble": (tuser >> 44) & 1, "tlast": tlast}


def read_tx(path):
    cells = {}
    for line in open(path):
        parts = line.split()
        if len(parts) == 4:
            cells[(int(parts[0]), int(parts[1]))] = complex(float(parts[2]), float(parts[3]))
    return cells


def mer_db(beats, tx):
    signal = 0.0
    error = 0.0
    for beat in beats:
        cell = fields(beat)
        sent = tx.get((cell["seq"], cell["k"]))
        if cell["preamble"] or sent is None:
            continue
        signal += abs(sent) ** 2
        error += abs(complex(cell["i"], cell["q"]) / 2048.0 - sent) ** 2
    if signal == 0.0:
        return None
    return math.inf if error == 0.0 else 10.0 * math.log10(signal / error)


def compare(run, expected):
    summary = {"run": len(run), "expected": len(expected), "differ": 0, "tag_differ": 0,
               "max_iq": 0, "max_weight": 0, "first": None}
    for index, (got, want) in enumerate(zip(run, expected)):
        if got == want:
            continue
        summary["differ"] += 1
        a = fields(got)
        b = fields(want)
        tags = ("k", "seq", "preamble", "tlast")
        if any(a[name] != b[name] for name in tags):
            summary["tag_differ"] += 1
        summary["max_iq"] = max(summary["max_iq"], abs(a["i"] - b["i"]), abs(a["q"] - b["q"]))
        summary["max_weight"] = max(summary["max_weight"], abs(a["weight"] - b["weight"]))
        if summary["first"] is None:
            summary["first"] = (index, b["seq"], b["k"], a, b)
    return summary


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, help="case folder")
    parser.add_argument("--log", required=True, help="out_cells.txt of the run")
    args = parser.parse_args()
    expected = read_beats(os.path.join(args.case, "expected.txt"))
    run = read_beats(args.log)
    tx = read_tx(os.path.join(args.case, "tx_cells.txt"))
    summary = compare(run, expected)
    name = os.path.basename(os.path.normpath(args.case))
    print("%s: %d beats, expected %d, %d differ (%d in tags), largest I/Q difference %d LSB,"
          " largest weight difference %d" % (
              name, summary["run"], summary["expected"], summary["differ"],
              summary["tag_differ"], summary["max_iq"], summary["max_weight"]))
    if summary["first"] is not None:
        index, seq, k, got, want = summary["first"]
        print("  first difference at beat %d, symbol %d, carrier %d: run %s, model %s" % (
            index, seq, k, (got["i"], got["q"], got["weight"]),
            (want["i"], want["q"], want["weight"])))
    run_mer = mer_db(run, tx)
    model_mer = mer_db(expected, tx)
    print("  MER run %s dB, model %s dB" % (
        "n/a" if run_mer is None else "%.2f" % run_mer,
        "n/a" if model_mer is None else "%.2f" % model_mer))
    bad = summary["differ"] or summary["run"] != summary["expected"]
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
