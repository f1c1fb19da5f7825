#!/usr/bin/env python3
# =============================================================================
# check_dump.py : bit-exact check of drained symbols against the model
# =============================================================================
"""Reads the testbench dump (S blocks of samples, D blocks of drained cells,
G blocks of CIR grids, R blocks of CIR streams) and compares every drained
cell, CIR bin and exponent with the bit-true model. CIR streams are also
measured against NumPy's inverse FFT."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fft_model  # noqa: E402

SPAN_CELLS = 3600
SPAN_HALF = 1800
MIN_SQNR_DB = 60.0


def read_block(lines, pos, count):
    return [tuple(map(int, lines[pos + n].split())) for n in range(count)]


def read_dump(path):
    samples, drains, grids, cirs = {}, [], {}, []
    with open(path) as handle:
        lines = handle.read().split("\n")
    pos = 0
    while pos < len(lines):
        fields = lines[pos].split()
        pos += 1
        if not fields:
            continue
        if fields[0] == "S":
            samples[int(fields[1])] = read_block(lines, pos, fft_model.N)
            pos += fft_model.N
        elif fields[0] == "D":
            drains.append((int(fields[1]), int(fields[2]), read_block(lines, pos, SPAN_CELLS)))
            pos += SPAN_CELLS
        elif fields[0] == "G":
            grids[int(fields[1])] = read_block(lines, pos, fft_model.CIR_N)
            pos += fft_model.CIR_N
        elif fields[0] == "R":
            cirs.append((int(fields[1]), int(fields[2]), read_block(lines, pos, fft_model.CIR_N)))
            pos += fft_model.CIR_N
    return samples, drains, grids, cirs


def check_cirs(grids, cirs):
    """Returns the mismatch count and the lowest SQNR of the CIR streams."""
    mismatches = 0
    worst = float("inf")
    for slot, exponent, bins in cirs:
        grid = grids[slot]
        grid_i = [v[0] for v in grid]
        grid_q = [v[1] for v in grid]
        cir_i, cir_q, model_exp, _ = fft_model.cir_transform(grid_i, grid_q)
        if model_exp != exponent:
            print("FAIL grid %d exponent %d, model %d" % (slot, exponent, model_exp))
            mismatches += 1
        for m, (bin_i, bin_q) in enumerate(bins):
            if (bin_i, bin_q) != (cir_i[m], cir_q[m]):
                if mismatches < 10:
                    print("FAIL grid %d bin %d (%d, %d), model (%d, %d)"
                          % (slot, m, bin_i, bin_q, cir_i[m], cir_q[m]))
                mismatches += 1
        reference = np.fft.ifft(np.asarray(grid_i, float) + 1j * np.asarray(grid_q, float))
        reference *= fft_model.CIR_N
        measured = np.array([complex(b[0], b[1]) for b in bins])
        measured *= 2.0 ** (exponent - fft_model.CIR_EXP_OFFSET)
        error = np.sum(np.abs(measured - reference) ** 2)
        signal = np.sum(np.abs(reference) ** 2)
        sqnr = float("inf") if error == 0 else 10.0 * np.log10(signal / error)
        print("grid %d exponent %d sqnr %.2f dB" % (slot, exponent, sqnr))
        worst = min(worst, sqnr)
    return mismatches, worst


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump")
    parser.add_argument("--min-cir", type=int, default=0, help="CIR streams the test must give")
    opts = parser.parse_args()
    samples, drains, grids, cirs = read_dump(opts.dump)
    if not drains and not cirs:
        print("FAIL no drained symbol and no CIR in the dump")
        return 1
    mismatches = 0
    for slot, exponent, cells in drains:
        block = samples[slot]
        mant_i, mant_q, model_exp, _ = fft_model.transform([v[0] for v in block],
                                                           [v[1] for v in block])
        if model_exp != exponent:
            print("FAIL slot %d exponent %d, model %d" % (slot, exponent, model_exp))
            mismatches += 1
        for span, (cell_i, cell_q) in enumerate(cells):
            fft_bin = (span - SPAN_HALF) % fft_model.N
            if (cell_i, cell_q) != (mant_i[fft_bin], mant_q[fft_bin]):
                if mismatches < 10:
                    print("FAIL slot %d span %d cell (%d, %d), model (%d, %d)"
                          % (slot, span, cell_i, cell_q, mant_i[fft_bin], mant_q[fft_bin]))
                mismatches += 1
    print("%d drained symbols, %d mismatches" % (len(drains), mismatches))
    failed = mismatches > 0
    if len(cirs) < opts.min_cir:
        print("FAIL %d CIR streams, at least %d expected" % (len(cirs), opts.min_cir))
        failed = True
    if cirs:
        cir_mismatches, worst = check_cirs(grids, cirs)
        print("%d CIR streams, %d mismatches" % (len(cirs), cir_mismatches))
        print("FIGURE fftu_cir_sqnr_db %.1f" % worst)
        if worst < MIN_SQNR_DB:
            print("FAIL CIR SQNR %.1f dB below %.1f dB" % (worst, MIN_SQNR_DB))
            failed = True
        failed = failed or cir_mismatches > 0
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
