#!/usr/bin/env python3
# =============================================================================
# int_model.py : integer offset search cases and their expected decisions
# =============================================================================
import argparse

import numpy as np

FFT_N = 4096
KL1 = 3408
MARGIN = 96
SPAN_HALF = 1800
CP_INDEX = [96, 216, 306, 390, 450, 486, 780, 804, 924, 1026, 1224, 1422, 1554, 1620, 1680,
            1902, 1956, 2016, 2142, 2220, 2310, 2424, 2466, 2736, 3048, 3126, 3156, 3228, 3294,
            3366]
RANGE = 50
SIDE = RANGE + 2
MIN_VOTES = 8
THRESHOLD = 768            # 3.0 in Q8.8
DATA_LEVEL = 20000
PILOT_LEVEL = DATA_LEVEL * 7 * 816 // (3 * 1000)
TONE_LEVEL = 120000


def span_bin(span):
    return (span + FFT_N - SPAN_HALF) % FFT_N


def cp_list(window_start, kmin, kmax):
    spans = []
    for span in range(MARGIN, MARGIN + KL1):
        carrier = window_start - MARGIN + span
        if kmin <= carrier <= kmax and carrier % KL1 in CP_INDEX:
            spans.append(span)
    return spans


# -----------------------------------------------------------------------------
# Search rule
# -----------------------------------------------------------------------------
def search(bins_i, bins_q, spans, threshold=THRESHOLD):
    votes = [0] * (2 * RANGE + 1)
    for span in spans:
        power = {}
        for d in range(-SIDE, SIDE + 1):
            b = (span_bin(span) + d) % FFT_N
            power[d] = int(bins_i[b]) ** 2 + int(bins_q[b]) ** 2
        for m in range(-RANGE, RANGE + 1):
            if 512 * power[m] > threshold * (power[m - 2] + power[m + 2]):
                votes[m + RANGE] += 1
    best = max(votes)
    best_m = votes.index(best) - RANGE
    second = max([v for k, v in enumerate(votes) if abs(k - RANGE - best_m) >= 2])
    decided = len(spans) > 0 and best >= MIN_VOTES and best > 2 * second
    # a peak split over two hypotheses resolves to the lower one
    if best_m > -RANGE and 2 * votes[best_m - 1 + RANGE] >= best:
        best_m -= 1
    return decided, best_m, best, second


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def data_bins(rng, level=DATA_LEVEL):
    return (rng.integers(-level, level + 1, FFT_N), rng.integers(-level, level + 1, FFT_N))


def noise_bins(rng, level=DATA_LEVEL):
    scale = level / np.sqrt(3.0)
    bi = np.clip(np.round(rng.normal(0, scale, FFT_N)), -131072, 131071).astype(np.int64)
    bq = np.clip(np.round(rng.normal(0, scale, FFT_N)), -131072, 131071).astype(np.int64)
    return bi, bq


def add_pilots(bins_i, bins_q, spans, offset, rng, half=False):
    for span in spans:
        sign = 1 if rng.integers(2) else -1
        b = (span_bin(span) + offset) % FFT_N
        if half:
            # power split between two bins, sidelobes of the sinc beside them
            for step, gain in ((-1, -0.2122), (0, 0.6366), (1, 0.6366), (2, -0.2122)):
                bins_i[(b + step) % FFT_N] = int(round(sign * gain * PILOT_LEVEL))
                bins_q[(b + step) % FFT_N] = 0
        else:
            bins_i[b] = sign * PILOT_LEVEL
            bins_q[b] = 0


