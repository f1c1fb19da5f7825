# =============================================================================
# bt_pilot.py : bit-true pilot reference generator
# =============================================================================

import numpy as np

from . import c2


def class_stream(cfg, lmod, gi128, rc_enable):
    """(class, sign) of the 3600 span entries of one symbol request."""
    req = dict(cfg, gi128=gi128, rc_enable=rc_enable)
    if rc_enable and "s0" not in req:
        raise ValueError("reserved cells enabled without an S0 table")
    cls = c2.span_classes(lmod, req)
    k = c2.span_carriers(cfg["window_start"])
    sign = np.zeros(c2.SPAN_CELLS, dtype=np.int64)

    # margin pilots keep their sign under CLS_MARGIN
    pil = c2.is_pilot(c2.signal_classes(k, lmod, req))
    sign[pil] = c2.pilot_ref(k[pil])
    return cls, sign


def reference_table(window_start):
    """601 bits, entry j is r of carrier 6*(floor(k0/6) + j), k0 = window_start - 96."""
    k0 = window_start - c2.SPAN_MARGIN
    base = k0 // c2.PILOT_STEP
    return c2.pilot_ref(c2.PILOT_STEP * (base + np.arange(601)))


def cp_list(cfg):
    """Continual pilots inside the window that are not NULL: (span, sign) ascending."""
    cls = c2.span_classes(0, dict(cfg, rc_enable=False))
    k = c2.span_carriers(cfg["window_start"])
    s = np.arange(c2.SPAN_CELLS)
    win = (s >= c2.SPAN_MARGIN) & (s < c2.SPAN_MARGIN + c2.KL1)
    cp = win & np.isin(k % c2.KL1, c2.CP_INDEX) & (cls != c2.CLS_NULL)
    return s[cp], c2.pilot_ref(k[cp]).astype(np.int64)
