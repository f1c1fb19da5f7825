# =============================================================================
# cases_dc.py : tuner DC on unheld carriers at the register reset values
# =============================================================================

from . import c2
from . import cases_fe
from . import cases_reset

# Complex input RMS of 512 LSBs, the level that the preset AGC gain of 1.0 takes to target
LEVEL = 512 / 2 ** 0.5 / 2048

# IQ and AGC at their presets, DC loop and every other field at reset (FE_CTRL 0x000CCC28)
PRESET_LOOPS = dict(cases_fe.PRESET_LOOPS)

DC_BOUND = cases_fe.DC_BOUND
DATA_SYMBOLS = 28

# Centre carrier and tuner DC (input LSBs, I and Q). The centre carrier is a data cell in
# every symbol: off the Dx grid and no continual pilot.
DATA_CENTRES = ((322513, (4, -4)), (14949, (8, -2)), (319463, (6, -6)), (643543, (5, -4)))

# Centre carrier 384 q + 132 or 384 q + 252, 12 modulo 24, where the step at Ng = 32 lies
# near a whole turn
MOD24_CENTRES = ((40572, (5, -4)), (558852, (5, -6)))

# Offsets in carriers: (name, centre carrier, offset, GI 1/128, two-dimensional, tuner DC).
# Neither carrier beside 0 Hz lies on the grid.
OFFSET_RUNS = (
    ("quarter_up_gi64", 100003, 0.25, False, False, (8, -8)),
    ("half_down_gi64", 200017, -0.5, False, False, (-8, 5)),
    ("quarter_down_gi128", 300005, -0.25, True, False, (7, -2)),
    ("half_up_gi128", 400013, 0.5, True, False, (5, -6)),
    ("centre_2d_gi64", 500011, 0.0, False, True, (8, -2)),
    ("quarter_up_2d_gi128", 250007, 0.25, True, True, (6, -6)),
)

# Automatic runs at every register reset value: (name, centre carrier, offset,
# two-dimensional, tuner DC). 44 data symbols follow the preamble.
AUTO_RUNS = (
    ("centre_auto", 150011, 0.0, False, (8, -8)),
    ("half_auto_2d", 350009, 2.5, True, (-6, 8)),
)
AUTO_KINDS = "DD" + "P" + "D" * 44

# Clean windows judged within 64 carriers of 0 Hz: (name, centre carrier, offset,
# two-dimensional, tuner DC or None). GI 1/64, neither carrier beside 0 Hz on the grid.
NEAR_RUNS = (
    ("near_half_clean_gi64", 210005, 0.5, False, None),
    ("near_half_gi64", 210005, 0.5, False, (8, -8)),
    ("near_quarter_clean_2d_gi64", 260003, 0.25, True, None),
    ("near_quarter_2d_gi64", 260003, 0.25, True, (8, -8)),
)
NEAR_SYMBOLS = 40


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def _window(centre):
    return centre - c2.KL1 // 2


def _check_centre(name, centre, gi128=False):
    """The centre carrier is a data cell of every symbol in the window."""
    window_start = _window(centre)
    cps = {window_start + (cp - window_start) % c2.KL1 for cp in c2.CP_INDEX}
    if centre % c2.dx_of(gi128) == 0 or centre in cps:
        raise ValueError("%s: centre carrier %d is a pilot" % (name, centre))


def _manual(name, seed, centre, chan, gi128=False, est_2d=False, bound=True):
    _check_centre(name, centre, gi128)
    chan = dict(chan, level=LEVEL)
    return {"name": name, "seed": seed, "kinds": "D" * DATA_SYMBOLS,
            "lead_in": 3.0 if gi128 else 2.0, "release": 2, "at_reset": True,
            "registers": dict(PRESET_LOOPS),
            "cfg": cases_reset._cfg(_window(centre), gi128=gi128, est_2d=est_2d),
            "chan": chan, "read_dc": True, "dc_bound": DC_BOUND if bound else None}


def data_centre_cases():
    return [_manual("reset_dc_data_%d_gi64" % centre, 3901 + index, centre,
                    {"dc": list(dc)})
            for index, (centre, dc) in enumerate(DATA_CENTRES)]


def mod24_cases():
    return [_manual("reset_dc_mod24_%d_gi128" % centre, 3911 + index, centre,
                    {"dc": list(dc)}, gi128=True)
            for index, (centre, dc) in enumerate(MOD24_CENTRES)]


def offset_cases():
    cases = []
    for index, (name, centre, offset, gi128, two_d, dc) in enumerate(OFFSET_RUNS):
        chan = {"dc": list(dc)}
        if offset:
            chan["cfo"] = offset
        cases.append(_manual("reset_dc_%s" % name, 3921 + index, centre, chan, gi128=gi128,
                             est_2d=two_d, bound=False))
    return cases


def auto_cases():
    cases = []
    for index, (name, centre, offset, two_d, dc) in enumerate(AUTO_RUNS):
        _check_centre(name, centre)
        chan = {"dc": list(dc), "level": LEVEL}
        if offset:
            chan["cfo"] = offset
        cases.append({"name": "reset_dc_%s" % name, "seed": 3931 + index,
                      "kinds": AUTO_KINDS, "lead_in": 1500.0,
                      "cfg": cases_reset._cfg(_window(centre), margin=400, est_2d=two_d),
                      "auto": True, "release": 2, "at_reset": True, "chan": chan})
    return cases


def near_cases():
    cases = []
    for index, (name, centre, offset, two_d, dc) in enumerate(NEAR_RUNS):
        chan = {"cfo": offset}
        if dc:
            chan["dc"] = list(dc)
        case = _manual("reset_dc_%s" % name, 3941 + index, centre, chan, est_2d=two_d,
                       bound=False)
        cases.append(dict(case, kinds="D" * NEAR_SYMBOLS))
    return cases


def toggle_case():
    """The hold toggle of dc_hold_toggle_auto with a tuner DC, so that the loop runs in every
    window without the hold."""
    case = cases_fe.hold_toggle_auto_case()
    chan = dict(case["chan"], dc=[8, -8], level=LEVEL)
    return dict(case, name="reset_dc_toggle_auto", seed=3951, chan=chan)


def case_list():
    return (data_centre_cases() + mod24_cases() + offset_cases() + auto_cases() + near_cases()
            + [toggle_case()])

