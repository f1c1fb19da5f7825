# =============================================================================
# cases_notch.py : top-level notch cases in manual mode
# =============================================================================

import numpy as np

from . import c2

CP_SET = frozenset(c2.CP_INDEX)


# -----------------------------------------------------------------------------
# Geometry helpers
# -----------------------------------------------------------------------------
def _window(block, offset):
    return c2.KL1 * block + offset


def _continual_pilot(window_start, near):
    """First continual pilot at or above carrier 'near' inside the window."""
    for k in range(near, window_start + c2.KL1):
        if k % c2.KL1 in CP_SET:
            return k
    raise ValueError("no continual pilot above %d" % near)


def _off_grid(k, dx):
    """True when carrier k is on no scattered-pilot comb and not a multiple of 6."""
    return k % dx != 0 and k % c2.PILOT_STEP != 0


def _require(condition, text):
    if not condition:
        raise ValueError("notch case geometry: " + text)


def _notch_cfg(bw6, gi128, window_start, kmin, kmax, notches, man_lmod, s0=None,
               reversed_ok=False):
    cfg = {"bw6": bw6, "gi128": gi128, "window_start": window_start, "kmin": kmin,
           "kmax": kmax, "notches": notches, "rc_enable": s0 is not None, "qam": 4096,
           "man_lmod": man_lmod}
    if s0 is not None:
        cfg["s0"] = s0
    _require(len(notches) <= c2.NUM_NOTCH, "more than eight notches")
    for start, stop in notches:
        _require(start <= stop or reversed_ok, "notch %d..%d reversed" % (start, stop))
        _require(start >= 1 and stop < (1 << 20) - 1, "notch %d..%d out of range" % (start, stop))
    return cfg


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def _multi_gi64():
    ws = _window(3, 700)
    dx = c2.dx_of(False)
    cp = _continual_pilot(ws, ws + 1150)
    grid = (ws + 2060) // (dx * c2.DY) * (dx * c2.DY) + dx * c2.DY
    notches = [
        (ws + 1003, ws + 1041),     # borders between pilots
        (cp - 4, cp + 9),           # nulls a continual pilot
        (ws + 1501, ws + 1501),     # single carrier
        (ws + 1603, ws + 1650),     # one live edge carrier between these two
        (ws + 1652, ws + 1700),
        (ws + 1801, ws + 1900),     # overlapping pair
        (ws + 1881, ws + 1990),
        (grid + 1, grid + 47),      # borders on the scattered-pilot grid
    ]
    _require(_off_grid(notches[0][0] - 1, dx) and _off_grid(notches[0][1] + 1, dx),
             "first notch borders on a pilot position")
    _require((notches[7][0] - 1) % (dx * c2.DY) == 0 and (notches[7][1] + 1) % dx == 0,
             "last notch borders off the grid")
    return _notch_cfg(False, False, ws, ws - 250, ws + c2.KL1 - 1 + 250, notches, 1)


def _window_edges_gi64():
    ws = _window(5, 1501)
    top = ws + c2.KL1 - 1
    centre = ws + c2.KL1 // 2
    notches = [
        (ws, ws + 40),              # starts on the first window carrier
        (centre - 5, centre + 27),  # covers the carrier at 0 Hz
        (top - 30, top),            # ends on the last window carrier
    ]
    return _notch_cfg(False, False, ws, ws - 200, top + 200, notches, 2)


def _edges_gi128():
    ws = _window(7, 211)
    top = ws + c2.KL1 - 1
    dx = c2.dx_of(True)
    cp = _continual_pilot(ws, ws + 300)
    notches = [
        (ws - 50, ws + 29),         # from the lower margin into the window
        (cp - 7, cp + 2),           # nulls a continual pilot
        (top - 19, top + 60),       # from the window into the upper margin
    ]
    _require(_off_grid(notches[1][0] - 1, dx), "continual-pilot notch on the grid")
    return _notch_cfg(False, True, ws, ws - 400, top + 400, notches, 3)


def _multi_gi128():
    ws = _window(2, 2950)
    dx = c2.dx_of(True)
    cp = _continual_pilot(ws, ws + 1500)
    half = (ws + 1520) // dx * dx + dx // 2
    s0_rng = np.random.default_rng(5041)
    notches = [
        (ws + 1453, ws + 1476),     # borders between pilots
        (half + 1, half + dx - 1),  # borders on the 1/64 comb, between 1/128 pilots
        (cp - 3, cp + 3),           # nulls a continual pilot
        (ws + 1709, ws + 1709),     # single carrier
        (ws + 1760, ws + 1800),     # overlapping pair
        (ws + 1790, ws + 1843),
    ]
    _require(_off_grid(notches[0][0] - 1, dx), "first notch borders on a pilot position")
    _require((notches[1][0] - 1) % 12 == 0 and (notches[1][0] - 1) % dx != 0,
             "second notch not between the 1/128 pilots")
    _require(notches[1][1] < cp - 3 and cp + 3 < notches[3][0], "continual pilot misplaced")
    return _notch_cfg(False, True, ws, ws + 100, ws + c2.KL1 - 1, notches, 0,
                      s0=c2.s0_random(s0_rng, 0.02))


