#!/usr/bin/env python3
# =============================================================================
# fft_ref.py : NumPy reference and SQNR check for the FFT engine
# =============================================================================
"""Compares the drained FFT cells of one test with numpy.fft.fft.

Reads fft_in.txt (symbol, n, i, q) and fft_out.txt (E symbol exponent lines
and C symbol span i q lines) from the test folder. A drained mantissa m of a
symbol with block exponent e stands for m * 2^(e - E0) of the forward DFT.
"""
import argparse
import sys

import numpy as np

FFT_N = 4096
SPAN_CELLS = 3600
SPAN_HALF = 1800


def read_input(path):
    rows = np.loadtxt(path, dtype=np.int64, ndmin=2)
    symbols = {}
    for symbol in np.unique(rows[:, 0]):
        part = rows[rows[:, 0] == symbol]
        x = np.zeros(FFT_N, dtype=complex)
        x[part[:, 1]] = part[:, 2] + 1j * part[:, 3]
        if len(part) != FFT_N:
            raise ValueError("symbol %d has %d input samples" % (symbol, len(part)))
        symbols[int(symbol)] = x
    return symbols


def read_output(path):
    exponents = {}
    cells = {}
    for line in open(path):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "E":
            exponents[int(fields[1])] = int(fields[2])
        elif fields[0] == "C":
            symbol, span = int(fields[1]), int(fields[2])
            cells.setdefault(symbol, np.full(SPAN_CELLS, np.nan, dtype=complex))
            cells[symbol][span] = int(fields[3]) + 1j * int(fields[4])
    return exponents, cells


def sqnr_db(reference, measured):
    error = np.sum(np.abs(measured - reference) ** 2)
    signal = np.sum(np.abs(reference) ** 2)
    if error == 0:
        return float("inf")
    return 10.0 * np.log10(signal / error)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--e0", type=int, help="exponent offset E0 of the datapath section")
    parser.add_argument("--min-db", type=float, default=60.0)
    opts = parser.parse_args()

    inputs = read_input("fft_in.txt")
    exponents, cells = read_output("fft_out.txt")
    bins = (np.arange(SPAN_CELLS) - SPAN_HALF) % FFT_N

    ok = True
    documented = []
    fitted = []
    for symbol, x in sorted(inputs.items()):
        if symbol not in cells or symbol not in exponents:
            print("FAIL symbol %d: no drained cells or exponent" % symbol)
            ok = False
            continue
        drained = cells[symbol]
        if np.isnan(drained).any():
            print("FAIL symbol %d: %d span cells missing" % (symbol, np.isnan(drained).sum()))
            ok = False
            continue
        reference = np.fft.fft(x)[bins]

        # Least-squares real scale, reported for comparison only
        scale = np.real(np.vdot(drained, reference)) / np.real(np.vdot(drained, drained))
        fitted.append(sqnr_db(reference, scale * drained))

        if opts.e0 is not None:
            value = sqnr_db(reference, drained * 2.0 ** (exponents[symbol] - opts.e0))
            documented.append(value)
            print("symbol %d exponent %d sqnr %.2f dB (fitted %.2f dB, scale 2^%.4f)" % (
                symbol, exponents[symbol], value, fitted[-1], np.log2(abs(scale))))
        else:
            print("symbol %d exponent %d fitted sqnr %.2f dB (scale 2^%.4f)" % (
                symbol, exponents[symbol], fitted[-1], np.log2(abs(scale))))

    if fitted:
        print("FIGURE fft_sqnr_fit_%s_db %.2f" % (opts.case, min(fitted)))
    if opts.e0 is None:
        print("FAIL no documented exponent offset E0 given, the SQNR criterion cannot run")
        return 1
    if not documented or not ok:
        return 1
    worst = min(documented)
    print("FIGURE fft_sqnr_%s_db %.2f" % (opts.case, worst))
    if worst < opts.min_db:
        print("FAIL SQNR %.2f dB below %.1f dB" % (worst, opts.min_db))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
