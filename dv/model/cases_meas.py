#!/usr/bin/env python3
# =============================================================================
# cases_meas.py : measurement cases and their expected results
# =============================================================================

import argparse
import json
import math
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import bt_meas       # noqa: E402
from model import c2            # noqa: E402
from model import regs          # noqa: E402
from model import stimulus      # noqa: E402

CASES_DIR = os.path.join(regs.ROOT, "dv", "tests", "cases")
EXPECTED = "meas_expected_%s.json"
MEAS_DEFAULTS = {"mer_avg": 2, "echo_avg": 1, "ing_thresh": 40, "echo_thresh": 80}
BIN_WIDTH = {False: 21, True: 11}  # 1024/P in 1/256 sample, P = 48 or 96


# -----------------------------------------------------------------------------
# Case list
# -----------------------------------------------------------------------------
def _window(block, offset):
    return c2.KL1 * block + offset


def _cfg(window_start, gi128=False, qam=4096, lmod=0, below=0, above=0):
    return {"bw6": False, "gi128": gi128, "window_start": window_start,
            "kmin": window_start - below, "kmax": window_start + c2.KL1 - 1 + above,
            "notches": [], "rc_enable": False, "qam": qam, "man_lmod": lmod}


def _data_carrier(start):
    """First carrier from start on that is a data cell in every symbol at GI 1/64."""
    k = start
    while k % c2.dx_of(False) == 0 or k % c2.KL1 in c2.CP_INDEX:
        k += 1
    return k


