# =============================================================================
# cases_est2d.py : top-level cases of two-dimensional estimation
# =============================================================================

import math

import numpy as np

from . import c2

TS64 = c2.FFT_N + 64


# -----------------------------------------------------------------------------
# Geometry
# -----------------------------------------------------------------------------
def _window(block, offset):
    return c2.KL1 * block + offset


def _cfg(window_start, gi128=False, bw6=False, man_lmod=0, margin=0, notches=(), qam=4096):
    return {"bw6": bw6, "gi128": gi128, "window_start": window_start,
            "kmin": window_start - margin, "kmax": window_start + c2.KL1 - 1 + margin,
            "notches": list(notches), "rc_enable": False, "qam": qam, "man_lmod": man_lmod,
            "est_2d": True}


def _between_pilots(window_start, dx):
    """A notch whose borders fall between two Dx carriers, off the multiples of 6."""
    start = (window_start + 1500) // dx * dx + 5
    stop = start + 3 * dx + 2
    for k in (start - 1, stop + 1):
        if k % dx == 0 or k % c2.PILOT_STEP == 0 or k % c2.KL1 in c2.CP_INDEX:
            raise ValueError("two-dimensional notch case: border %d on a pilot comb" % k)
    return [(start, stop)]


def _slip_at(symbol, lead_in, fraction):
    return int(round((lead_in + (symbol + fraction) * TS64) * 2))


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
# The ramp of a window 4 samples into the guard leaves a mean continual-pilot phasor of
# 0.052 at window 7212 and 0.016 at window 9316, the least of any window at GI 1/64.
def case_list():
    ws_a = _window(4, 1000)
    ws_b = _window(2, 2500)
    ws_d = _window(1, 77)
    ws_cancel = _window(2, 396)
    gi64 = _cfg(ws_a)
    gi128 = _cfg(ws_a, gi128=True, man_lmod=2)
    echo64 = [[57.6, -10.0, 30.0]]
    echo128 = [[28.8, -10.0, 30.0]]
    cases = [
        {"name": "est2d_clean_gi64", "seed": 601, "kinds": "D" * 10, "cfg": gi64},
        {"name": "est2d_clean_gi128", "seed": 602, "kinds": "D" * 10, "cfg": gi128},
        {"name": "est2d_clean_6mhz", "seed": 603, "kinds": "D" * 10,
         "cfg": _cfg(ws_a, bw6=True, man_lmod=1)},
        {"name": "est2d_clean_w7212_gi64", "seed": 615, "kinds": "D" * 10,
         "cfg": _cfg(ws_cancel, margin=400)},
        {"name": "est2d_clean_w9316_gi64", "seed": 616, "kinds": "D" * 10,
         "cfg": _cfg(ws_b, margin=400)},
        {"name": "est2d_clean_w9316_gi128", "seed": 617, "kinds": "D" * 10,
         "cfg": _cfg(ws_b, gi128=True, margin=400)},
        {"name": "est2d_frame_one_preamble", "seed": 604, "kinds": "D" * 8 + "P" + "D" * 8,
         "cfg": _cfg(ws_d, qam=1024)},
        {"name": "est2d_frame_three_preambles", "seed": 605,
         "kinds": "D" * 6 + "PPP" + "D" * 8, "cfg": _cfg(ws_d, man_lmod=2, qam=1024)},
        {"name": "est2d_long_echo_gi128", "seed": 606, "kinds": "D" * 10,
         "chan": {"echoes": [[40.0, -10.0, 60.0]]}, "cfg": _cfg(ws_b, gi128=True, man_lmod=3)},
        {"name": "est2d_notch_s0_gi64", "seed": 607, "kinds": "D" * 10,
         "cfg": dict(_cfg(ws_b, margin=200, notches=_between_pilots(ws_b, 12), man_lmod=1),
                     rc_enable=True, s0=c2.s0_random(np.random.default_rng(6070), 0.02))},
        {"name": "est2d_notch_gi128", "seed": 608, "kinds": "D" * 10,
         "cfg": _cfg(ws_b, gi128=True, margin=200, notches=_between_pilots(ws_b, 24))},
        {"name": "est2d_echo_midrun_gi64", "seed": 609, "kinds": "D" * 14,
         "chan": {"echoes": echo64, "echo_from": 6}, "cfg": _cfg(ws_a, man_lmod=3)},
        {"name": "est2d_outer_echo_gi128", "seed": 610, "kinds": "D" * 10,
         "chan": {"echoes": echo128}, "cfg": _cfg(ws_a, gi128=True, man_lmod=1)},
        {"name": "fo_outer_echo_gi128", "seed": 610, "kinds": "D" * 10,
         "chan": {"echoes": echo128}, "cfg": dict(_cfg(ws_a, gi128=True, man_lmod=1),
                                                  est_2d=False)},
        {"name": "est2d_short_frame_gi64", "seed": 612,
         "kinds": "D" * 5 + "P" + "DD" + "P" + "D" * 6, "cfg": _cfg(ws_d, man_lmod=2, qam=1024)},
        {"name": "fo_echo_step_gi64", "seed": 613, "kinds": "D" * 16,
         "chan": {"snr_db": 35.0, "echoes": [[80.0, -6.0, 60.0]], "echo_from": 8},
         "cfg": dict(_cfg(ws_a, margin=400), est_2d=False)},
        {"name": "est2d_short_frame_awgn30_gi64", "seed": 614,
         "kinds": "D" * 5 + "P" + "DD" + "P" + "D" * 6, "chan": {"snr_db": 30.0},
         "cfg": _cfg(ws_d, man_lmod=2, qam=1024)},
        {"name": "est2d_awgn35_echo_gi64", "seed": 611, "kinds": "D" * 10,
         "chan": {"snr_db": 35.0, "echoes": echo64}, "cfg": _cfg(ws_a, margin=400)},
        {"name": "est2d_echo_step_gi64", "seed": 613, "kinds": "D" * 16,
         "chan": {"snr_db": 35.0, "echoes": [[80.0, -6.0, 60.0]], "echo_from": 8},
         "cfg": _cfg(ws_a, margin=400)},
    ]
    for case in cases:
        case["release"] = 4
    return (cases + hold_case_list() + echo_weight_case_list() + ingress_weight_case_list()
            + auto_case_list())


