#!/usr/bin/env python3
# =============================================================================
# channel_place.py : delay of the derotated channel and estimate error
# =============================================================================

import argparse
import copy
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))

import split_error                 # noqa: E402
from model import c2               # noqa: E402

# Search grid of the first path's delay, in elementary samples
DELAYS = np.arange(-20.0, 30.0, 0.01)
BLOCK = 300


# -----------------------------------------------------------------------------
# Channel of the stimulus, placed at a delay
# -----------------------------------------------------------------------------
def known_channel(m, delay, echoes):
    h = np.exp(-2j * np.pi * m * delay / c2.FFT_N)
    for echo_delay, gain_db, phase_deg in echoes:
        gain = 10.0 ** (gain_db / 20.0) * np.exp(1j * np.deg2rad(phase_deg))
        h = h + gain * np.exp(-2j * np.pi * m * (delay + echo_delay) / c2.FFT_N)
    return h


def fit(m, cells, live, echoes):
    """(delay, gain) of the known channel shape that best explains the cells."""
    best = None
    for delay in DELAYS:
        shape = known_channel(m[live], delay, echoes)
        gain = np.vdot(shape, cells[live]) / np.vdot(shape, shape)
        residual = np.sum(np.abs(cells[live] - gain * shape) ** 2)
        if best is None or residual < best[0]:
            best = (residual, delay, gain)
    return best[1], best[2]


# -----------------------------------------------------------------------------
# One symbol
# -----------------------------------------------------------------------------
def place(sym, tsym, window_start, echoes):
    k = c2.span_carriers(window_start)
    m = np.arange(c2.SPAN_CELLS) - c2.SPAN_HALF
    sent = dict(zip(tsym["k"].tolist(), tsym["cells"].tolist()))
    ref = np.array([sent.get(int(kk), 0) for kk in k])
    est = sym["est"]
    y = np.asarray(est["i"], float) + 1j * np.asarray(est["q"], float)
    h = np.asarray(est["h_i"], float) + 1j * np.asarray(est["h_q"], float)
    live = np.abs(ref) > 0
    channel = np.zeros(c2.SPAN_CELLS, dtype=complex)
    channel[live] = y[live] / ref[live]

    delay, gain = fit(m, channel, live, echoes)
    true = gain * known_channel(m, delay, echoes)
    data = (sym["cls"] == c2.CLS_DATA) & (np.abs(h) > 0) & live
    error = np.abs(h - true) ** 2 / np.abs(true) ** 2

    def db(mask):
        return -10 * np.log10(np.mean(error[mask])) if np.any(mask) else float("nan")

    blocks = []
    for first in range(0, c2.SPAN_CELLS, BLOCK):
        mask = data.copy()
        mask[:first] = False
        mask[first + BLOCK:] = False
        blocks.append(db(mask))
    return delay, db(data), blocks


def main():
    parser = argparse.ArgumentParser(
        description="Delay of the first path after the estimator's input derotation and the "
                    "estimate's error against the stimulus channel, per released data symbol")
    parser.add_argument("name", help="automatic case name, as gen_cases.py knows it")
    parser.add_argument("--no-noise", action="store_true", help="drop the case's noise")
    parser.add_argument("--ppm", type=float, help="replace the case's clock offset")
    opts = parser.parse_args()

    case = copy.deepcopy(split_error.find_case(opts.name))
    chan = case.setdefault("chan", {})
    if opts.no_noise:
        chan.pop("snr_db", None)
    if opts.ppm is not None:
        chan["ppm"] = opts.ppm
    echoes = chan.get("echoes", [])
    st, symbols = split_error.run_case(case)

    print("%-4s %-4s %-3s %-5s %7s %9s  %s" % (
        "seq", "tx", "l", "woff", "delay", "estimate", "estimate per %d cells" % BLOCK))
    for sym in symbols:
        if sym["preamble"] or "est" not in sym or sym["tx"] is None:
            continue
        tsym = st["symbols"][sym["tx"]]
        if tsym["preamble"]:
            continue
        delay, total, blocks = place(sym, tsym, case["cfg"]["window_start"], echoes)
        print("%-4d %-4d %-3d %-5d %7.2f %9.1f  %s" % (
            sym["seq"], sym["tx"], sym["desc"]["lidx"] % c2.DY, sym["desc"]["woff"], delay,
            total, " ".join("%3.0f" % value for value in blocks)))


if __name__ == "__main__":
    main()