def case_list():
    ws_a = _window(4, 1000)
    ws_b = _window(2, 2500)
    ws_c = _window(6, 318)
    ws_cp96 = (ws_b // c2.KL1 + 1) * c2.KL1 + 96
    tone_data = _data_carrier(ws_b + 1500)
    return [
        {"name": "meas_awgn38_group1_gi64", "seed": 501, "kinds": "D" * 12, "release": 2,
         "chan": {"snr_db": 38.0},
         "meas": {"group": 1, "qam_log2": 12, "mer_avg": 3},
         "cfg": _cfg(ws_a, qam=4096, lmod=1)},
        {"name": "meas_awgn25_group8_gi128", "seed": 502, "kinds": "D" * 12, "release": 2,
         "chan": {"snr_db": 25.0},
         "meas": {"group": 8, "qam_log2": 6},
         "cfg": _cfg(ws_c, gi128=True, qam=64, lmod=3)},
        {"name": "meas_awgn20_group64_gi64", "seed": 503, "kinds": "D" * 12, "release": 2,
         "chan": {"snr_db": 20.0},
         "meas": {"group": 64, "qam_log2": 4},
         "cfg": _cfg(ws_b, qam=16, lmod=2, below=300, above=300)},
        {"name": "meas_preamble_group16_gi64", "seed": 507, "kinds": "DDPDDDDDDPDDDD",
         "release": 2, "chan": {"snr_db": 28.0},
         "meas": {"group": 16, "qam_log2": 8},
         "cfg": _cfg(ws_c, qam=256, lmod=3)},

        {"name": "meas_awgn30_6mhz_gi64", "seed": 509, "kinds": "D" * 12, "release": 3,
         "chan": {"snr_db": 30.0, "echoes": [[12.0, -8.0, 200.0]]},
         "meas": {"group": 48, "qam_log2": 8},
         "cfg": dict(_cfg(ws_b, qam=256, lmod=0, below=200, above=200), bw6=True)},

        # signal edge and a notch inside the window leave groups with few or no cells
        {"name": "meas_notch_group32_gi64", "seed": 508, "kinds": "D" * 12, "release": 2,
         "chan": {"snr_db": 30.0},
         "meas": {"group": 32, "qam_log2": 8},
         "cfg": dict(_cfg(ws_a, qam=256, lmod=1), kmin=ws_a + 150,
                     notches=[(ws_a + 1203, ws_a + 1330)])},

        # one stimulus with a tone on CP 96, one with a tone on a data carrier, one without
        {"name": "meas_ingress_cp96_gi64", "seed": 504, "kinds": "D" * 12, "release": 2,
         "chan": {"snr_db": 30.0, "tones": [[ws_cp96, 10.0]]},
         "meas": {"group": 48, "qam_log2": 8, "twin": "meas_ingress_twin_gi64",
                  "tone_carrier": ws_cp96},
         "cfg": _cfg(ws_b, qam=256, lmod=2)},
        {"name": "meas_ingress_data_gi64", "seed": 504, "kinds": "D" * 12, "release": 2,
         "chan": {"snr_db": 30.0, "tones": [[tone_data, 10.0]]},
         "meas": {"group": 48, "qam_log2": 8, "twin": "meas_ingress_twin_gi64",
                  "tone_carrier": tone_data},
         "cfg": _cfg(ws_b, qam=256, lmod=2)},
        {"name": "meas_ingress_twin_gi64", "seed": 504, "kinds": "D" * 12, "release": 2,
         "chan": {"snr_db": 30.0},
         "meas": {"group": 48, "qam_log2": 8},
         "cfg": _cfg(ws_b, qam=256, lmod=2)},

        {"name": "meas_echo20_gi64", "seed": 505, "kinds": "D" * 12, "release": 2,
         "chan": {"snr_db": 35.0, "echoes": [[20.0, -6.0, 45.0]]},
         "meas": {"group": 48, "qam_log2": 10},
         "cfg": _cfg(ws_a, qam=1024, lmod=0, below=400, above=400)},
        # echo from the sixth symbol on, the filter class stays 0 in frequency-only mode
        {"name": "meas_echo_midrun_gi64", "seed": 510, "kinds": "D" * 12, "release": 3,
         "chan": {"snr_db": 35.0, "echoes": [[40.0, -6.0, 30.0]], "echo_from": 5},
         "meas": {"group": 48, "qam_log2": 10},
         "cfg": _cfg(ws_a, qam=1024, lmod=2, below=400, above=400)},
        {"name": "meas_echo_two_gi128", "seed": 506, "kinds": "D" * 12, "release": 2,
         "chan": {"snr_db": 35.0, "echoes": [[9.0, -10.0, 120.0], [21.0, -14.0, -60.0]]},
         "meas": {"group": 48, "qam_log2": 10},
         "cfg": _cfg(ws_c, gi128=True, qam=1024, lmod=1)},
    ] + (cp96_grid_case_list() + cp96_edge_case_list() + cp96_end_case_list()
         + edge_pilot_case_list() + cp96_first_case_list() + noise_twin_case_list()
         + cp96_late_case_list() + replaced_cp_case_list() + held_erasure_case_list())


# -----------------------------------------------------------------------------
# Ingress on continual pilot 96 with the on-grid symbol in every period
# -----------------------------------------------------------------------------
# Continual pilot 96 of block 3 is window carrier 715, and it lies on the
# scattered-pilot grid of every symbol with l mod 4 = 0.
def cp96_grid_case_list():
    block = 3
    window_start = c2.KL1 * block - 619
    tone = c2.KL1 * block + 96
    meas = {"group": 48, "qam_log2": 12, "mer_avg": 2, "echo_avg": 2}
    cases = [
        {"name": "meas_ingress_cp96_grid_gi64", "seed": 520,
         "chan": {"snr_db": 35.0, "tones": [[tone, 10.0]]},
         "meas": dict(meas, twin="meas_ingress_cp96_grid_twin_gi64", tone_carrier=tone)},
        {"name": "meas_ingress_cp96_grid_twin_gi64", "seed": 520,
         "chan": {"snr_db": 35.0}, "meas": meas},
    ]
    for case in cases:
        case.update({"kinds": "D" * 12, "release": 2, "lead_in": 2,
                     "cfg": _cfg(window_start, qam=4096, lmod=0)})
    return cases


# -----------------------------------------------------------------------------
# Ingress on continual pilot 96 near either end of the window
# -----------------------------------------------------------------------------
# The signal runs 400 carriers past both window ends, so the span ends are
# predicted. The edge20 case puts the pilot among the first two grid pilots of a
# signal that starts at the window. At window carrier 104 the pilot is the fifth
# grid pilot of the segment, and the tone phase of the low case nearly cancels it,
# so low_phase turns the tone by an eighth of a turn.
CP96_EDGE_CASES = (("low", 104, 400, 0.0), ("high", 3304, 400, 0.0),
                   ("high3140", 3140, 400, 0.0), ("edge20", 20, 0, 0.0),
                   ("low_phase", 104, 400, 0.125))


def cp96_edge_case_list():
    tone = c2.KL1 * 3 + 96
    meas = {"group": 48, "qam_log2": 12, "mer_avg": 2, "echo_avg": 2}
    cases = []
    for number, (label, carrier, margin, phase) in enumerate(CP96_EDGE_CASES):
        name = "meas_ingress_cp96_%s_gi64" % label
        twin = "meas_ingress_cp96_%s_twin_gi64" % label
        common = {"seed": 530 + number, "kinds": "D" * 12, "release": 2, "lead_in": 2,
                  "cfg": _cfg(tone - carrier, qam=4096, lmod=0, below=margin, above=margin)}
        cases += [
            dict(common, name=name, chan={"snr_db": 35.0, "tones": [[tone, 10.0, phase]]},
                 meas=dict(meas, twin=twin, tone_carrier=tone)),
            dict(common, name=twin, chan={"snr_db": 35.0}, meas=meas),
        ]
    return cases



# -----------------------------------------------------------------------------
# Ingress on continual pilot 96 near either span end, by guard, mode and phase
# -----------------------------------------------------------------------------
# The pilot lies 20 to 300 carriers from a window end, with the signal 400
# carriers past both ends unless a margin of 0 is given. At GI 1/128 the pilot
# at window carrier 20 is the second grid pilot of its segment. The tone phase
# is in turns.
CP96_END_CASES = (
    # label          carrier margin phase  gi128  est_2d
    ("lo20",         20,     400,   0.250, False, False),
    ("lo104",        104,    400,   0.500, False, False),
    ("lo200",        200,    400,   0.375, False, False),
    ("lo300",        300,    400,   0.750, False, False),
    ("hi20",         3388,   400,   0.125, False, False),
    ("hi104",        3304,   400,   0.625, False, False),
    ("hi200",        3208,   400,   0.875, False, False),
    ("hi300",        3108,   400,   0.250, False, False),
    ("hi20_edge",    3388,   0,     0.375, False, False),
    ("lo104",        104,    400,   0.875, False, False),
    ("lo20",         20,     400,   0.500, True,  False),
    ("hi200",        3208,   400,   0.750, True,  False),
    ("lo104_2d",     104,    400,   0.375, False, True),
    ("lo300",        300,    400,   0.375, True,  False),
    ("mid1704_2d",   1704,   400,   0.625, False, True),
    ("hi104_2d",     3304,   400,   0.250, False, True),
    ("lo20_2d",      20,     400,   0.750, False, True),
    ("hi200_2d",     3208,   400,   0.125, True,  True),
)


def cp96_end_case_list():
    tone = c2.KL1 * 3 + 96
    meas = {"group": 48, "qam_log2": 12, "mer_avg": 2, "echo_avg": 2}
    cases = []
    twins = {}
    for label, carrier, margin, phase, gi128, two_d in CP96_END_CASES:
        guard = "gi128" if gi128 else "gi64"
        key = (carrier, margin, gi128, two_d)
        twin = "meas_ingress_cp96_end_%d_%d_%s%s_twin" % (carrier, margin, guard,
                                                          "_2d" if two_d else "")
        cfg = dict(_cfg(tone - carrier, gi128=gi128, qam=4096, lmod=0, below=margin,
                        above=margin), est_2d=two_d)
        common = {"seed": 540 + len(twins) if key not in twins else twins[key],
                  "kinds": "D" * 12, "release": 4 if two_d else 2, "lead_in": 2, "cfg": cfg}
        if key not in twins:
            twins[key] = common["seed"]
            cases.append(dict(common, name=twin, chan={"snr_db": 35.0}, meas=meas))
        name = "meas_ingress_cp96_%s_p%d_%s" % (label, int(round(phase * 8)), guard)
        cases.append(dict(common, name=name, chan={"snr_db": 35.0, "tones": [[tone, 10.0, phase]]},
                          meas=dict(meas, twin=twin, tone_carrier=tone)))
    return cases


# -----------------------------------------------------------------------------
# Ingress on continual pilot 96 in two-dimensional mode, and a tone that starts late
# -----------------------------------------------------------------------------
# The signal runs 400 carriers past both window ends. A tone with a start symbol
# begins at the guard of that framed symbol, so the pilot's earlier passes are clean.
# Window carrier 1004 puts the window at 9316, where the ramp of the back-off leaves
# the continual pilots the least coherent sum.
CP96_LATE_CASES = (
    # label            carrier phase  gi128  est_2d start
    ("lo200_2d",       200,    0.125, False, True,  None),
    ("hi300_2d",       3108,   0.375, False, True,  None),
    ("hi20_2d",        3388,   0.875, False, True,  None),
    ("lo20_2d",        20,     0.250, True,  True,  None),
    ("lo300_2d",       300,    0.750, True,  True,  None),
    ("hi104_2d",       3304,   0.500, True,  True,  None),
    ("lo104_late",     104,    0.625, False, False, 4),
    ("lo200_2d_late",  200,    0.250, True,  True,  5),
    ("mid1004_2d",     1004,   0.375, False, True,  None),
    ("mid1004_2d_late", 1004,  0.625, False, True,  5),
)


def cp96_late_case_list():
    tone = c2.KL1 * 3 + 96
    meas = {"group": 48, "qam_log2": 12, "mer_avg": 2, "echo_avg": 2}
    cases = []
    twins = {}
    for label, carrier, phase, gi128, two_d, start in CP96_LATE_CASES:
        guard = "gi128" if gi128 else "gi64"
        key = (carrier, gi128, two_d)
        if key not in twins:
            twins[key] = ("meas_ingress_cp96_span_%d_%s%s_twin" % (
                carrier, guard, "_2d" if two_d else ""), 580 + len(twins))
        twin, seed = twins[key]
        cfg = dict(_cfg(tone - carrier, gi128=gi128, qam=4096, lmod=0, below=400, above=400),
                   est_2d=two_d)
        common = {"seed": seed, "kinds": "D" * 12, "release": 4 if two_d else 2, "lead_in": 2,
                  "cfg": cfg}
        if not any(case["name"] == twin for case in cases):
            cases.append(dict(common, name=twin, chan={"snr_db": 35.0}, meas=meas))
        wave = [tone, 10.0, phase] + ([start] if start is not None else [])
        name = "meas_ingress_cp96_%s_p%d_%s" % (label, int(round(phase * 8)), guard)
        cases.append(dict(common, name=name, chan={"snr_db": 35.0, "tones": [wave]},
                          meas=dict(meas, twin=twin, tone_carrier=tone)))
    return cases


# -----------------------------------------------------------------------------
# Tones on continual pilots that the estimator replaces without the tests
# -----------------------------------------------------------------------------
# Every case is two-dimensional at 35 dB SNR with a twin without the tone. The start
# case begins on a preamble at input RMS 512 with the registers at their reset values.
# The held cases keep MAN_NCO 0 with tuner DC, so the window centre is held next to a
# replaced continual pilot. The notch of the last case ends 6 carriers below the tone.
CP96_B3 = c2.KL1 * 3 + 96
CP804_B3 = c2.KL1 * 3 + 804
HALF_PILOT_DB = 20 * math.log10(0.4 * c2.PILOT_AMP)
PRESET_LOOPS = {"iq_override": 1, "agc_override": 1}
REPLACED_CP_CASES = (
    # label          window          gi128  margin tone      dB             phase  kinds
    ("start_2d",      CP96_B3 - 200,  False, 0,     CP96_B3,  10.0,          0.125, "P" + "D" * 12,
     {"at_reset": True, "level": 512}),
    ("cp804_2d",      c2.KL1 * 3,     False, 0,     CP804_B3, 10.0,          0.625, "D" * 12, {}),
    ("held4176_2d",   2472,           False, 0,     4188,     10.0,          0.375, "D" * 20,
     {"dc": [6, -2]}),
    ("held3456_2d",   1752,           True,  0,     3504,     10.0,          0.875, "D" * 20,
     {"dc": [3, -6]}),
    ("margin3504_2d", 3558,           False, 400,   3504,     10.0,          0.250, "D" * 12, {}),
    ("notch96_2d",    CP96_B3 - 1000, False, 0,     CP96_B3,  HALF_PILOT_DB, 0.500, "D" * 12,
     {"notch": (CP96_B3 - 133, CP96_B3 - 6)}),
)

def replaced_cp_case_list():
    meas = {"group": 48, "qam_log2": 12, "mer_avg": 2, "echo_avg": 2}
    cases = []
    for number, (label, window_start, gi128, margin, tone, level_db, phase, kinds,
                 extra) in enumerate(REPLACED_CP_CASES):
        guard = "gi128" if gi128 else "gi64"
        cfg = dict(_cfg(window_start, gi128=gi128, qam=4096, lmod=0, below=margin,
                        above=margin), est_2d=True)
        if "notch" in extra:
            cfg["notches"] = [list(extra["notch"])]
        chan = {"snr_db": 35.0}
        common = {"seed": 620 + number, "kinds": kinds, "release": 4, "lead_in": 2,
                  "cfg": cfg}
        if extra.get("at_reset"):
            common.update(at_reset=True, release=2)
            chan["level"] = extra["level"] / math.sqrt(2.0) / 2048
        if "dc" in extra:
            common.update(registers=dict(PRESET_LOOPS), read_dc=True)
            chan["dc"] = list(extra["dc"])
        name = "meas_ingress_replaced_%s_%s" % (label, guard)
        twin = name + "_twin"
        cases += [
            dict(common, name=name, chan=dict(chan, tones=[[tone, level_db, phase]]),
                 meas=dict(meas, twin=twin, tone_carrier=tone)),
            dict(common, name=twin, chan=chan, meas=meas),
        ]
    return cases


# -----------------------------------------------------------------------------
# Erased held data cells without a tone
# -----------------------------------------------------------------------------
# The window of the held4176 case with frames of six data symbols, so reports of the
# held scattered pilot lie 1 to 3 symbols apart across a preamble and the held data cells
# after an apply point are erased while they carry the tuner DC.
HELD_FRAMES_KINDS = "DD" + ("P" + "D" * 6) * 4


def held_erasure_case_list():
    meas = {"group": 48, "qam_log2": 12, "mer_avg": 2, "echo_avg": 2}
    cfg = dict(_cfg(2472, qam=4096, lmod=0), est_2d=True)
    return [{"name": "meas_held4176_frames6_2d_gi64", "seed": 640, "kinds": HELD_FRAMES_KINDS,
             "release": 4, "lead_in": 2, "cfg": cfg, "registers": dict(PRESET_LOOPS),
             "read_dc": True, "chan": {"snr_db": 35.0, "dc": [6, -2]}, "meas": meas}]


# -----------------------------------------------------------------------------
# Ingress on an edge pilot, the anchor of a segment side
# -----------------------------------------------------------------------------
# One tone sits on the edge pilot at Kmin, the other on the edge pilot below a
# notch, so the left and the right anchor are each disturbed once.
def edge_pilot_case_list():
    window_start = c2.KL1 * 3 - 619
    base = _cfg(window_start, qam=4096, lmod=0, below=400, above=400)
    notch = (window_start + 1203, window_start + 1330)
    layouts = (("kmin", 560, dict(base, kmin=window_start + 150), window_start + 150),
               ("notch", 562, dict(base, notches=[notch]), notch[0] - 1))
    meas = {"group": 48, "qam_log2": 12, "mer_avg": 2, "echo_avg": 2}
    cases = []
    for label, seed, cfg, tone in layouts:
        if tone % c2.KL1 in c2.CP_INDEX or tone % c2.dx_of(False) == 0:
            raise ValueError("edge-pilot ingress case: carrier %d is on another pilot" % tone)
        name = "meas_ingress_edge_%s_gi64" % label
        twin = "meas_ingress_edge_%s_twin_gi64" % label
        common = {"seed": seed, "kinds": "D" * 12, "release": 2, "lead_in": 2, "cfg": cfg}
        cases += [
            dict(common, name=name, chan={"snr_db": 35.0, "tones": [[tone, 10.0, 0.25]]},
                 meas=dict(meas, twin=twin, tone_carrier=tone)),
            dict(common, name=twin, chan={"snr_db": 35.0}, meas=meas),
        ]
    return cases

# -----------------------------------------------------------------------------
# Ingress on the first pilot with a residual after the datapath reset
# -----------------------------------------------------------------------------
# Continual pilot 96 lies at window carrier 20, span cell 116, and no continual
# pilot lies below it in the span. The first data symbol has it off the grid, so its
# CP residual is the first residual of the noise states.
CP96_FIRST_CASES = (
    # label   phase  gi128  lmod
    ("first", 0.375, False, 1),
    ("first", 0.750, False, 3),
    ("first", 0.125, True,  1),
)


def cp96_first_case_list():
    tone = c2.KL1 * 3 + 96
    carrier = 20
    meas = {"group": 48, "qam_log2": 12, "mer_avg": 2, "echo_avg": 2}
    cases = []
    for number, (label, phase, gi128, lmod) in enumerate(CP96_FIRST_CASES):
        guard = "gi128" if gi128 else "gi64"
        dx = c2.dx_of(gi128)
        if (tone - dx * lmod) % (c2.DY * dx) == 0:
            raise ValueError("first-pilot case: CP 96 on the grid of the first data symbol")
        twin = "meas_ingress_cp96_first_l%d_%s_twin" % (lmod, guard)
        common = {"seed": 570 + number, "kinds": "D" * 12, "release": 2, "lead_in": 2,
                  "cfg": _cfg(tone - carrier, gi128=gi128, qam=4096, lmod=lmod, below=400,
                              above=400)}
        name = "meas_ingress_cp96_%s_p%d_l%d_%s" % (label, int(round(phase * 8)), lmod, guard)
        cases += [
            dict(common, name=name, chan={"snr_db": 35.0, "tones": [[tone, 10.0, phase]]},
                 meas=dict(meas, twin=twin, tone_carrier=tone)),
            dict(common, name=twin, chan={"snr_db": 35.0}, meas=meas),
        ]
    return cases


# -----------------------------------------------------------------------------
# Noise twins: the same stimulus with slightly more noise
# -----------------------------------------------------------------------------
# The noise of the second case is the same draw scaled up, so every residual rises by
# about the extra noise, and the global noise state of some symbols is carried across
# a power of two between the two cases.
NOISE_TWIN_CASES = (
    # label       carrier gi128  seed  extra dB
    ("step_gi64",   104,  False, 603,  0.3),
    ("step_gi128", 3304,  True,  608,  0.3),
)


def noise_twin_case_list():
    centre = c2.KL1 * 3 + 96
    cases = []
    for label, carrier, gi128, seed, extra in NOISE_TWIN_CASES:
        common = {"seed": seed, "kinds": "D" * 12, "release": 2, "lead_in": 2,
                  "cfg": _cfg(centre - carrier, gi128=gi128, qam=4096, lmod=0, below=400,
                              above=400)}
        cases += [dict(common, name="noise_twin_%s" % label, chan={"snr_db": 35.0}),
                  dict(common, name="noise_twin_%s_more" % label,
                       chan={"snr_db": 35.0 - extra})]
    return cases


def find_case(name):
    from model import cases_notch
    from model import gen_cases
    for case in case_list() + gen_cases.case_list() + cases_notch.case_list():
        if case["name"] == name:
            return case
    raise KeyError("no case %s" % name)


# -----------------------------------------------------------------------------
# Expected measurement results
# -----------------------------------------------------------------------------
def bit_true_symbols(case, meta):
    """Bit-true symbols of a generated case that reach the estimator, from the values its
    meta.json records. A dropped symbol is probed only and has no estimate."""
    from model import gen_cases
    st = stimulus.make(case["cfg"], case["kinds"], chan=case.get("chan", {}),
                       seed=case["seed"], lead_in=case.get("lead_in", stimulus.LEAD_IN))
    fields = gen_cases.register_fields(case, meta["man_timing"], meta["man_nco"],
                                       meta["man_step"])
    return [sym for sym in gen_cases.bit_true(st, case, fields)[-1] if not sym.get("dropped")]


def settings_of(case):
    """Measurement settings of a case, all fields given."""
    fields = dict(bt_meas.SETTINGS, **MEAS_DEFAULTS)
    fields["bin_width"] = BIN_WIDTH[case["cfg"]["gi128"]]
    fields.update({k: v for k, v in case.get("meas", {}).items() if k in bt_meas.SETTINGS})
    return fields


def expected(case_dir, settings):
    """Model results of the measurement unit for one case folder, cached there."""
    fields = dict(bt_meas.SETTINGS, **settings)
    key = "_".join("%d" % fields[name] for name in sorted(bt_meas.SETTINGS))
    path = os.path.join(case_dir, EXPECTED % key)
    if os.path.exists(path):
        return json.load(open(path))
    meta = json.load(open(os.path.join(case_dir, "meta.json")))
    case = find_case(meta["name"])
    result = bt_meas.measure(bit_true_symbols(case, meta), fields)
    # Two tests on one case may both get here, so the file appears whole or not at all
    partial = "%s.%d" % (path, os.getpid())
    with open(partial, "w") as fh:
        json.dump(result, fh)
        fh.write("\n")
    os.replace(partial, path)
    return result


def main():
    parser = argparse.ArgumentParser(description="writes the measurement results of the cases")
    parser.add_argument("names", nargs="*", help="case names (default all of this list)")
    parser.add_argument("--out", default=CASES_DIR)
    opts = parser.parse_args()
    failures, figures = bt_meas.selftest()
    for name, value in sorted(figures.items()):
        print("bt_meas %-28s %.3f" % (name, value))
    for text in failures:
        print("FAIL bt_meas: " + text)
    if failures:
        return 1
    for case in case_list():
        if opts.names and case["name"] not in opts.names:
            continue
        folder = os.path.join(opts.out, case["name"])
        if not os.path.isdir(folder):
            print("%s: no case folder, run gen_cases first" % case["name"])
            return 1
        settings = settings_of(case)
        result = expected(folder, settings)
        updates = result["mer_updates"]
        print("%-26s group %2d, %d MER periods, %d echo periods" % (
            case["name"], settings["group"], len(updates), len(result["echo_updates"])))
    return 0


if __name__ == "__main__":
    sys.exit(main())
