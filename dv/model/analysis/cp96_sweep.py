#!/usr/bin/env python3
# =============================================================================
# cp96_sweep.py : bit-true tone on CP 96 by window place and phase
# =============================================================================

import argparse
import concurrent.futures as cf
import os
import sys

for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))

from model import c2            # noqa: E402
from model import cases_meas    # noqa: E402
from model import gen_cases     # noqa: E402
from model import stimulus      # noqa: E402

TONE = c2.KL1 * 3 + 96
GROUP = 48
WEIGHT_SKIP = 2


# -----------------------------------------------------------------------------
# One run of the bit-true chain
# -----------------------------------------------------------------------------
def case_of(carrier, margin, gi128, two_d, phase, seed):
    cfg = dict(cases_meas._cfg(TONE - carrier, gi128=gi128, qam=4096, lmod=0, below=margin,
                               above=margin), est_2d=two_d)
    chan = {"snr_db": 35.0}
    if phase is not None:
        chan["tones"] = [[TONE, 10.0, phase]]
    return {"name": "sweep", "seed": seed, "kinds": "D" * 12, "lead_in": 2, "cfg": cfg,
            "chan": chan}


def cells_of(case):
    """{seq: (carriers, received, sent, weights)} of the bit-true data cells."""
    cfg = case["cfg"]
    st = stimulus.make(cfg, case["kinds"], chan=case["chan"], seed=case["seed"],
                       lead_in=case["lead_in"])
    ng = c2.guard_len(cfg["gi128"])
    fields = gen_cases.register_fields(case, int(round(st["lead_in"])) + ng - gen_cases.BACKOFF,
                                       0, int(round(gen_cases.tx.input_per_elementary(
                                           cfg["bw6"]) * (1 << gen_cases.STEP_FRAC))))
    symbols = gen_cases.bit_true(st, case, fields)[-1]
    out = {}
    for sym, tsym in zip(symbols, st["symbols"]):
        if sym["preamble"] or sym.get("dropped"):
            continue
        sent = dict(zip(tsym["k"].tolist(), tsym["cells"].tolist()))
        data = np.where(sym["cls"] == c2.CLS_DATA)[0]
        k = cfg["window_start"] - c2.SPAN_MARGIN + data
        out[tsym["seq"]] = (k, (sym["i"][data] + 1j * sym["q"][data]) / 2048.0,
                            np.array([sent[int(x)] for x in k]), sym["weight"][data] / 4.0)
    return out


def figures(cells, twin, span_start):
    """Largest symbol MER change outside the tone's group and group weight change."""
    own = (TONE - span_start) // GROUP
    worst_symbol = (0.0, None)
    for seq, (k, got, sent, _) in cells.items():
        outside = (k - span_start) // GROUP != own
        t_k, t_got, t_sent, _ = twin[seq]
        t_out = (t_k - span_start) // GROUP != own
        mer = 10 * np.log10(np.sum(np.abs(sent[outside]) ** 2)
                            / np.sum(np.abs(got[outside] - sent[outside]) ** 2))
        t_mer = 10 * np.log10(np.sum(np.abs(t_sent[t_out]) ** 2)
                              / np.sum(np.abs(t_got[t_out] - t_sent[t_out]) ** 2))
        worst_symbol = max(worst_symbol, (abs(mer - t_mer), seq))

    def medians(run):
        groups = {}
        for seq in sorted(run)[WEIGHT_SKIP:]:
            k, _, _, weight = run[seq]
            for g, w in zip(((k - span_start) // GROUP).tolist(), weight.tolist()):
                groups.setdefault(g, []).append(w)
        return {g: sorted(w)[len(w) // 2] for g, w in groups.items()}

    mine = medians(cells)
    theirs = medians(twin)
    moved = max((abs(mine.get(g, 0) - w), g) for g, w in theirs.items() if g != own)
    return worst_symbol, moved


def one(job):
    carrier, margin, gi128, two_d, phase, seed = job
    return job, cells_of(case_of(carrier, margin, gi128, two_d, phase, seed))


# -----------------------------------------------------------------------------
# Sweep
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--carriers", type=int, nargs="+",
                        default=[20, 104, 200, 300, 3108, 3208, 3304, 3388])
    parser.add_argument("--phases", type=int, nargs="+", default=list(range(8)),
                        help="tone phases in eighths of a turn")
    parser.add_argument("--margin", type=int, default=400)
    parser.add_argument("--gi128", action="store_true")
    parser.add_argument("--two-d", action="store_true")
    parser.add_argument("--seed", type=int, default=560)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--symbol-limit", type=float, default=0.5)
    parser.add_argument("--weight-limit", type=float, default=1.0)
    opts = parser.parse_args()

    jobs = []
    for carrier in opts.carriers:
        jobs.append((carrier, opts.margin, opts.gi128, opts.two_d, None, opts.seed))
        jobs += [(carrier, opts.margin, opts.gi128, opts.two_d, p / 8.0, opts.seed)
                 for p in opts.phases]
    with cf.ProcessPoolExecutor(max_workers=opts.jobs) as pool:
        runs = dict(pool.map(one, jobs))

    failures = 0
    for carrier in opts.carriers:
        twin = runs[(carrier, opts.margin, opts.gi128, opts.two_d, None, opts.seed)]
        span_start = TONE - carrier - c2.SPAN_MARGIN
        for p in opts.phases:
            job = (carrier, opts.margin, opts.gi128, opts.two_d, p / 8.0, opts.seed)
            (symbol, seq), (weight, group) = figures(runs[job], twin, span_start)
            bad = symbol > opts.symbol_limit or weight > opts.weight_limit
            failures += bad
            print("carrier %4d phase %d/8: symbol MER change %6.2f dB (symbol %s), "
                  "group weight change %5.2f dB (group %s)%s" % (
                      carrier, p, symbol, seq, weight, group, "  over" if bad else ""))
    print("%d of %d over the limits" % (failures, len(opts.carriers) * len(opts.phases)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
