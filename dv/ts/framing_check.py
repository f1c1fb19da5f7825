#!/usr/bin/env python3
# =============================================================================
# framing_check.py : automatic framing against the model
# =============================================================================
import sys

import numpy as np

import ts_model

FFT_N = ts_model.FFT_N
THRESHOLD = int(0.6 * 65536)
SEARCH = 2


def read_stimulus():
    values = []
    for name in ("stimulus_i.hex", "stimulus_q.hex"):
        v = np.array([int(w, 16) for w in open(name)], dtype=np.int64)
        values.append(np.where(v >= 1 << 15, v - (1 << 16), v))
    return values


def magnitude_energy(i, q, guard):
    a_i, a_q = ts_model.shorten(i), ts_model.shorten(q)
    b_i = np.zeros(a_i.size, np.int64)
    b_q = np.zeros(a_q.size, np.int64)
    b_i[FFT_N:] = a_i[:-FFT_N]
    b_q[FFT_N:] = a_q[:-FFT_N]
    valid = np.arange(a_i.size) >= FFT_N
    re = np.where(valid, a_i * b_i + a_q * b_q, 0)
    im = np.where(valid, a_q * b_i - a_i * b_q, 0)
    en = np.where(valid, a_i ** 2 + a_q ** 2 + b_i ** 2 + b_q ** 2, 0)
    p_re, p_im, energy = (ts_model.running_sum(t, guard) for t in (re, im, en))
    x, _ = ts_model.cordic(p_re, p_im)
    return (x * ts_model.INVERSE_GAIN) >> 16, energy


def read_log():
    reports, writes, ratios, slips = [], [], [], []
    for line in open("framed.txt"):
        kind, *fields = line.split()
        values = [int(w) for w in fields]
        if kind == "b":
            reports.append(values)
        elif kind == "w":
            writes.append(values)
        elif kind == "r":
            ratios.append(values)
        elif kind == "s":
            slips.append(values)
    return reports, writes, ratios, slips


def main():
    i, q = read_stimulus()
    count = i.size
    errors = []

    # Start rule
    acquired = []
    ts_model.detect(ts_model.window_peaks(i, q), THRESHOLD, True, 0, acquired)
    if not acquired:
        print("FAIL no guard acquired by the model")
        return 1
    end, gi128, first, frac = acquired[0]
    guard = 32 if gi128 else 64
    length = FFT_N + guard
    backoff = guard // 16
    earliest = end + 1 + guard // 2
    target = (first - guard - backoff) % length
    start = earliest + (target - earliest) % length
    print("model: window ends at %d, first useful %d, guard %d, first boundary %d"
          % (end, first, guard, start))

    # Boundaries, each applying the last slip requested before it
    reports, writes, ratios, slips = read_log()
    boundaries, moves = [], []
    bound, waiting, used = start, None, 0
    while bound < count:
        while used < len(slips) and slips[used][1] < bound:
            waiting = slips[used][2] if slips[used][0] else -slips[used][2]
            used += 1
        move = waiting or 0
        waiting = None
        boundaries.append(bound)
        moves.append(move)
        bound += length + move

    # Boundary reports
    if len(reports) != len(boundaries):
        errors.append("%d boundary reports, model %d" % (len(reports), len(boundaries)))
    if frac >= 1 << 15:
        frac -= 1 << 16
    offset = 0
    for seq, (report, bound, move) in enumerate(zip(reports, boundaries, moves)):
        offset += move
        expected = [bound, 1, seq, bound, bound + length + move, offset, gi128, frac]
        if report != expected:
            errors.append("report %d: %s, model %s" % (seq, report, expected))

    # Useful parts, rotated by the back-off
    symbols = []
    for start_flag, index, value_i, value_q, _ in writes:
        if start_flag:
            symbols.append([])
        if symbols:
            symbols[-1].append((index, value_i, value_q))
    complete = [(b, v) for b, v in zip(boundaries, moves) if b + v + guard + FFT_N - 1 < count]
    if len(symbols) < len(complete):
        errors.append("%d symbols written, model %d" % (len(symbols), len(complete)))
    checked = 0
    for seq, (bound, move) in enumerate(complete[:len(symbols)]):
        useful = bound + guard + backoff + move
        got = symbols[seq]
        if len(got) != FFT_N:
            errors.append("symbol %d: %d writes" % (seq, len(got)))
            continue
        for j, (index, value_i, value_q) in enumerate(got):
            n = useful + j if j < FFT_N - backoff else useful + j - FFT_N
            if index != j or value_i != i[n] or value_q != q[n]:
                errors.append("symbol %d write %d: index %d data %d %d, model sample %d %d %d"
                              % (seq, j, index, value_i, value_q, n, i[n], q[n]))
                break
        checked += 1

    # Symbol ratios at the last useful sample of the detected timing, and the
    # first largest metric within two samples of it
    magnitude, energy = magnitude_energy(i, q, guard)
    metric = magnitude - (energy >> 1)
    expected_ratios = []
    for seq, (bound, move) in enumerate(zip(boundaries, moves)):
        last = bound + guard + backoff + move + FFT_N - 1
        if last + SEARCH < count:
            around = metric[last - SEARCH:last + SEARCH + 1]
            expected_ratios.append([seq, ts_model.ratio(int(magnitude[last]), int(energy[last])),
                                    int(np.argmax(around)) - SEARCH])
    if ratios != expected_ratios:
        errors.append("ratios %s, model %s" % (ratios[:6], expected_ratios[:6]))

    print("FIGURE ts_auto_first_boundary %d" % start)
    print("FIGURE ts_auto_start_after_window %d" % (start - end - 1))
    print("FIGURE ts_auto_symbols_checked %d" % checked)
    print("FIGURE ts_auto_ratios_checked %d" % len(ratios))
    print("FIGURE ts_auto_slips %d" % sum(1 for v in moves if v))
    print("peak offsets " + " ".join(str(r[2]) for r in ratios))
    for text in errors[:8]:
        print("FAIL " + text)
    return 1 if errors or not checked else 0


if __name__ == "__main__":
    sys.exit(main())