# -----------------------------------------------------------------------------
# Timeline breaks under backpressure
# -----------------------------------------------------------------------------
# No frame length here is a multiple of four, so the first data symbol of every
# frame after the first breaks the timeline while three symbols are held.
def hold_case_list():
    ws_a = _window(4, 1000)
    six = "P" + "D" * 6 + "P" + "D" * 6 + "P" + "D" * 4
    mixed = "P" + "D" * 5 + "P" + "D" * 6 + "P" + "D" * 7 + "P" + "D" * 4
    cases = [
        {"name": "est2d_break_stall_gi64", "seed": 631, "kinds": six, "cfg": _cfg(ws_a)},
        {"name": "est2d_break_frames_gi64", "seed": 632, "kinds": mixed, "cfg": _cfg(ws_a)},
        {"name": "est2d_break_frames_gi128", "seed": 633, "kinds": mixed,
         "cfg": _cfg(ws_a, gi128=True)},
    ]
    for case in cases:
        case["lead_in"] = 2
        case["release"] = 4
    return cases


# -----------------------------------------------------------------------------
# Weights on a static echo inside the guard
# -----------------------------------------------------------------------------
ECHOES_IN_GUARD = {
    "echo19": [19.0, -6.0, 40.0],
    "echo40": [40.0, -10.0, 130.0],
    "echo8": [8.0, -3.0, -70.0],
}


def echo_weight_case_list():
    ws_a = _window(4, 1000)
    cases = []
    for number, (label, echo) in enumerate(sorted(ECHOES_IN_GUARD.items())):
        for two_d in (False, True):
            cases.append({
                "name": "%s_weights_%s_gi64" % ("est2d" if two_d else "fo", label),
                "seed": 640 + 2 * number + two_d, "kinds": "D" * (10 if two_d else 8),
                "lead_in": 2, "chan": {"echoes": [echo]},
                "cfg": dict(_cfg(ws_a), est_2d=two_d), "release": 4})
    return cases


