#!/usr/bin/env python3
# =============================================================================
# check_dump.py : bit-exact check of drained symbols against the model
# =============================================================================
"""Reads the testbench dump (S blocks of samples, D blocks of drained cells)
and compares every drained cell and exponent with the bit-true model."""
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fft_model  # noqa: E402

SPAN_CELLS = 3600
SPAN_HALF = 1800


def read_dump(path):
    samples, drains = {}, []
    with open(path) as handle:
        lines = handle.read().split("\n")
    pos = 0
    while pos < len(lines):
        fields = lines[pos].split()
        pos += 1
        if not fields:
            continue
        if fields[0] == "S":
            block = [tuple(map(int, lines[pos + n].split())) for n in range(fft_model.N)]
            samples[int(fields[1])] = block
            pos += fft_model.N
        elif fields[0] == "D":
            block = [tuple(map(int, lines[pos + n].split())) for n in range(SPAN_CELLS)]
            drains.append((int(fields[1]), int(fields[2]), block))
            pos += SPAN_CELLS
    return samples, drains


def main():
    samples, drains = read_dump(sys.argv[1])
    if not drains:
        print("FAIL no drained symbol in the dump")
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
    return 1 if mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
