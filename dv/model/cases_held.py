# =============================================================================
# cases_held.py : held carrier near 0 Hz at the front-end reset values
# =============================================================================

from . import c2
from . import cases_fe
from . import cases_reset

# Tuner DC in input LSBs, I and Q
TUNER_DC = ((6, -2), (3, -6))
SMALL_DC = (1, -1)
DC_BOUND = cases_fe.DC_BOUND

# Centre carrier 15492 = 384·40 + 132 is held for its step at Ng = 32. At GI 1/128 it is
# off the Dx grid, a data cell in every symbol. At GI 1/64 it is a scattered pilot in
# symbols with l mod 4 = 3, whose step over four symbols does not return.
OFF_GRID_WINDOW = 384 * 40 + 132 - c2.KL1 // 2

# Continual pilot 96 of block 2 at the window centre, on the grid of both guards
CP96_WINDOW = cases_fe.dc_pilot_window(2)
CP96_CARRIER = CP96_WINDOW + c2.KL1 // 2

# Half a carrier either way: GI 1/64 holds continual pilot 2736 of block 7 (carrier 26592)
# above or below 0 Hz, GI 1/128 the windows of the front-end cases
HALF_GI64 = {"up": (24888, 0.5), "down": (24888, -0.5)}
HALF_GI128 = cases_fe.HALF_CARRIER


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def _at_reset(name, seed, cfg, chan, kinds="D" * 32):
    """Manual mode with every register at its reset value but the window and MAN_NCO."""
    return {"name": name, "seed": seed, "kinds": kinds, "lead_in": 2.0, "release": 2,
            "at_reset": True, "cfg": cfg, "chan": chan, "read_dc": True,
            "dc_bound": DC_BOUND}


def _notched(name, seed, cfg, notches, chan, kinds="D" * 32):
    """Manual mode with notches, the front-end registers at their reset values."""
    cfg = dict(cfg, notches=list(notches))
    return {"name": name, "seed": seed, "kinds": kinds, "lead_in": 2.0, "release": 2,
            "reset_registers": True, "cfg": cfg, "chan": chan, "read_dc": True,
            "dc_bound": DC_BOUND}


def off_grid_cases():
    return [
        _at_reset("reset_dc_offgrid_gi128", 3801,
                  cases_reset._cfg(OFF_GRID_WINDOW, gi128=True), {"dc": list(TUNER_DC[0])}),
        _at_reset("reset_dc_sp32_gi64", 3802,
                  cases_reset._cfg(OFF_GRID_WINDOW), {"dc": list(TUNER_DC[1])}),
    ]


def notch_cases():
    """Held pilot 6912 as the edge pilot below a notch, and framed by two notches, so that
    it is the only grid pilot of a 25-carrier segment at GI 1/128."""
    above = [(CP96_CARRIER + 1, CP96_CARRIER + 188)]
    framed = [(CP96_CARRIER - 200, CP96_CARRIER - 13), (CP96_CARRIER + 13, CP96_CARRIER + 200)]
    return [
        _notched("reset_dc_notch_above_gi64", 3803, cases_reset._cfg(CP96_WINDOW), above,
                 {"dc": list(TUNER_DC[0])}),
        _notched("reset_dc_notch_framed_2d_gi128", 3804,
                 cases_reset._cfg(CP96_WINDOW, gi128=True, est_2d=True), framed,
                 {"dc": list(TUNER_DC[1])}),
    ]


def half_carrier_2d_cases():
    cases = []
    layouts = (("up", "gi64", HALF_GI64["up"], False, TUNER_DC[0], 3805),
               ("down", "gi64", HALF_GI64["down"], False, TUNER_DC[1], 3806),
               ("down", "gi128", HALF_GI128["down"], True, TUNER_DC[0], 3807))
    for sign, guard, (window_start, cfo), gi128, dc, seed in layouts:
        cases.append(_at_reset(
            "reset_dc_half_%s_2d_%s" % (sign, guard), seed,
            cases_reset._cfg(window_start, gi128=gi128, est_2d=True),
            {"cfo": cfo, "dc": list(dc)}, kinds="D" * 40))
    return cases


def hold_start_case():
    """Automatic mode at the reset values, the signal 3.066 carriers high and drifting down
    by 0.0002 carrier a symbol from framed symbol 12 on.

    The carrier loop's word follows, and the hold of continual pilot 96 at window centre
    6912 starts once the word lies within about 0.06 carrier of 3. Before that the tuner
    DC lies on the pilot, which the time-domain loop learns at the reset shift only.
    """
    window_start = CP96_WINDOW + 3
    drift = [[float(symbol), -0.0002] for symbol in range(12, 47)]
    return {"name": "reset_dc_hold_start_auto", "seed": 3808, "kinds": "DD" + "P" + "D" * 44,
            "lead_in": 1500.0, "cfg": cases_reset._cfg(window_start, margin=400),
            "auto": True, "release": 2, "at_reset": True,
            "chan": {"cfo": 3.066, "cfo_steps": drift, "dc": list(SMALL_DC)},
            "dc_bound": DC_BOUND}


# Carrier 6960 is a scattered pilot in symbols with l mod 4 = 0 and a data cell in the
# others. At WINDOW_START 5256 it is the held centre. The run starts on the fifth data
# symbol of a frame of six, so reports come from symbols 0, 3, 7, 10 and on. With 26 data
# symbols FE_DC_STAT is held to the model only.
SP48_CARRIER = 6960
FRAMES6_WINDOW = SP48_CARRIER - c2.KL1 // 2
FRAMES6_KINDS = "DD" + ("P" + "D" * 6) * 4


def frames6_cases():
    cases = []
    for two_d, suffix, seed in ((False, "", 3811), (True, "_2d", 3812)):
        cases.append(_at_reset(
            "reset_dc_frames6%s_gi64" % suffix, seed,
            cases_reset._cfg(FRAMES6_WINDOW, est_2d=two_d), {"dc": list(TUNER_DC[0])},
            kinds=FRAMES6_KINDS))
        cases[-1]["dc_bound"] = None
    return cases


def preamble13_case():
    """Data symbol 8 carries the held pilot and is followed by 13 preamble symbols, so
    the estimator's input never idles before it is emitted."""
    case = cases_fe.held_2d_preamble_case()
    return dict(case, name="dc_pilot_2d_preamble13_gi64", seed=3813,
                kinds="D" * 9 + "P" * 13 + "D" * 8)


# Carrier 6960 held at bin -50: the window centre lies 50 carriers above it
FAR_OFFSET = 50.0
FAR_WINDOW = SP48_CARRIER + int(FAR_OFFSET) - c2.KL1 // 2


def far_held_ppm_case():
    """Automatic, 100 ppm and 50 carriers off, tuner DC of (8, 8) LSBs at input RMS 512."""
    return {"name": "reset_dc_far_ppm_auto", "seed": 3814, "kinds": "DD" + "P" + "D" * 44,
            "lead_in": 1500.0, "cfg": cases_reset._cfg(FAR_WINDOW, margin=400),
            "auto": True, "release": 2, "at_reset": True,
            "chan": {"cfo": FAR_OFFSET, "ppm": 100.0, "dc": [8, 8],
                     "level": 512 / 2 ** 0.5 / 2048},
            "dc_bound": DC_BOUND}


def case_list():
    return (off_grid_cases() + notch_cases() + half_carrier_2d_cases() + [hold_start_case()]
            + frames6_cases() + [preamble13_case(), far_held_ppm_case()])
