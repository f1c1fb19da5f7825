#!/usr/bin/env python3
# =============================================================================
# check_outlier.py : estimator outputs against the bit-true model, tone cases
# =============================================================================
"""Compares every output word of an estimator dump with dv/model/bt_est.

Used by the outlier tests, whose tone on a grid pilot must be replaced. The
test fails unless the model replaces at least the given number of pilots.
"""
import argparse
import os
import sys

import numpy as np

ROOT = os.environ.get("CPD_ROOT", os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.join(ROOT, "dv", "est"))

import est_model          # noqa: E402
from model import bt_est  # noqa: E402

FIELDS = ("i", "q", "h_i", "h_q", "nvar", "nvar_exp", "cls")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump")
    parser.add_argument("--replaced", type=int, default=1,
                        help="fewest pilots the model must replace")
    opts = parser.parse_args()
    config, segments, _, _ = est_model.parse(opts.dump)
    if config is None or len(segments) != 1 or not segments[0][0]:
        print("FAIL check_outlier: the dump must hold one run without a reset")
        return 1
    cfg = {"window_start": config.window_start, "kmin": config.kmin, "kmax": config.kmax,
           "notches": config.notches, "fclass_force": config.fclass_force,
           "man_fclass": config.man_fclass, "manual": 1}

    # Count the replacements the model makes
    replaced = []
    replace = bt_est.replace_outliers

    def counted(seq_i, seq_q, pilots, fclass):
        before = (list(seq_i), list(seq_q))
        standing = replace(seq_i, seq_q, pilots, fclass)
        replaced.extend(j for j in range(len(seq_i))
                        if (seq_i[j], seq_q[j]) != (before[0][j], before[1][j]))
        return standing

    bt_est.replace_outliers = counted

    symbols, outputs, _ = segments[0]
    model = bt_est.Estimator(cfg)
    expected = []
    for sym in symbols:
        if sym["desc"]["preamble"]:
            print("FAIL check_outlier: preamble symbols are not handled")
            return 1
        cells = np.array(sym["cells"])
        fields = model.symbol(sym["desc"], cells[:, 0], cells[:, 1], np.array(sym["cls"]),
                              np.array(sym["sign"]))
        expected += [[s] + [int(fields[name][s]) for name in FIELDS]
                     for s in range(len(sym["cells"]))]

    errors = 0
    if len(outputs) != len(expected):
        print("FAIL check_outlier: %d cells received, %d expected" % (len(outputs), len(expected)))
        errors += 1
    for got, want in zip(outputs, expected):
        if got != want:
            errors += 1
            if errors <= 10:
                print("FAIL check_outlier: got %s, model %s" % (got, want))
    print("FIGURE est_outlier_replaced %d" % len(replaced))
    print("FIGURE est_outlier_mismatches %d" % errors)
    if len(replaced) < opts.replaced:
        print("FAIL check_outlier: %d pilots replaced, at least %d expected" % (
            len(replaced), opts.replaced))
        errors += 1
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