def cp96_span(window_start, spans):
    for span in spans:
        if (window_start - MARGIN + span) % KL1 == 96:
            return span
    return None


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def build(seed):
    rng = np.random.default_rng(seed)
    records = []
    windows = [(3408, None), (100001, None), (480005, None), (777781, None)]

    def symbol(seq, window_start, spans, kind, offset=0, tone=False):
        bi, bq = noise_bins(rng) if kind == "noise" else data_bins(rng)
        if kind in ("pilots", "half"):
            add_pilots(bi, bq, spans, offset, rng, half=(kind == "half"))
        if tone:
            span = cp96_span(window_start, spans)
            b = span_bin(span)
            bi[b] = TONE_LEVEL
            bq[b] = -TONE_LEVEL // 2
        records.append(dict(seq=seq, spans=spans, bins=(bi, bq), kind=kind, offset=offset))

    def clear():
        records.append(dict(clear=True))

    # offsets found: -50, 0, +50 and others on several windows
    for index, offset in enumerate([-50, 0, 50, 13, -29, 1]):
        start = windows[index % len(windows)][0]
        spans = cp_list(start, start, start + KL1 - 1)
        clear()
        symbol(5, start, spans, "pilots", offset)
        symbol(6, start, spans, "pilots", offset)
    # a preamble between two symbols, then a gap in the sequence
    start = windows[1][0]
    spans = cp_list(start, start, start + KL1 - 1)
    clear()
    symbol(0, start, spans, "pilots", 7)
    symbol(1, start, spans, "data")
    symbol(2, start, spans, "pilots", 7)
    symbol(4, start, spans, "pilots", 7)
    symbol(5, start, spans, "pilots", 7)
    # offsets beyond the range
    for offset in (51, -51, 52, -60):
        clear()
        for seq in range(4):
            symbol(seq, start, spans, "pilots", offset)
    # no signal, uniform data and Gaussian noise
    clear()
    for seq in range(12):
        symbol(seq, start, spans, "noise" if seq % 2 else "data")
    # ingress on CP 96, at the true position and with the signal moved
    for offset in (0, 7, -18):
        clear()
        for seq in range(3):
            symbol(seq, windows[0][0], cp_list(3408, 3408, 3408 + KL1 - 1), "pilots", offset,
                   tone=True)
    # pilot power split over two bins beside clean data, the lower hypothesis every time.
    # A real half-carrier offset also spreads the data and leaves every symbol undecided.
    for offset in (0, -50, 49):
        clear()
        for seq in range(6):
            symbol(seq, start, spans, "half", offset)
    # a narrow signal with too few pilots to decide
    clear()
    narrow = cp_list(start, start + 1000, start + 1400)
    for seq in range(3):
        symbol(seq, start, narrow, "pilots", 3)
    # an empty list
    clear()
    symbol(0, start, [], "data")
    symbol(1, start, [], "data")
    return records


def expected(records):
    memory = None
    valid = False
    cfo = 0
    out = []
    for rec in records:
        if rec.get("clear"):
            memory, valid, cfo = None, False, 0
            out.append(rec)
            continue
        decided, m, best, second = search(rec["bins"][0], rec["bins"][1], rec["spans"])
        if not valid:
            if (decided and memory is not None and memory[0] and memory[1] == m
                    and rec["seq"] == (memory[2] + 1) % 65536):
                valid, cfo = True, -m
            memory = (decided, m, rec["seq"])
        rec.update(decided=decided, hypothesis=m, best=best, second=second, valid=valid,
                   cfo=cfo)
        out.append(rec)
    return out


def write(records, path):
    with open(path, "w") as fh:
        for rec in records:
            if rec.get("clear"):
                fh.write("C\n")
                continue
            fh.write("S %d %d %d %d %d %d %d %d\n" % (
                rec["seq"], len(rec["spans"]), int(rec["decided"]), rec["hypothesis"],
                int(rec["valid"]), rec["cfo"], rec["best"], rec["second"]))
            for span in rec["spans"]:
                fh.write("%d\n" % span)
            bi, bq = rec["bins"]
            for b in range(FFT_N):
                fh.write("%d %d\n" % (bi[b], bq[b]))


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--out", default="int_cases.txt")
    ap.add_argument("--seed", type=int, default=4096)
    opts = ap.parse_args()
    records = expected(build(opts.seed))
    write(records, opts.out)

    # the properties the cases are built for
    problems = []
    for rec in records:
        if rec.get("clear"):
            continue
        kind, offset = rec["kind"], rec["offset"]
        if kind == "pilots" and abs(offset) <= RANGE and len(rec["spans"]) >= 16:
            if not (rec["decided"] and rec["hypothesis"] == offset):
                problems.append("offset %d not decided" % offset)
        if kind == "half" and rec["decided"] and rec["hypothesis"] != offset:
            problems.append("half carrier at %d decided %s %d" % (
                offset, rec["decided"], rec["hypothesis"]))
        if (kind in ("noise", "data") or abs(offset) > RANGE) and rec["valid"]:
            problems.append("%s offset %d accepted" % (kind, offset))
    symbols = [r for r in records if not r.get("clear")]
    print("FIGURE acq_int_symbols %d" % len(symbols))
    print("FIGURE acq_int_true_votes_min %d" % min(
        r["best"] for r in symbols if r["kind"] == "pilots" and abs(r["offset"]) <= RANGE
        and len(r["spans"]) >= 16))
    print("FIGURE acq_int_noise_ratio_max %.2f" % max(
        r["best"] / max(r["second"], 1) for r in symbols
        if r["kind"] in ("noise", "data") or abs(r["offset"]) > RANGE))
    for p in problems:
        print("FAIL model:", p)
    return 1 if problems else 0


if __name__ == "__main__":
    raise SystemExit(main())
