#!/usr/bin/env python3
# =============================================================================
# ratio_check.py : per-symbol correlation ratios against the model
# =============================================================================
"""Recomputes the correlation ratio at the last useful sample of every framed
symbol from the stimulus, with the time synchronizer model's arithmetic, and
compares the reports that the testbench logged in ratio.txt."""
import sys

import numpy as np

import ts_model


def main():
    i = np.array([int(v, 16) for v in open("stimulus_i.hex")], dtype=np.int64)
    q = np.array([int(v, 16) for v in open("stimulus_q.hex")], dtype=np.int64)
    i = np.where(i >= 1 << 15, i - (1 << 16), i)
    q = np.where(q >= 1 << 15, q - (1 << 16), q)
    a_i, a_q = ts_model.shorten(i), ts_model.shorten(q)
    count = a_i.size
    b_i = np.zeros(count, np.int64)
    b_q = np.zeros(count, np.int64)
    b_i[ts_model.FFT_N:] = a_i[:-ts_model.FFT_N]
    b_q[ts_model.FFT_N:] = a_q[:-ts_model.FFT_N]
    valid = np.arange(count) >= ts_model.FFT_N
    re = np.where(valid, a_i * b_i + a_q * b_q, 0)
    im = np.where(valid, a_q * b_i - a_i * b_q, 0)
    en = np.where(valid, a_i ** 2 + a_q ** 2 + b_i ** 2 + b_q ** 2, 0)
    tables = {}
    for gi128, guard in ((0, 64), (1, 32)):
        p_re, p_im, energy = (ts_model.running_sum(t, guard) for t in (re, im, en))
        x, _ = ts_model.cordic(p_re, p_im)
        tables[gi128] = ((x * ts_model.INVERSE_GAIN) >> 16, energy)

    reports = [[int(w) for w in line.split()[1:]] for line in open("ratio.txt")
               if line.startswith("ratio")]
    mismatches = 0
    for seq, value, sample, gi128 in reports:
        magnitude, energy = tables[gi128]
        expected = ts_model.ratio(int(magnitude[sample]), int(energy[sample]))
        if value != expected:
            mismatches += 1
            if mismatches <= 5:
                print("FAIL symbol %d at sample %d: ratio %d, model %d"
                      % (seq, sample, value, expected))
    values = [r[1] for r in reports]
    print("FIGURE ts_symbol_ratios %d" % len(reports))
    if values:
        print("FIGURE ts_symbol_ratio_min %.4f" % (min(values) / 65536))
    print("ratio reports %d, mismatches %d" % (len(reports), mismatches))
    return 1 if mismatches or not reports else 0


if __name__ == "__main__":
    sys.exit(main())