def _short_segment_gi64():
    ws = _window(1, 2222)
    notches = [
        (ws + 1300, ws + 1333),     # 60 live carriers between these two
        (ws + 1394, ws + 1420),
        (ws + 1500, ws + 1511),
    ]
    return _notch_cfg(False, False, ws, ws, ws + c2.KL1 - 1, notches, 3)


def _span_margins_gi128():
    ws = _window(4, 777)
    top = ws + c2.KL1 - 1
    notches = [
        (ws - 80, ws - 30),         # lower span margin
        (top + 21, top + 71),       # upper span margin
        (ws - 400, ws - 300),       # below the span
        (ws + 1500, ws + 1530),
    ]
    return _notch_cfg(False, True, ws, ws - 500, top + 501, notches, 1)


# START above STOP counts as a disabled notch, so its neighbours stay data
# cells and no segment ends there.
def _reversed_gi64():
    ws = _window(4, 777)
    notches = [
        (ws + 1203, ws + 1100),
        (ws + 2000, ws + 2041),
        (ws + 2500, ws + 2530),
    ]
    return _notch_cfg(False, False, ws, ws - 200, ws + c2.KL1 + 199, notches, 2,
                      reversed_ok=True)


def _bw6_gi64():
    ws = _window(4, 3001)
    top = ws + c2.KL1 - 1
    cp = _continual_pilot(ws, ws + 2600)
    notches = [
        (ws - 60, ws - 1),          # in the lower margin, edge pilot on the first window carrier
        (ws + 907, ws + 955),
        (cp - 11, cp + 5),          # nulls a continual pilot
        (top - 45, top),            # ends on the last window carrier
    ]
    return _notch_cfg(True, False, ws, ws - 300, top + 300, notches, 2)


def _bw6_gi128():
    ws = _window(6, 1103)
    top = ws + c2.KL1 - 1
    cp = _continual_pilot(ws, ws + 2000)
    notches = [
        (ws + 1, ws + 20),          # edge pilot shared with KMIN
        (cp - 2, cp + 17),          # nulls a continual pilot
        (top - 30, top - 1),        # edge pilot shared with KMAX
    ]
    return _notch_cfg(True, True, ws, ws, top, notches, 1)


# The window crosses a multiple of 27,264, where (21.49) gives entries below 0 for the
# first Dx*(l mod 4) carriers of the S0 period. Those carriers are never reserved.
def _s0_wrap_gi64():
    ws = c2.S0_BITS - c2.SPAN_MARGIN - 1000
    dx = c2.dx_of(False)
    s0 = c2.s0_random(np.random.default_rng(5100), 0.02)
    s0[c2.S0_BITS - 80::3] = 1
    s0[c2.S0_BITS - 3 * dx::2] = 1
    return _notch_cfg(False, False, ws, ws, ws + c2.KL1 - 1, [], 1, s0=s0)


def case_list():
    return [
        {"name": "s0_wrap_gi64", "seed": 510, "kinds": "DDDDD", "release": 3, "lead_in": 2,
         "registers": {"rc_enable_first": 1}, "cfg": _s0_wrap_gi64()},
        {"name": "notch_multi_gi64", "seed": 501, "kinds": "DDDDD", "release": 3,
         "cfg": _multi_gi64()},
        {"name": "notch_window_edges_gi64", "seed": 502, "kinds": "DDDDD", "release": 3,
         "cfg": _window_edges_gi64()},
        {"name": "notch_edges_gi128", "seed": 503, "kinds": "DDDDD", "release": 3,
         "cfg": _edges_gi128()},
        {"name": "notch_multi_gi128", "seed": 504, "kinds": "DDDDD", "release": 3,
         "cfg": _multi_gi128()},
        {"name": "notch_short_segment_gi64", "seed": 507, "kinds": "DDDDD", "release": 3,
         "cfg": _short_segment_gi64()},
        {"name": "notch_span_margins_gi128", "seed": 508, "kinds": "DDDDD", "release": 3,
         "cfg": _span_margins_gi128()},
        {"name": "notch_reversed_gi64", "seed": 509, "kinds": "DDDDD", "release": 3,
         "cfg": _reversed_gi64()},
        {"name": "notch_6mhz_gi64", "seed": 505, "kinds": "DDPDD", "release": 3,
         "cfg": _bw6_gi64()},
        {"name": "notch_6mhz_gi128", "seed": 506, "kinds": "DDDDD", "release": 3,
         "cfg": _bw6_gi128()},
    ]
