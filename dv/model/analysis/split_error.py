#!/usr/bin/env python3
# =============================================================================
# split_error.py : per-symbol error split into signal and channel estimate
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))

from model import bt_seq         # noqa: E402
from model import c2             # noqa: E402
from model import cases_est2d    # noqa: E402
from model import cases_meas     # noqa: E402
from model import cases_notch    # noqa: E402
from model import gen_cases      # noqa: E402
from model import stimulus       # noqa: E402
from model import tx             # noqa: E402

# Delays of the reference channel fit, in elementary samples. The fit uses every live cell
# against the sent cells, so it is far more accurate than any pilot-based estimate.
FIT_DELAYS = np.arange(-8, 24)


# -----------------------------------------------------------------------------
# Bit-true run of one case
# -----------------------------------------------------------------------------
def find_case(name):
    every = (gen_cases.case_list() + cases_notch.case_list() + cases_meas.case_list()
             + cases_est2d.case_list())
    for case in every:
        if case["name"] == name:
            return case
    raise SystemExit("unknown case: %s" % name)


def run_case(case):
    """Stimulus and bit-true symbols, each with the index of its sent symbol."""
    cfg = case["cfg"]
    chan = case.get("chan", {})
    if case.get("auto"):
        st = stimulus.make(cfg, case["kinds"], chan=chan, seed=case["seed"],
                           lead_in=case["lead_in"])
        nominal = int(round(tx.input_per_elementary(cfg["bw6"]) * (1 << gen_cases.STEP_FRAC)))
        fields = gen_cases.register_fields(case, 0, 0, nominal)
        bt_cfg = dict(cfg, **fields)
        bt_cfg["notches"] = cfg["notches"]
        symbols, _, _ = bt_seq.run(st["i"], st["q"], bt_cfg, None)
        for sym in symbols:
            sym["tx"] = (stimulus.symbol_at(st, sym["input_start"])
                         if "input_start" in sym else None)
        return st, symbols

    st = stimulus.make(cfg, case["kinds"], chan=chan, seed=case["seed"])
    backoff = case.get("backoff", gen_cases.BACKOFF)
    man_timing = st["lead_in"] + st["ng"] - backoff
    step = tx.input_per_elementary(cfg["bw6"])
    man_step = int(round(step * (1.0 + chan.get("ppm", 0.0) * 1e-6) *
                         (1 << gen_cases.STEP_FRAC)))
    man_nco = int(round(chan.get("cfo", 0.0) / (c2.FFT_N * step) * (1 << gen_cases.NCO_FRAC)))
    fields = gen_cases.register_fields(case, man_timing, man_nco, man_step)
    symbols = gen_cases.bit_true(st, case, fields)[5]
    for index, sym in enumerate(symbols):
        sym["tx"] = index
    return st, symbols


# -----------------------------------------------------------------------------
# Error split
# -----------------------------------------------------------------------------
def split(sym, tsym, window_start):
    """MER of the output, of the signal against a fitted channel, and of the estimate."""
    k = c2.span_carriers(window_start)
    m = np.arange(c2.SPAN_CELLS) - c2.SPAN_HALF
    sent = dict(zip(tsym["k"].tolist(), tsym["cells"].tolist()))
    ref = np.array([sent.get(int(kk), 0) for kk in k])
    est = sym["est"]
    y = np.asarray(est["i"], float) + 1j * np.asarray(est["q"], float)
    h = np.asarray(est["h_i"], float) + 1j * np.asarray(est["h_q"], float)

    basis = np.exp(-2j * np.pi * np.outer(m, FIT_DELAYS) / c2.FFT_N)
    live = np.abs(ref) > 0
    coef = np.linalg.lstsq(basis[live] * ref[live, None], y[live], rcond=None)[0]
    fitted = basis @ coef

    data = (sym["cls"] == c2.CLS_DATA) & (np.abs(h) > 0)
    power = np.sum(np.abs(ref[data]) ** 2)
    ratio = h[data] / fitted[data]
    common = np.mean(ratio)

    def db(error):
        return 10 * np.log10(power / np.sum(error)) if np.sum(error) > 0 else float("inf")

    return {
        "output": db(np.abs(y[data] / h[data] - ref[data]) ** 2),
        "signal": db(np.abs(y[data] / fitted[data] - ref[data]) ** 2),
        "estimate": db(np.abs(ratio - 1) ** 2 * np.abs(ref[data]) ** 2),
        "uncommon": db(np.abs(ratio / common - 1) ** 2 * np.abs(ref[data]) ** 2),
        "phase": float(np.degrees(np.angle(common))),
        "delay": float(FIT_DELAYS[np.argmax(np.abs(coef))]),
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name", help="case name, as gen_cases.py knows it")
    opts = parser.parse_args()
    case = find_case(opts.name)
    st, symbols = run_case(case)

    print("%-5s %-4s %-4s %8s %8s %9s %9s %8s %6s" % (
        "run", "seq", "tx", "output", "signal", "estimate", "uncommon", "phase", "delay"))
    for sym in symbols:
        if sym["preamble"] or "est" not in sym or sym["tx"] is None:
            continue
        tsym = st["symbols"][sym["tx"]]
        if tsym["preamble"] or tsym["lmod"] != sym["desc"]["lidx"] % c2.DY:
            print("%-5d %-4d %-4d not a data symbol of the sent l" % (
                sym.get("run", 0), sym["seq"], sym["tx"]))
            continue
        row = split(sym, tsym, case["cfg"]["window_start"])
        print("%-5d %-4d %-4d %8.1f %8.1f %9.1f %9.1f %8.3f %6.0f" % (
            sym.get("run", 0), sym["seq"], sym["tx"], row["output"], row["signal"],
            row["estimate"], row["uncommon"], row["phase"], row["delay"]))


if __name__ == "__main__":
    main()
