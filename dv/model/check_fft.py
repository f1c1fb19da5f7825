#!/usr/bin/env python3
# =============================================================================
# check_fft.py : drained FFT cells against the bit-true model
# =============================================================================
"""Compares fft_out.txt of an FFT unit test with the bit-true FFT of the
samples in fft_in.txt. fft_in.txt lines are "symbol n i q", fft_out.txt lines
are "E symbol exponent" and "C symbol span i q". Exits nonzero on any
difference in a drained cell or an exponent."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import bt_fft        # noqa: E402
from model import c2            # noqa: E402


def read_inputs(path):
    rows = np.loadtxt(path, dtype=np.int64, ndmin=2)
    symbols = {}
    for symbol in np.unique(rows[:, 0]):
        part = rows[rows[:, 0] == symbol]
        if len(part) != c2.FFT_N:
            raise SystemExit("FAIL symbol %d has %d input samples" % (symbol, len(part)))
        i = np.zeros(c2.FFT_N, dtype=np.int64)
        q = np.zeros(c2.FFT_N, dtype=np.int64)
        i[part[:, 1]] = part[:, 2]
        q[part[:, 1]] = part[:, 3]
        symbols[int(symbol)] = (i, q)
    return symbols


def read_outputs(path):
    exponents = {}
    cells = {}
    for line in open(path):
        fields = line.split()
        if fields and fields[0] == "E":
            exponents[int(fields[1])] = int(fields[2])
        elif fields and fields[0] == "C":
            symbol, span = int(fields[1]), int(fields[2])
            cells.setdefault(symbol, {})[span] = (int(fields[3]), int(fields[4]))
    return exponents, cells


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--inputs", default="fft_in.txt")
    parser.add_argument("--outputs", default="fft_out.txt")
    parser.add_argument("--label", default="fft")
    args = parser.parse_args()
    inputs = read_inputs(args.inputs)
    exponents, cells = read_outputs(args.outputs)
    errors = 0
    differing = 0
    compared = 0
    for symbol, drained in sorted(cells.items()):
        if symbol not in inputs:
            print("FAIL symbol %d drained but never written" % symbol)
            errors += 1
            continue
        mant_r, mant_i, exponent, _ = bt_fft.transform(*inputs[symbol])
        span_r, span_i = bt_fft.span(mant_r, mant_i)
        if exponents.get(symbol) != exponent:
            print("FAIL symbol %d exponent %s, model %d" % (symbol, exponents.get(symbol), exponent))
            errors += 1
        for span, (cell_i, cell_q) in sorted(drained.items()):
            compared += 1
            if (cell_i, cell_q) != (span_r[span], span_i[span]):
                if differing < 5:
                    print("FAIL symbol %d span %d: %d %d, model %d %d" % (
                        symbol, span, cell_i, cell_q, span_r[span], span_i[span]))
                differing += 1
    print("FIGURE %s_bit_true_mismatches %d" % (args.label, differing))
    print("compared %d cells of %d symbols" % (compared, len(cells)))
    if differing or errors or not compared:
        print("FAIL %d cells differ from the bit-true model" % differing)
        sys.exit(1)


if __name__ == "__main__":
    main()
