#!/usr/bin/env python3
# =============================================================================
# held_windows.py : tuner DC at every kind of held window
# =============================================================================

import argparse
import concurrent.futures as cf
import math
import os
import sys

for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))

from model import c2            # noqa: E402
from model import cases_fe      # noqa: E402
from model import gen_cases     # noqa: E402
from model import regs          # noqa: E402

CENTRE = cases_fe.dc_pilot_window(cases_fe.DC_PILOT_BLOCKS[0])
SP_CENTRE = 37 * 192 - c2.KL1 // 2
HELD = CENTRE + c2.KL1 // 2
MER_TARGET = 45.0
FIRST_HELD_SYMBOL = {False: 8, True: 12}

# name: (window_start, offset in carriers, notches)
WINDOWS = {
    "cp_grid":          (CENTRE, 0.0, []),
    "sp_grid":          (SP_CENTRE, 0.0, []),
    "off_grid":         (CENTRE + 6, 0.0, []),
    "notch_edge_above": (CENTRE, 0.0, [(HELD - 200, HELD - 1)]),
    "notch_edge_below": (CENTRE, 0.0, [(HELD + 1, HELD + 188)]),
    "notch_first":      (CENTRE, 0.0, [(HELD - 200, HELD - 13)]),
    "half_up":          (cases_fe.HALF_CARRIER["up"][0], 0.5, []),
    "half_down":        (cases_fe.HALF_CARRIER["down"][0], -0.5, []),
    "quarter_up":       (cases_fe.QUARTER_CARRIER["up"][0], 0.25, []),
    "centre_132":       (18 * 384 + 132 - c2.KL1 // 2, 0.0, []),
    "centre_252":       (18 * 384 + 252 - c2.KL1 // 2, 0.0, []),
}


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def case_of(window, gi128, two_d, dc, symbols, seed):
    window_start, cfo, notches = WINDOWS[window]
    cfg = cases_fe._manual_cfg(window_start, gi128=gi128, est_2d=two_d)
    cfg["notches"] = [list(n) for n in notches]
    chan = {"dc": list(dc)}
    if cfo:
        chan["cfo"] = cfo
    name = "held_%s_%s_%s" % (window, "2d" if two_d else "fo", "gi128" if gi128 else "gi64")
    return {"name": name, "seed": seed, "kinds": "D" * symbols,
            "lead_in": 3.0 if gi128 else 2.0, "release": 2, "cfg": cfg, "chan": chan,
            "registers": dict(cases_fe.PRESET_LOOPS), "read_dc": True,
            "dc_bound": cases_fe.DC_BOUND}


def run(job):
    case, out = job
    return gen_cases.generate(case, regs.RegisterMap(), os.path.join(out, case["name"]))


def float_symbols(meta):
    out = []
    for seq in sorted(meta["float_symbol_error"], key=int):
        err, ref, _ = meta["float_symbol_error"][seq]
        out.append(10 * math.log10(ref / err) if err > 0 else None)
    return out


def lowest(values, first):
    later = [v for v in values[first:] if v is not None]
    return min(later) if later else None


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--windows", nargs="+", default=list(WINDOWS))
    parser.add_argument("--modes", nargs="+", default=["fo", "2d"])
    parser.add_argument("--guards", nargs="+", default=["gi64", "gi128"])
    parser.add_argument("--dc", type=int, nargs=2, default=list(cases_fe.TUNER_DC[0]))
    parser.add_argument("--symbols", type=int, default=32)
    parser.add_argument("--seed", type=int, default=3690)
    parser.add_argument("--out", default="build/held_windows")
    parser.add_argument("--jobs", type=int, default=2)
    opts = parser.parse_args()

    jobs = []
    for window in opts.windows:
        for mode in opts.modes:
            for guard in opts.guards:
                jobs.append((case_of(window, guard == "gi128", mode == "2d", opts.dc,
                                     opts.symbols, opts.seed), opts.out))
    with cf.ProcessPoolExecutor(max_workers=opts.jobs) as pool:
        metas = list(pool.map(run, jobs))

    target = [8 * v for v in opts.dc]
    print("%-32s %8s %8s %10s %10s %12s %s" % ("case", "float", "bit-true", "float min",
                                               "bt min", "FE_DC_STAT", "verdict"))
    for (case, _), meta in zip(jobs, metas):
        first = FIRST_HELD_SYMBOL[bool(case["cfg"]["est_2d"])]
        bt_min = lowest(meta["bit_true_mer_per_symbol_db"], first)
        fl_min = lowest(float_symbols(meta), first)
        status = meta["bit_true_dc_status"]
        off = max(abs(a - b) for a, b in zip(status, target)) if status else None
        bad = []
        if bt_min is None or bt_min < MER_TARGET:
            bad.append("MER")
        if off is None or off > cases_fe.DC_BOUND:
            bad.append("DC")
        print("%-32s %8.2f %8.2f %10s %10s %12s %s" % (
            case["name"], meta["float_mer_db"], meta["bit_true_mer_db"],
            "-" if fl_min is None else "%.2f" % fl_min,
            "-" if bt_min is None else "%.2f" % bt_min,
            "none" if status is None else "(%d, %d)" % tuple(status),
            "over: " + ", ".join(bad) if bad else "meets"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
