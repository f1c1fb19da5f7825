#!/usr/bin/env python3
# =============================================================================
# gen_cases.py : generate the top-level test cases
# =============================================================================

import argparse
import concurrent.futures as cf
import importlib.util
import json
import os
import shutil
import sys

# One BLAS thread per case: the cases already run one per process, and more
# threads on a loaded machine made the small solves ten times slower.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import bt_chain      # noqa: E402
from model import bt_fmt        # noqa: E402
from model import c2            # noqa: E402
from model import cases_dc      # noqa: E402
from model import cases_est2d   # noqa: E402
from model import cases_fe      # noqa: E402
from model import cases_held    # noqa: E402
from model import cases_notch   # noqa: E402
from model import cases_release  # noqa: E402
from model import cases_reset   # noqa: E402
from model import cases_meas    # noqa: E402
from model import regmap        # noqa: E402
from model import regs          # noqa: E402
from model import rx_float      # noqa: E402
from model import stimulus      # noqa: E402
from model import tx            # noqa: E402

ROOT = regs.ROOT
CASES_DIR = os.path.join(ROOT, "dv", "tests", "cases")
BACKOFF = 4                      # FFT window starts this many samples into the guard

# Front-end loops run, slow enough that their jitter stays below the clean MER.
# A faster DC loop notches the window's centre carrier, which sits at 0 Hz.
FRONT_END = {
    "dc_freeze": 0, "dc_override": 0, "dc_shift": 12, "dc_i_value": 0, "dc_q_value": 0,
    "iq_freeze": 0, "iq_override": 0, "iq_shift": 12, "iq_gain_value": 0, "iq_phase_value": 0,
    "agc_freeze": 0, "agc_override": 0, "agc_shift": 12, "agc_gain_value": 1 << 12,
    "agc_target": 2896,
}
PREAMBLE_THRESHOLD = 0x0300     # Q8.8, 3.0
TX_DECIMALS = 5                 # rounding error near -108 dB of the cell power
NCO_FRAC = 24
STEP_FRAC = 28
GUARD_THRESHOLD = 39322         # Q0.16, 0.6
FLOAT_TIMEOUT_SYMBOLS = 12      # float receiver restarts when not locked by then


# -----------------------------------------------------------------------------
# Case list
# -----------------------------------------------------------------------------
def _window(block, offset):
    return c2.KL1 * block + offset