# -----------------------------------------------------------------------------
# Weights under ingress on a scattered pilot
# -----------------------------------------------------------------------------
# The tone lies 10 dB below a data cell on a multiple of 48 in mid-window, a
# grid pilot of every symbol with l mod 4 = 0 and no continual pilot.
# The top cases move the window by 32 carriers, so the pilot lies 8 carriers below the
# top of its noise group, and the gi128 case has P = 96.
SP_INGRESS_CASES = (
    # name                            seed  shift  gi128  est_2d
    ("fo_weights_ingress_sp_gi64",    650,  0,     False, False),
    ("fo_weights_ingress_sp_gi128",   651,  0,     True,  False),
    ("fo_weights_ingress_sp_top_gi64", 652, -32,   False, False),
    ("est2d_weights_ingress_sp_gi64", 653,  0,     False, True),
)


def ingress_weight_case_list():
    cases = []
    for name, seed, shift, gi128, two_d in SP_INGRESS_CASES:
        ws = _window(4, 1000) + shift
        comb = 4 * c2.dx_of(gi128)
        tone = (ws + c2.KL1 // 2) // comb * comb
        if tone % c2.KL1 in c2.CP_INDEX:
            raise ValueError("scattered-pilot ingress case: carrier %d is a continual pilot"
                             % tone)
        cases.append({"name": name, "seed": seed, "kinds": "D" * 12, "lead_in": 2,
                      "chan": {"tones": [[tone, -10.0]]},
                      "cfg": dict(_cfg(ws, gi128=gi128), est_2d=two_d), "release": 4})
    return cases + ingress_window_case_list()


# The same tone over windows spread across the carrier range. The phase is the l mod 4
# of the symbols in which the tone's carrier is a grid pilot, and the offset is its place
# in its noise group of 48 span carriers. In the last six the tone lies in the group of
# the first residuals after the datapath reset, or on the first or second grid pilot
# above Kmin.
SP_INGRESS_WINDOWS = (
    # name                          seed  window  tone    gi128  phase offset
    ("fo_ingress_sp_w530897_gi64",  660,  530897, 532608, False),  # 0  31
    ("fo_ingress_sp_w329551_gi64",  661,  329551, 331152, False),  # 0  17
    ("fo_ingress_sp_w552513_gi64",  662,  552513, 554496, False),  # 0  15
    ("fo_ingress_sp_w94504_gi64",   663,  94504,  96192,  False),  # 0  8
    ("fo_ingress_sp_w731210_gi64",  664,  731210, 732396, False),  # 1  34
    ("fo_ingress_sp_w640007_gi64",  665,  640007, 642888, False),  # 2  1
    ("fo_ingress_sp_w187333_gi64",  666,  187333, 189828, False),  # 3  47
    ("fo_ingress_sp_w412345_gi128", 667,  412345, 413232, True),   # 2  23
    ("fo_ingress_sp_w873024_gi128", 668,  873024, 874656, True),   # 0  0
    ("fo_ingress_sp_w950468_gi64",  669,  950468, 950832, False),  # 0  28
    ("fo_ingress_sp_w85827_gi64",   670,  85827,  86160,  False),  # 0  45
    ("fo_ingress_sp_w479424_gi128", 671,  479424, 479712, True),   # 0  0
    ("fo_ingress_sp_w300024_gi64",  672,  300024, 300096, False),  # 0  24
    ("fo_ingress_sp_w300048_gi64",  673,  300048, 300096, False),  # 0  0
    ("fo_ingress_sp_w700032_gi128", 674,  700032, 700128, True),   # 0  0
)

# The same with the echo of fo_weights_echo19, on whose channel the CP limit replaces grid
# residuals of the tone's group in the symbols between the tone's grid symbols.
SP_INGRESS_ECHO_WINDOWS = (
    # name                                 seed  window  tone
    ("fo_ingress_sp_echo19_w552513_gi64",  675,  552513, 554496),
    ("fo_ingress_sp_echo19_w94504_gi64",   676,  94504,  96192),
    ("fo_ingress_sp_echo19_w530897_gi64",  677,  530897, 532608),
    ("fo_ingress_sp_echo19_w329551_gi64",  678,  329551, 331152),
)

INGRESS_LEVEL = 512 / math.sqrt(2.0) / 2048   # complex RMS of 512 LSB
PRESET_FRONT_END = {"dc_override": 1, "iq_override": 1, "agc_override": 1}


def ingress_window_case_list():
    cases = []
    for name, seed, ws, tone, gi128 in SP_INGRESS_WINDOWS:
        dx = c2.dx_of(gi128)
        if tone % dx or tone % c2.KL1 in c2.CP_INDEX:
            raise ValueError("scattered-pilot ingress case: carrier %d is no scattered pilot "
                             "or a continual pilot" % tone)
        cases.append({"name": name, "seed": seed, "kinds": "D" * 12, "lead_in": 2,
                      "chan": {"tones": [[tone, -10.0]], "level": INGRESS_LEVEL},
                      "cfg": dict(_cfg(ws, gi128=gi128), est_2d=False),
                      "reset_registers": True, "registers": dict(PRESET_FRONT_END),
                      "release": 4})
    for name, seed, ws, tone in SP_INGRESS_ECHO_WINDOWS:
        cases.append({"name": name, "seed": seed, "kinds": "D" * 12, "lead_in": 2,
                      "chan": {"tones": [[tone, -10.0]], "level": INGRESS_LEVEL,
                               "echoes": [ECHOES_IN_GUARD["echo19"]]},
                      "cfg": dict(_cfg(ws), est_2d=False),
                      "reset_registers": True, "registers": dict(PRESET_FRONT_END),
                      "release": 4})
    return cases


# The half-sample lead-in of est2d_auto_frac_half puts the window of the first run
# half a sample from the signal, so the settling update slips, and the run ends
# on the idle flush with its last symbols holding earlier pilots.
def auto_case_list():
    """Automatic cases: flushes on an overrun, a lock loss and a slip."""
    ws_d = _window(1, 77)
    narrow = dict(_cfg(ws_d, man_lmod=2))
    cases = [
        {"name": "est2d_auto_slip", "seed": 407, "kinds": "D" * 26, "lead_in": 2750.0,
         "cfg": narrow, "chan": {"cfo": 7.3, "slips": [[_slip_at(16, 2750.0, 0.4), 1]]},
         "slip_symbol": 16},
        {"name": "est2d_auto_overrun", "seed": 622, "kinds": "D" * 24, "lead_in": 100.0,
         "cfg": narrow, "chan": {"cfo": 2.0}, "drop_variants": [14, 15, 16, 17]},
        {"name": "est2d_auto_lock_loss", "seed": 409, "kinds": "D" * 38, "lead_in": 1900.0,
         "cfg": narrow, "chan": {"cfo": 11.0, "gap_noise_db": -40.0,
                                 "gaps": [[_slip_at(12, 1900.0, 0.3), 3 * 2 * TS64]]}},
        {"name": "est2d_auto_frac_half", "seed": 451, "kinds": "D" * 20, "lead_in": 1234.5,
         "cfg": narrow, "chan": {"cfo": 2.7}},
    ]
    for case in cases:
        case["auto"] = True
        case["release"] = 4
    return cases


# -----------------------------------------------------------------------------
# Case description
# -----------------------------------------------------------------------------
def meta_fields(symbols):
    """Output order, held symbols and flushes of a two-dimensional model run."""
    if not any("emit_index" in sym for sym in symbols):
        return {}
    left = sorted((sym for sym in symbols if "emit_index" in sym),
                  key=lambda sym: sym["emit_index"])
    return {
        "est_2d": True,
        "est2d_order": [[int(sym["seq"]), int(bool(sym["desc"]["preamble"]))] for sym in left],
        "est2d_held": [int(sym["seq"]) for sym in symbols if sym.get("held")],
        "est2d_flushes": sum(1 for sym in symbols if sym.get("flush_event")),
        "est2d_flushed": [int(sym["seq"]) for sym in symbols if sym.get("flushed")],
        "est2d_fallback": [int(sym["seq"]) for sym in symbols
                           if sym.get("est_mode") == "frequency-only"],
        "est2d_fclass": [[int(sym["seq"]), int(sym["fclass"])] for sym in left
                         if "fclass" in sym],
    }