def case_list():
    ws_a = _window(4, 1000)
    ws_b = _window(2, 2500)
    ws_c = _window(6, 318)
    ws_d = _window(1, 77)
    ws_e = 128 * 150 - c2.KL1 // 2    # k_c*Ng is a multiple of 4096, no phase step
    s0_rng = np.random.default_rng(2701)
    notch_a = ws_c + 1512           # borders off every pilot comb, not multiples of 6
    notch_b = 6 * c2.KL1 + 2424 - 12  # nulls continual pilot 2424
    ws_cp96 = (ws_b // c2.KL1 + 1) * c2.KL1 + 96
    return [
        {"name": "clean_gi64_qam4096", "seed": 101, "kinds": "DDDDD",
         "cfg": {"bw6": False, "gi128": False, "window_start": ws_a, "kmin": ws_a,
                 "kmax": ws_a + c2.KL1 - 1, "notches": [], "rc_enable": False,
                 "qam": 4096, "man_lmod": 0}},
        {"name": "clean_gi128_qam4096", "seed": 102, "kinds": "DDDDD",
         "cfg": {"bw6": False, "gi128": True, "window_start": ws_a, "kmin": ws_a,
                 "kmax": ws_a + c2.KL1 - 1, "notches": [], "rc_enable": False,
                 "qam": 4096, "man_lmod": 2}},
        {"name": "clean_gi64_backoff0", "seed": 107, "kinds": "DDDDD", "backoff": 0,
         "cfg": {"bw6": False, "gi128": False, "window_start": ws_e, "kmin": ws_e,
                 "kmax": ws_e + c2.KL1 - 1, "notches": [], "rc_enable": False,
                 "qam": 4096, "man_lmod": 0}},
        {"name": "clean_gi128_backoff0", "seed": 108, "kinds": "DDDDD", "backoff": 0,
         "cfg": {"bw6": False, "gi128": True, "window_start": ws_e, "kmin": ws_e,
                 "kmax": ws_e + c2.KL1 - 1, "notches": [], "rc_enable": False,
                 "qam": 4096, "man_lmod": 3}},
        {"name": "wide_signal_gi64", "seed": 103, "kinds": "DDDDD",
         "cfg": {"bw6": False, "gi128": False, "window_start": ws_b, "kmin": ws_b - 700,
                 "kmax": ws_b + c2.KL1 + 650, "notches": [], "rc_enable": False,
                 "qam": 4096, "man_lmod": 1}},
        {"name": "notch_s0_gi64", "seed": 104, "kinds": "DDDDD",
         "cfg": {"bw6": False, "gi128": False, "window_start": ws_c, "kmin": ws_c - 200,
                 "kmax": ws_c + c2.KL1 + 200,
                 "notches": [(notch_a, notch_a + 40), (notch_b, notch_b + 20)],
                 "rc_enable": True, "s0": c2.s0_random(s0_rng, 0.02), "qam": 4096,
                 "man_lmod": 3}},
        {"name": "preamble_gi64", "seed": 105, "kinds": "DDPDD",
         "cfg": {"bw6": False, "gi128": False, "window_start": ws_d, "kmin": ws_d,
                 "kmax": ws_d + c2.KL1 - 1, "notches": [], "rc_enable": False,
                 "qam": 1024, "man_lmod": 2}},
        {"name": "s0_unloaded_gi128", "seed": 106, "kinds": "DDDDD",
         "cfg": {"bw6": False, "gi128": True, "window_start": ws_b, "kmin": ws_b + 100,
                 "kmax": ws_b + 3300, "notches": [], "rc_enable": False,
                 "qam": 256, "man_lmod": 1}},

        # later releases, still at known timing and offset
        {"name": "awgn35_offsets_echo_gi64", "seed": 201, "kinds": "DDDDD", "release": 2,
         "chan": {"snr_db": 35.0, "cfo": 50.0, "ppm": 100.0, "echoes": [[57.6, -10.0, 30.0]]},
         "cfg": {"bw6": False, "gi128": False, "window_start": ws_a, "kmin": ws_a - 400,
                 "kmax": ws_a + c2.KL1 + 400, "notches": [], "rc_enable": False,
                 "qam": 4096, "man_lmod": 0}},
        {"name": "half_carrier_gi64", "seed": 202, "kinds": "DDDDD", "release": 2,
         "chan": {"cfo": 0.5},
         "cfg": {"bw6": False, "gi128": False, "window_start": ws_d, "kmin": ws_d,
                 "kmax": ws_d + c2.KL1 - 1, "notches": [], "rc_enable": False,
                 "qam": 4096, "man_lmod": 1}},
        {"name": "ingress_cp96_gi64", "seed": 203, "kinds": "DDDDD", "release": 2,
         "chan": {"tones": [[ws_cp96, 10.0]]},
         "cfg": {"bw6": False, "gi128": False, "window_start": ws_b, "kmin": ws_b,
                 "kmax": ws_b + c2.KL1 - 1, "notches": [], "rc_enable": False,
                 "qam": 4096, "man_lmod": 2}},
        {"name": "long_echo_gi128", "seed": 204, "kinds": "DDDDD", "release": 3,
         "chan": {"echoes": [[40.0, -20.0, 90.0]]},
         "cfg": {"bw6": False, "gi128": True, "window_start": ws_c, "kmin": ws_c,
                 "kmax": ws_c + c2.KL1 - 1, "notches": [], "rc_enable": False,
                 "qam": 1024, "man_lmod": 3}},
        {"name": "lmod_wrong_gi64", "seed": 205, "kinds": "DDPDD", "release": 2,
         "lmod_error": 2,
         "cfg": {"bw6": False, "gi128": False, "window_start": ws_a, "kmin": ws_a,
                 "kmax": ws_a + c2.KL1 - 1, "notches": [], "rc_enable": False,
                 "qam": 256, "man_lmod": 1}},
        {"name": "clean_6mhz_gi64", "seed": 301, "kinds": "DDDDD", "release": 3,
         "cfg": {"bw6": True, "gi128": False, "window_start": ws_a, "kmin": ws_a,
                 "kmax": ws_a + c2.KL1 - 1, "notches": [], "rc_enable": False,
                 "qam": 4096, "man_lmod": 0}},
    ] + auto_case_list()


def auto_case_list():
    """Automatic-mode cases: the receiver acquires from an arbitrary first sample."""
    ws_a = _window(4, 1000)
    ws_d = _window(1, 77)
    ws_f = _window(3, 500)
    gi64 = {"bw6": False, "gi128": False, "window_start": ws_a, "kmin": ws_a - 400,
            "kmax": ws_a + c2.KL1 + 400, "notches": [], "rc_enable": False, "qam": 4096,
            "man_lmod": 1}
    gi128 = dict(gi64, gi128=True, man_lmod=3)
    narrow = dict(gi64, window_start=ws_d, kmin=ws_d, kmax=ws_d + c2.KL1 - 1, man_lmod=2)
    mhz6 = dict(gi64, bw6=True, man_lmod=0)
    hard = {"snr_db": 35.0, "cfo": 50.0, "ppm": 100.0}
    ts64 = c2.FFT_N + 64

    def slip_at(symbol, lead_in, fraction):
        return int(round((lead_in + (symbol + fraction) * ts64) * 2))

    cases = [
        {"name": "auto_awgn35_gi64", "seed": 401, "kinds": "D" * 10 + "P" + "D" * 17,
         "lead_in": 2213.25, "cfg": gi64, "chan": dict(hard, echoes=[[57.6, -10.0, 30.0]])},
        {"name": "auto_awgn35_gi128", "seed": 402, "kinds": "D" * 10 + "P" + "D" * 17,
         "lead_in": 911.5, "cfg": gi128, "chan": dict(hard, echoes=[[28.8, -10.0, 30.0]])},
        {"name": "auto_awgn35_6mhz_gi64", "seed": 403, "kinds": "D" * 9 + "P" + "D" * 14,
         "lead_in": 3050.0, "cfg": mhz6, "chan": dict(hard, echoes=[[57.6, -10.0, 30.0]])},
        {"name": "auto_echo_clean_gi64", "seed": 401, "kinds": "D" * 10 + "P" + "D" * 17,
         "lead_in": 2213.25, "cfg": gi64,
         "chan": {"cfo": 50.0, "ppm": 100.0, "echoes": [[57.6, -10.0, 30.0]]}},
        {"name": "auto_echo_clean_0ppm_gi64", "seed": 401, "kinds": "D" * 10 + "P" + "D" * 17,
         "lead_in": 2213.25, "cfg": gi64, "chan": {"cfo": 50.0, "echoes": [[57.6, -10.0, 30.0]]}},
        {"name": "auto_first_cell", "seed": 404, "kinds": "D" * 7 + "P" + "D" * 18,
         "lead_in": 3001.7, "cfg": gi64, "chan": {"cfo": 50.0, "ppm": 100.0},
         "preamble_state": "FILL"},
        {"name": "auto_clean_gi64", "seed": 405, "kinds": "D" * 12 + "P" + "D" * 13,
         "lead_in": 1234.0, "cfg": narrow, "chan": {"cfo": 3.3, "ppm": 20.0}},
        {"name": "auto_release_hold", "seed": 405, "kinds": "D" * 12 + "P" + "D" * 13,
         "lead_in": 1234.0, "cfg": narrow, "chan": {"cfo": 3.3, "ppm": 20.0},
         "registers": {"release_hold": 2}},
        {"name": "auto_half_carrier", "seed": 406, "kinds": "D" * 24, "lead_in": 517.0,
         "cfg": narrow, "chan": {"cfo": 0.5}},
        {"name": "auto_slip_drop", "seed": 407, "kinds": "D" * 26, "lead_in": 2750.0,
         "cfg": narrow, "chan": {"cfo": 7.3, "slips": [[slip_at(16, 2750.0, 0.4), 1]]},
         "slip_symbol": 16},
        {"name": "auto_slip_repeat", "seed": 408, "kinds": "D" * 26, "lead_in": 2750.0,
         "cfg": narrow, "chan": {"cfo": 7.3, "slips": [[slip_at(16, 2750.0, 0.6), -1]]},
         "slip_symbol": 16},
        {"name": "auto_signal_gap", "seed": 409, "kinds": "D" * 38, "lead_in": 1900.0,
         "cfg": narrow, "chan": {"cfo": 11.0, "gap_noise_db": -40.0,
                                 "gaps": [[slip_at(12, 1900.0, 0.3), 3 * 2 * ts64]]}},
        {"name": "auto_short_gap", "seed": 414, "kinds": "D" * 30, "lead_in": 1900.0,
         "cfg": narrow, "chan": {"cfo": 11.0, "snr_db": 40.0,
                                 "gaps": [[slip_at(18, 1900.0, 0.0), 2 * 2 * ts64]]}},
        {"name": "auto_timing_jump", "seed": 410, "kinds": "D" * 40, "lead_in": 1900.0,
         "cfg": narrow, "chan": {"cfo": -4.0, "jumps": [[slip_at(12, 1900.0, 0.5), 1500]]}},
        {"name": "auto_jump_small", "seed": 414, "kinds": "D" * 30, "lead_in": 2750.0,
         "cfg": narrow, "chan": {"cfo": 5.6, "jumps": [[slip_at(20, 2750.0, 0.5), -1.0]]},
         "slip_symbol": 20},
        {"name": "auto_overrun", "seed": 411, "kinds": ("D" * 5 + "P") * 4 + "D" * 4,
         "lead_in": 100.0, "cfg": narrow, "chan": {"cfo": 2.0}, "drop_variants": [14, 16]},
        {"name": "auto_clean_6mhz", "seed": 412, "kinds": "D" * 22, "lead_in": 700.0,
         "cfg": dict(mhz6, window_start=ws_d, kmin=ws_d, kmax=ws_d + c2.KL1 - 1),
         "chan": {"cfo": -1.7}},
        {"name": "auto_noise_only", "seed": 413, "kinds": "D" * 16, "lead_in": 0.0,
         "cfg": narrow, "chan": {"snr_db": 20.0, "gaps": [[0, 16 * 2 * ts64 + 200]]},
         "measured_by": "events"},
    ]

    # off the elementary grid, registers at reset but for the window
    frame12 = "D" * 8 + ("P" + "D" * 12) * 2
    gap5 = 5 * 2 * ts64
    cases += [
        {"name": "auto_frac_quarter", "seed": 440, "kinds": frame12, "lead_in": 1234.25,
         "cfg": narrow, "chan": dict(cfo=2.7)},
        {"name": "auto_frac_half", "seed": 441, "kinds": frame12, "lead_in": 1234.5,
         "cfg": narrow, "chan": dict(cfo=2.7)},
        {"name": "auto_ppm_p20", "seed": 442, "kinds": frame12, "lead_in": 1234.0,
         "cfg": narrow, "chan": dict(cfo=3.3, ppm=20.0)},
        {"name": "auto_ppm_m20", "seed": 443, "kinds": frame12, "lead_in": 1234.0,
         "cfg": narrow, "chan": dict(cfo=3.3, ppm=-20.0)},
        {"name": "auto_relock_noise", "seed": 444, "kinds": frame12 + "P" + "D" * 12,
         "lead_in": 1234.0, "cfg": narrow,
         "chan": dict(cfo=3.3, gaps=[[slip_at(15, 1234.0, 0.3), gap5]],
                      gap_noise_db=0.0)},
    ]

    # input slips after lock, and an input that stops
    ws_cp = 187752                    # centre carrier 189456, continual pilot 2016
    ws_g = 800291
    cp_window = dict(narrow, window_start=ws_cp, kmin=ws_cp, kmax=ws_cp + c2.KL1 - 1)
    far_window = dict(narrow, window_start=ws_g, kmin=ws_g, kmax=ws_g + c2.KL1 - 1)
    cases += [
        {"name": "auto_slip_guard_cp", "seed": 445, "kinds": "D" * 30, "lead_in": 2750.0,
         "cfg": cp_window,
         "chan": dict(cfo=4.94, slips=[[slip_at(22, 2750.0, 0.0) + 89, 1]]),
         "slip_symbol": 22},
        {"name": "auto_slip_useful", "seed": 446, "kinds": "D" * 34, "lead_in": 2750.0,
         "cfg": far_window,
         "chan": dict(cfo=0.95, slips=[[slip_at(22, 2750.0, 0.0) + 2165, 1]]),
         "slip_symbol": 22},
        {"name": "auto_input_stop", "seed": 447, "kinds": "D" * 24, "lead_in": 1500.0,
         "cfg": narrow, "chan": dict(cfo=2.0), "cut_after_tx": 20},
    ]

    # A held delay of about half a sample, then one input sample more in its direction
    # (a sample repeated behind a late delay, one dropped ahead of an early one), in the
    # guard before the window of the slipped symbol. The window's pilots have their
    # centroid 277 bins off the centre.
    ws_j = 187077
    centroid_window = dict(narrow, window_start=ws_j, kmin=ws_j, kmax=ws_j + c2.KL1 - 1)
    # The window of 185929 gives the largest CPE error of a window held 0.99 sample off.
    ws_k = 185929
    worst_window = dict(narrow, window_start=ws_k, kmin=ws_k, kmax=ws_k + c2.KL1 - 1)
    for name, seed, lead_in, direction, window in (
            ("auto_slip_held_late", 448, 2750.49, -1, centroid_window),
            ("auto_slip_held_early", 449, 2750.51, 1, centroid_window),
            ("auto_slip_held_late_w185929", 450, 2750.49, -1, worst_window)):
        cases.append({"name": name, "seed": seed, "kinds": "D" * 30, "lead_in": lead_in,
                      "cfg": window,
                      "chan": dict(cfo=4.94,
                                   slips=[[slip_at(22, lead_in, 0.0) + 89, direction]]),
                      "slip_symbol": 22})
    for case in cases[-11:]:
        case["reset_registers"] = True

    for offset in (-51, -50, 0, 50, 51):
        name = "auto_int_%s%d" % ("m" if offset < 0 else "p", abs(offset))
        case = {"name": name, "seed": 420 + offset, "kinds": "D" * 22, "lead_in": 1500.0,
                "cfg": narrow, "chan": {"cfo": float(offset)}}
        if abs(offset) > rx_float.INT_SEARCH:
            case["measured_by"] = "events"
        cases.append(case)

    # four adjacent windows of one signal, each mixed to 0 Hz at its own centre
    wide = {"bw6": False, "gi128": False, "kmin": ws_f - 200, "kmax": ws_f + 4 * c2.KL1 + 200,
            "notches": [], "rc_enable": False, "qam": 4096, "man_lmod": 0, "band_cut": True}
    for n in range(4):
        start = ws_f + n * c2.KL1
        cases.append({"name": "auto_window_%d" % n, "seed": 430, "kinds": "D" * 22,
                      "lead_in": 1111.0, "cfg": dict(wide, window_start=start),
                      "chan": {"cfo": 0.2}})
    for case in cases:
        case["auto"] = True
        case["release"] = 2
    return cases


# -----------------------------------------------------------------------------
# Register values
# -----------------------------------------------------------------------------
def register_fields(case, man_timing, man_nco, man_step):
    """Configuration fields (cfg_t names) that the register script sets."""
    if case.get("at_reset"):
        return cases_reset.fields(case, man_timing, man_nco, man_step)
    cfg = case["cfg"]
    auto = bool(case.get("auto"))
    fields = {
        "manual": int(not auto), "bw6": int(cfg["bw6"]), "gi128": int(cfg["gi128"]),
        "guard_auto": int(auto),
        "est_2d": int(cfg.get("est_2d", False)), "rc_enable": int(cfg["rc_enable"]),
        "window_start": cfg["window_start"], "kmin": cfg["kmin"], "kmax": cfg["kmax"],
        "notches": [list(n) for n in cfg["notches"]],
        "man_timing": man_timing, "man_nco": man_nco, "man_step": man_step,
        "man_lmod": (cfg["man_lmod"] + case.get("lmod_error", 0)) % c2.DY,
        "man_fclass": 0, "fclass_force": 0,
        "preamble_threshold": PREAMBLE_THRESHOLD,
    }
    if auto:
        fields["guard_threshold"] = GUARD_THRESHOLD
    fields.update(FRONT_END)
    if case.get("reset_registers"):
        fields.update(reset_fields())
    fields.update(case.get("registers", {}))
    return fields


def reset_fields():
    """Front-end and threshold fields at their reset values, read from the register header."""
    rmap = regs.RegisterMap()

    def reset(reg, name):
        return ((rmap.get("CPD_%s_RESET" % reg) & rmap.get("CPD_%s_%s_MASK" % (reg, name)))
                >> rmap.get("CPD_%s_%s_SHIFT" % (reg, name)))

    return {
        "dc_shift": reset("FE_CTRL", "DC_SHIFT"), "iq_shift": reset("FE_CTRL", "IQ_SHIFT"),
        "agc_shift": reset("FE_CTRL", "AGC_SHIFT"),
        "agc_gain_value": reset("FE_AGC", "AGC_GAIN"),
        "agc_target": reset("FE_AGC", "AGC_TARGET"),
        "preamble_threshold": reset("ACQ_THRESH", "PREAMBLE"),
        "guard_threshold": reset("ACQ_THRESH", "GUARD"),
    }


def register_script(rmap, fields, s0_bits, case=None):
    if case is not None and case.get("at_reset"):
        return cases_reset.script(rmap, fields)
    return regmap.script(rmap, fields, s0_bits)


def save_scripts(out_dir, rmap, script, case, st, fields, status=None):
    script.save(os.path.join(out_dir, "regs.txt"))
    if case.get("at_reset") or case.get("read_dc"):
        cases_reset.final_script(rmap, case, st, fields, status).save(
            os.path.join(out_dir, "final_regs.txt"))


# -----------------------------------------------------------------------------
# One case
# -----------------------------------------------------------------------------
def signal_breaks(chan, st):
    """First input sample of every gap, jump and offset step of the signal, in order."""
    firsts = [first for first, _ in chan.get("gaps", ())]
    firsts += [index for index, _ in chan.get("jumps", ())]
    for symbol, _ in chan.get("cfo_steps", ()):
        switch = int(round(st["ts"] * (1 + symbol) * st["over"]))
        firsts.append(int(np.searchsorted(st["pos"], switch)))
    return sorted(int(first) for first in firsts)


def emitted_carriers(symbols, window_start):
    """Carriers of the cells the formatter emits for each bit-true data symbol."""
    emitted = []
    for sym in symbols:
        if sym.get("dropped"):
            emitted.append(np.zeros(0, dtype=np.int64))
            continue
        data = np.where(sym["cls"] == c2.CLS_DATA)[0]
        emitted.append(None if sym["preamble"] else window_start - c2.SPAN_MARGIN + data)
    return emitted


def tx_cell_lines(st, emitted):
    lines = []
    for carriers, tsym in zip(emitted, st["symbols"]):
        if carriers is None:
            continue
        sent = dict(zip(tsym["k"].tolist(), tsym["cells"].tolist()))
        for kk in carriers.tolist():
            cell = sent[kk]
            lines.append("%d %d %.*f %.*f" % (tsym["seq"], kk, TX_DECIMALS, cell.real,
                                              TX_DECIMALS, cell.imag))
    return lines


def bit_true(st, case, fields, status=None):
    """Bit-true beats, MER of the bit-true data cells and weight figures."""
    cfg = dict(case["cfg"], **fields)
    cfg["notches"] = case["cfg"]["notches"]
    symbols, beats, clips = bt_chain.run(st["i"], st["q"], cfg, len(case["kinds"]),
                                         status=status)
    err = 0.0
    ref = 0.0
    weights = []
    per_symbol = []
    for sym, tsym in zip(symbols, st["symbols"]):
        if sym["preamble"] != tsym["preamble"] and not case.get("vote_free"):
            raise RuntimeError("%s: bit-true preamble vote wrong on symbol %d" % (
                case["name"], sym["seq"]))
        if sym["preamble"]:
            continue
        if sym.get("dropped"):
            per_symbol.append(None)
            weights.append(None)
            continue
        sent = dict(zip(tsym["k"].tolist(), tsym["cells"].tolist()))
        data = np.where(sym["cls"] == c2.CLS_DATA)[0]
        kk = cfg["window_start"] - c2.SPAN_MARGIN + data
        sent_cells = np.array([sent[int(k)] for k in kk])
        got = (sym["i"][data] + 1j * sym["q"][data]) / 2048.0
        symbol_err = np.sum(np.abs(got - sent_cells) ** 2)
        symbol_ref = np.sum(np.abs(sent_cells) ** 2)
        per_symbol.append(round(float(10 * np.log10(symbol_ref / symbol_err)), 2)
                          if symbol_err > 0 else None)
        err += symbol_err
        ref += symbol_ref
        weights.append(int(np.median(sym["weight"][data])) if len(data) else None)
    mer = 10 * np.log10(ref / err) if err > 0 else float("inf")
    descs = [{"lidx": sym["desc"]["lidx"], "flush": bool(sym["desc"]["flush"]),
              "cpe": sym["desc"]["cpe"], "exponent": sym["exponent"], "comb": sym["comb"]}
             for sym in symbols]
    return beats, (mer, per_symbol), weights, clips, descs, symbols


def manual_float_errors(rx, sent_symbols):
    """Error and reference power of each float data symbol, by framed symbol."""
    out = {}
    for rsym, tsym in zip(rx, sent_symbols):
        if rsym["preamble"] or tsym["preamble"]:
            continue
        sent = dict(zip(tsym["k"].tolist(), tsym["cells"].tolist()))
        ref = np.array([sent[int(kk)] for kk in rsym["k"]])
        out[str(tsym["seq"])] = [float(np.sum(np.abs(rsym["cells"] - ref) ** 2)),
                                 float(np.sum(np.abs(ref) ** 2)), True]
    return out


def generate(case, rmap, out_dir):
    cfg = case["cfg"]
    chan = case.get("chan", {})
    backoff = case.get("backoff", BACKOFF)
    st = stimulus.make(cfg, case["kinds"], chan=chan, seed=case["seed"],
                       lead_in=case.get("lead_in", stimulus.LEAD_IN), edits=case.get("edits", ()))
    man_timing = int(round(st["lead_in"])) + st["ng"] - backoff
    step = tx.input_per_elementary(cfg["bw6"])
    man_step = int(round(step * (1.0 + chan.get("ppm", 0.0) * 1e-6) * (1 << STEP_FRAC)))
    man_nco = int(round(chan.get("cfo", 0.0) / (c2.FFT_N * step) * (1 << NCO_FRAC)))
    spread = max([echo[0] for echo in chan.get("echoes", [])] + [0.0])
    rx = rx_float.receive(st["i"], st["q"], cfg, man_timing, len(case["kinds"]),
                          nco=man_nco, step=man_step, backoff=backoff, spread=spread)
    truth = [sym["preamble"] for sym in st["symbols"]]
    found = [bool(sym["preamble"]) for sym in rx]
    if truth != found and not case.get("vote_free"):
        raise RuntimeError("%s: preamble detection %s, sent %s" % (case["name"], found, truth))
    mer = rx_float.mer_db(rx, st["symbols"])
    float_errors = manual_float_errors(rx, st["symbols"])
    rx_design = rx_float.receive_design(st["i"], st["q"], cfg, man_timing, len(case["kinds"]),
                                        nco=man_nco, step=man_step, preambles=truth)
    design_mer = rx_float.mer_db(rx_design, st["symbols"])
    design_errors = manual_float_errors(rx_design, st["symbols"])
    fields = register_fields(case, man_timing, man_nco, man_step)
    script = register_script(rmap, fields, cfg.get("s0"), case)
    status = {}
    beats, (bt_mer, bt_mer_symbols), weights, fe_clips, descs, symbols = bit_true(
        st, case, fields, status)
    emitted = emitted_carriers(symbols, cfg["window_start"])
    if not case.get("lmod_error") and not case.get("vote_free"):
        for carriers, rsym, sym in zip(emitted, rx, symbols):
            if sym.get("held") or sym.get("dropped"):
                continue
            if (carriers is None) != bool(rsym["preamble"]) or (
                    carriers is not None and not np.array_equal(carriers, rsym["k"])):
                raise RuntimeError("%s: bit-true and float data cells differ on symbol %d" % (
                    case["name"], rsym["seq"]))

    if os.path.isdir(out_dir):
        shutil.rmtree(out_dir)
    os.makedirs(out_dir)
    stimulus.write_hex(os.path.join(out_dir, "stimulus.hex"), st["i"], st["q"])
    save_scripts(out_dir, rmap, script, case, st, fields, status)
    with open(os.path.join(out_dir, "tx_cells.txt"), "w") as fh:
        fh.write("\n".join(tx_cell_lines(st, emitted)) + "\n")
    bt_fmt.write(os.path.join(out_dir, "expected.txt"), beats)

    kc = cfg["window_start"] + c2.KL1 // 2
    cells = [c2.KL1 if carriers is None else len(carriers) for carriers in emitted]
    meta = {
        "name": case["name"],
        "seed": case["seed"],
        "release": case.get("release", 1),
        "mode": "6MHz" if cfg["bw6"] else "8MHz",
        "guard": "1/128" if cfg["gi128"] else "1/64",
        "window_start": cfg["window_start"],
        "kmin": cfg["kmin"],
        "kmax": cfg["kmax"],
        "notches": [list(n) for n in cfg["notches"]],
        "rc_enable": bool(cfg["rc_enable"]),
        "s0_loaded": "s0" in cfg,
        "qam": cfg["qam"],
        "symbols": case["kinds"],
        "n_symbols": len(case["kinds"]),
        "n_data_symbols": case["kinds"].count("D"),
        "n_preamble_symbols": case["kinds"].count("P"),
        "cells_per_symbol": cells,
        "beats": len(beats),
        "lmod": [sym["lmod"] for sym in rx],
        "phase_step_turns": (kc * st["ng"] % c2.FFT_N) / c2.FFT_N,
        "float_mer_db": round(float(mer), 2),
        "float_design_mer_db": round(float(design_mer), 2),
        "float_symbol_error": float_errors,
        "float_design_symbol_error": design_errors,
        "bit_true_mer_db": round(float(bt_mer), 2),
        "bit_true_mer_per_symbol_db": bt_mer_symbols,
        "bit_true_median_weight": weights,
        "bit_true_descriptors": descs,
        "agc_dropped": [int(sym["seq"]) for sym in symbols if sym.get("dropped")],
        "man_timing": man_timing,
        "backoff": backoff,
        "man_nco": man_nco,
        "man_step": man_step,
        "man_lmod": fields["man_lmod"],
        "lmod_error": case.get("lmod_error", 0),
        "registers": {k: v for k, v in fields.items() if k != "notches"},
        "input_samples": int(st["count"]),
        "clipped_samples": int(st["clipped"]),
        "front_end_clips": int(fe_clips),
        "channel": chan,
        "signal_breaks": signal_breaks(chan, st),
        "bit_true": True,
        "bit_true_dc_status": status.get("dc"),
        "bit_true_dc_dropped": status.get("dc_dropped"),
        "bit_true_agc_geared": status.get("agc_geared"),
    }
    meta.update(cases_est2d.meta_fields(symbols))
    with open(os.path.join(out_dir, "meta.json"), "w") as fh:
        json.dump(meta, fh, indent=1)
        fh.write("\n")
    return meta


# -----------------------------------------------------------------------------
# Automatic-mode case
# -----------------------------------------------------------------------------
def bit_true_auto_available():
    """The automatic bit-true receiver lives in bt_seq, which bt_chain.run calls."""
    return importlib.util.find_spec("model.bt_seq") is not None


def bt_seq_drops():
    """The bit-true receiver models an overrun drop when its run() takes drop_seqs."""
    import inspect
    from model import bt_seq
    return "drop_seqs" in inspect.signature(bt_seq.run).parameters


def event_summary(events):
    """Sequencer events of the bit-true run: name, input sample, run."""
    wanted = ("GUARD", "TIMEOUT", "LOCK", "LOCK_LOST", "RESTART", "SLIP")
    return [[entry["event"], entry["input"], entry["run"]] for entry in events
            if entry["event"] in wanted]


def float_auto(st, case):
    """Floating-point automatic receiver over the whole stimulus.

    Restarts after a loss of lock from the next symbol boundary, and after
    TIMEOUT_SYMBOLS framed symbols without lock. Returns the symbols with
    their transmitted symbol index and the acquisitions.
    """
    cfg = case["cfg"]
    spread = max([echo[0] for echo in case.get("chan", {}).get("echoes", [])] + [0.0])
    receiver = rx_float.AutoReceiver(st["i"], st["q"], cfg, spread=spread)
    start = 0.0
    symbols = []
    acquisitions = []
    while start < st["count"]:
        guard, found = receiver.run(start, max_symbols=None)
        if guard is None:
            break
        locked_at = next((n for n, sym in enumerate(found) if sym.get("lock")), None)
        if locked_at is None and len(found) > FLOAT_TIMEOUT_SYMBOLS:
            found = found[:FLOAT_TIMEOUT_SYMBOLS]
        acquisitions.append({"guard_gi128": guard["gi128"], "timing": guard["timing"],
                             "frac_cfo": round(guard["frac_cfo"], 5),
                             "first_input": round(start, 1), "symbols": len(found),
                             "locked": locked_at is not None})
        for sym in found:
            sym["tx"] = stimulus.symbol_at(st, sym["boundary_input"])
        symbols.extend(found)
        if not found:
            break
        last = found[-1]
        if not last.get("lock_lost") and locked_at is not None:
            break
        start = last["boundary_input"] + last["step"] * (c2.FFT_N + last["ng"])
    return symbols, acquisitions


def float_symbol_errors(symbols, st):
    """Error, reference power and release of each float data symbol, by tx index."""
    out = {}
    for sym in symbols:
        if sym["preamble"] or "cells" not in sym or sym["tx"] is None:
            continue
        tsym = st["symbols"][sym["tx"]]
        if tsym["preamble"] or tsym["lmod"] != sym["lmod"]:
            continue
        sent = dict(zip(tsym["k"].tolist(), tsym["cells"].tolist()))
        ref = np.array([sent[int(k)] for k in sym["k"]])
        out[sym["tx"]] = [float(np.sum(np.abs(sym["cells"] - ref) ** 2)),
                          float(np.sum(np.abs(ref) ** 2)), bool(sym["released"])]
    return out


def tx_auto_lines(st, window_start):
    """Every data cell of the window for every sent data symbol: tx k re im."""
    lines = []
    cfg_k = np.arange(window_start, window_start + c2.KL1)
    for index, tsym in enumerate(st["symbols"]):
        if tsym["preamble"]:
            continue
        data = tsym["cls"] == c2.CLS_DATA
        inside = np.isin(tsym["k"], cfg_k)
        for kk, cell in zip(tsym["k"][data & inside].tolist(),
                            tsym["cells"][data & inside].tolist()):
            lines.append("%d %d %.*f %.*f" % (index, kk, TX_DECIMALS, cell.real,
                                              TX_DECIMALS, cell.imag))
    return lines


def release_points(events, probed):
    """Per run: F, L, the first drained symbol and the symbols dropped before it."""
    points = []
    for run in sorted({entry["run"] for entry in events}):
        entered = {entry["state"]: entry["seq"] for entry in events
                   if entry["run"] == run and entry["event"] == "STATE" and
                   entry["state"] in ("FRAME", "FILL")}
        mine = [sym for sym in probed if sym["run"] == run]
        first = next((n for n, sym in enumerate(mine) if sym["outcome"] == "drained"), None)
        points.append({"run": run, "frame": entered.get("FRAME"), "fill": entered.get("FILL"),
                       "first_drained": None if first is None else mine[first]["seq"],
                       "dropped_before": len(mine) if first is None else first,
                       "dropped": sum(1 for sym in mine if sym["outcome"] != "drained")})
    return points


def state_at(events, seq):
    """Sequencer state of the first run when symbol seq is framed."""
    state = None
    for entry in events:
        if entry["run"] != 0:
            break
        if entry["event"] == "STATE" and (entry["seq"] is None or entry["seq"] <= seq):
            state = entry["state"]
    return state


def bit_true_run(case, kinds, fields):
    """Stimulus, bit-true symbols and events of a case with the given symbol kinds."""
    from model import bt_seq
    cfg = case["cfg"]
    st = stimulus.make(cfg, kinds, chan=case.get("chan", {}), seed=case["seed"],
                       lead_in=case["lead_in"])
    bt_cfg = dict(cfg, **fields)
    bt_cfg["notches"] = cfg["notches"]
    events = []
    symbols, _, _ = bt_seq.run(st["i"], st["q"], bt_cfg, None, equalize=False, events=events)
    return st, symbols, events


def preamble_state(case, kinds, fields):
    """State in which the bit-true receiver frames the case's first drained preamble, or None."""
    _, symbols, events = bit_true_run(case, kinds, fields)
    seqs = [sym["seq"] for sym in symbols if sym["preamble"] and sym["run"] == 0]
    return state_at(events, seqs[0]) if seqs else None


# The preamble of a case with preamble_state is placed where the bit-true receiver frames
# it in that state and drains it. The search starts at the first drained symbol framed in
# the state on an all-data signal, because a preamble holds the loops and may move the
# state by a symbol. A preamble held back before the release point never leaves, so it
# does not count.
def place_preamble(case, fields):
    wanted = case["preamble_state"]
    count = len(case["kinds"])
    st, symbols, events = bit_true_run(case, "D" * count, fields)
    entered = [entry["seq"] for entry in events
               if entry["event"] == "STATE" and entry["state"] == wanted and entry["run"] == 0]
    start = None
    if entered:
        framed = [sym for sym in symbols if sym["run"] == 0 and sym["seq"] >= entered[0]]
        if framed:
            start = stimulus.symbol_at(st, framed[0]["input_start"])
    if start is None:
        return case["kinds"], None
    for position in (start, start + 1, start - 1, start + 2, start + 3):
        if not 0 < position < count - 1:
            continue
        kinds = "D" * position + "P" + "D" * (count - 1 - position)
        state = preamble_state(case, kinds, fields)
        if state == wanted:
            return kinds, state
    return case["kinds"], preamble_state(case, case["kinds"], fields)


# The input of a case with cut_after_tx stops right after the last input sample that the
# window of that sent symbol needs in the first run. The next boundary is the elementary
# sample after the window, so its report never comes. The front end reads a few input
# samples ahead of the interpolated position, so the shortest input that still decides
# the symbol is searched with the bit-true receiver.
def cut_after_window(case, st, fields):
    from model import bt_seq
    bt_cfg = dict(case["cfg"], **fields)
    bt_cfg["notches"] = case["cfg"]["notches"]
    wanted = case["cut_after_tx"]

    def decided(i, q):
        probed = []
        bt_seq.run(i, q, bt_cfg, None, equalize=False, probed=probed)
        return next((sym for sym in probed if sym["run"] == 0 and "input_position" in sym and
                     stimulus.symbol_at(st, sym["input_start"]) == wanted), None)

    place = decided(st["i"], st["q"])
    if place is None or place["outcome"] != "drained" or place["preamble"]:
        raise RuntimeError("%s: sent symbol %d is not a drained data symbol of the first run"
                           % (case["name"], wanted))
    last = place["useful"] + c2.FFT_N - st["ng"] // 16 - 1
    step = tx.input_per_elementary(case["cfg"]["bw6"])
    position = place["input_position"] + (last - place["useful"]) * step
    for count in range(int(np.floor(position)) + 1, int(np.floor(position)) + 8):
        if decided(st["i"][:count], st["q"][:count]) is not None:
            return dict(st, i=st["i"][:count], q=st["q"][:count], count=count,
                        pos=st["pos"][:count], cut=count)
    raise RuntimeError("%s: no cut decides sent symbol %d" % (case["name"], wanted))


def generate_auto(case, rmap, out_dir):
    cfg = case["cfg"]
    chan = case.get("chan", {})
    nominal = int(round(tx.input_per_elementary(cfg["bw6"]) * (1 << STEP_FRAC)))
    placed_state = None
    if case.get("preamble_state") and bit_true_auto_available():
        kinds, placed_state = place_preamble(case, register_fields(case, 0, 0, nominal))
        case = dict(case, kinds=kinds)
    st = stimulus.make(cfg, case["kinds"], chan=chan, seed=case["seed"],
                       lead_in=case["lead_in"], edits=case.get("edits", ()))
    fields = register_fields(case, 0, 0, nominal)
    script = register_script(rmap, fields, cfg.get("s0"), case)
    if case.get("cut_after_tx") is not None:
        st = cut_after_window(case, st, fields)

    symbols, acquisitions = float_auto(st, case)
    errors = float_symbol_errors(symbols, st)
    err = sum(value[0] for value in errors.values() if value[2])
    ref = sum(value[1] for value in errors.values() if value[2])
    float_mer = 10 * np.log10(ref / err) if err > 0 else None

    # A case that should lock but does not in floating point has a broken stimulus
    if case.get("measured_by") != "events" and float_mer is None:
        raise RuntimeError("%s: the float receiver never locked" % case["name"])
    if case.get("measured_by") == "events" and float_mer is not None:
        raise RuntimeError("%s: the float receiver locked on a case that must time out" %
                           case["name"])

    bit_true_ok = bit_true_auto_available()
    beats = []
    cells = []
    kinds_by_seq = ""
    tx_of_seq = {}
    released = {"seq": [], "run": [], "cells": [], "kinds": "", "tx": []}
    probe = {"seq": [], "run": [], "kinds": "", "outcome": [], "release": [], "tx": []}
    events = []
    if bit_true_ok:
        from model import bt_seq
        bt_cfg = dict(cfg, **fields)
        bt_cfg["notches"] = cfg["notches"]
        probed = []
        bt_symbols, beats, _ = bt_seq.run(st["i"], st["q"], bt_cfg, None, events=events,
                                          probed=probed)
        emitted = emitted_carriers(bt_symbols, cfg["window_start"])
        # by sequence number, 0 cells and kind "-" for a symbol never released
        last_seq = max([sym["seq"] for sym in bt_symbols] + [-1])
        cells = [0] * (last_seq + 1)
        kinds = ["-"] * (last_seq + 1)
        for sym, carriers in zip(bt_symbols, emitted):
            cells[sym["seq"]] = c2.KL1 if carriers is None else len(carriers)
            kinds[sym["seq"]] = "P" if sym["preamble"] else "D"
        kinds_by_seq = "".join(kinds)
        for sym in bt_symbols:
            if "input_start" in sym:
                tx_of_seq[str(sym["seq"])] = stimulus.symbol_at(st, sym["input_start"])

        # A restart starts the sequence numbers again, so the symbols are also listed
        # in release order with their run
        for sym, carriers in zip(bt_symbols, emitted):
            released["seq"].append(int(sym["seq"]))
            released["run"].append(int(sym["run"]))
            released["cells"].append(c2.KL1 if carriers is None else len(carriers))
            released["kinds"] += "P" if sym["preamble"] else "D"
            released["tx"].append(stimulus.symbol_at(st, sym["input_start"])
                                  if "input_start" in sym else None)

        # Every symbol of the probe pass, so that the checker can tell a dropped symbol
        # that reaches the output from a missing one
        drained = 0
        for sym in probed:
            probe["seq"].append(int(sym["seq"]))
            probe["run"].append(int(sym["run"]))
            probe["kinds"] += "-" if "preamble" not in sym else "PD"[not sym["preamble"]]
            probe["outcome"].append(sym["outcome"])
            probe["release"].append(drained if sym["outcome"] == "drained" else -1)
            drained += sym["outcome"] == "drained"
            probe["tx"].append(stimulus.symbol_at(st, sym["input_start"])
                               if "input_start" in sym else None)

    if os.path.isdir(out_dir):
        shutil.rmtree(out_dir)
    os.makedirs(out_dir)
    stimulus.write_hex(os.path.join(out_dir, "stimulus.hex"), st["i"], st["q"])
    save_scripts(out_dir, rmap, script, case, st, fields)
    with open(os.path.join(out_dir, "tx_cells.txt"), "w") as fh:
        fh.write("\n".join(tx_auto_lines(st, cfg["window_start"])) + "\n")
    if bit_true_ok:
        bt_fmt.write(os.path.join(out_dir, "expected.txt"), beats)
        for seq in case.get("drop_variants", ()) if bt_seq_drops() else ():
            _, drop_beats, _ = bt_seq.run(st["i"], st["q"], bt_cfg, None, drop_seqs=[seq])
            bt_fmt.write(os.path.join(out_dir, "expected_drop_%d.txt" % seq), drop_beats)

    kc = cfg["window_start"] + c2.KL1 // 2
    meta = {
        "name": case["name"],
        "seed": case["seed"],
        "release": case.get("release", 2),
        "auto": True,
        "bit_true": bit_true_ok,
        "measured_by": case.get("measured_by", "cells"),
        "mode": "6MHz" if cfg["bw6"] else "8MHz",
        "guard": "1/128" if cfg["gi128"] else "1/64",
        "window_start": cfg["window_start"],
        "kmin": cfg["kmin"],
        "kmax": cfg["kmax"],
        "notches": [list(n) for n in cfg["notches"]],
        "rc_enable": bool(cfg["rc_enable"]),
        "qam": cfg["qam"],
        "symbols": kinds_by_seq,
        "tx_symbols": case["kinds"],
        "tx_lmod": [sym["lmod"] for sym in st["symbols"]],
        "lead_in": case["lead_in"],
        "n_symbols": sum(1 for count in released["cells"] if count > 0),
        "cells_per_symbol": cells,
        "beats": len(beats),
        "tx_of_seq": tx_of_seq,
        "release_seq": released["seq"],
        "release_run": released["run"],
        "release_cells": released["cells"],
        "release_kinds": released["kinds"],
        "release_tx": released["tx"],
        "probe_seq": probe["seq"],
        "probe_run": probe["run"],
        "probe_kinds": probe["kinds"],
        "probe_outcome": probe["outcome"],
        "probe_release": probe["release"],
        "probe_tx": probe["tx"],
        "release_points": release_points(events, probed),
        "phase_step_turns": (kc * st["ng"] % c2.FFT_N) / c2.FFT_N,
        "float_auto_mer_db": None if float_mer is None else round(float(float_mer), 2),
        "float_auto_acquisitions": acquisitions,
        "float_auto_symbol_error": {str(k): v for k, v in sorted(errors.items())},
        "slip_symbol": case.get("slip_symbol"),
        "preamble_state": case.get("preamble_state"),
        "preamble_state_seen": placed_state,
        "bit_true_events": event_summary(events),
        "registers": {k: v for k, v in fields.items() if k != "notches"},
        "input_samples": int(st["count"]),
        "input_cut": st.get("cut"),
        "clipped_samples": int(st["clipped"]),
        "channel": chan,
        "signal_breaks": signal_breaks(chan, st),
    }
    if bit_true_ok:
        meta.update(cases_est2d.meta_fields(bt_symbols))
    with open(os.path.join(out_dir, "meta.json"), "w") as fh:
        json.dump(meta, fh, indent=1)
        fh.write("\n")
    meta["float_mer_db"] = meta["float_auto_mer_db"]
    return meta


def _generate_one(case, out):
    make = generate_auto if case.get("auto") else generate
    return make(case, regs.RegisterMap(), os.path.join(out, case["name"]))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="case names (default all)")
    parser.add_argument("--out", default=CASES_DIR)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()
    every = (case_list() + cases_notch.case_list() + cases_meas.case_list()
             + cases_est2d.case_list() + cases_reset.case_list() + cases_fe.case_list()
             + cases_release.case_list() + cases_held.case_list() + cases_dc.case_list())
    cases = [case for case in every if not args.names or case["name"] in args.names]
    unknown = set(args.names) - {case["name"] for case in cases}
    if unknown:
        parser.error("unknown case: " + ", ".join(sorted(unknown)))

    # A sweep is a folder of cases that one test plays in turn
    jobs = []
    for case in cases:
        if case.get("sweep"):
            folder = os.path.join(args.out, case["name"])
            os.makedirs(folder, exist_ok=True)
            with open(os.path.join(folder, "runs.txt"), "w") as fh:
                fh.write("".join(sub["name"] + "\n" for sub in case["sweep"]))
            jobs.extend((sub, folder) for sub in case["sweep"])
        else:
            jobs.append((case, args.out))
    with cf.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        metas = list(pool.map(_generate_one, [job[0] for job in jobs], [job[1] for job in jobs]))
    for meta in metas:
        if meta.get("auto"):
            mer = meta["float_auto_mer_db"]
            print("%-26s %6d samples  MER float automatic %s, bit-true %s" % (
                meta["name"], meta["input_samples"],
                "none" if mer is None else "%.2f dB" % mer,
                "run" if meta["bit_true"] else "not available"))
            continue
        print("%-26s %6d samples  MER float %.2f dB, design float %.2f dB, bit-true %.2f dB" % (
            meta["name"], meta["input_samples"], meta["float_mer_db"],
            meta["float_design_mer_db"], meta["bit_true_mer_db"]))


if __name__ == "__main__":
    main()
