# =============================================================================
# bt_fmt.py : bit-true cell formatter
# =============================================================================

import numpy as np

from . import c2


def beats(symbols, window_start):
    """Output beats (tdata, tuser, tlast) of whole symbols in arrival order.

    Each symbol: dict with seq, preamble, cls (3600), i, q, weight (3600 each).
    """
    out = []
    k0 = window_start - c2.SPAN_MARGIN
    s = np.arange(c2.SPAN_CELLS)
    win = (s >= c2.SPAN_MARGIN) & (s < c2.SPAN_MARGIN + c2.KL1)
    for sym in symbols:
        keep = win if sym["preamble"] else (np.asarray(sym["cls"]) == c2.CLS_DATA)
        idx = np.where(keep)[0]
        for n, span in enumerate(idx):
            tdata = ((int(sym["q"][span]) & 0xFFFF) << 16) | (int(sym["i"][span]) & 0xFFFF)
            tuser = ((int(sym["weight"][span]) & 0xFF)
                     | (((k0 + int(span)) & 0xFFFFF) << 8)
                     | ((int(sym["seq"]) & 0xFFFF) << 28)
                     | ((1 if sym["preamble"] else 0) << 44))
            out.append((tdata, tuser, 1 if n == len(idx) - 1 else 0))
    return out


def write(path, beat_list):
    with open(path, "w") as fh:
        for tdata, tuser, tlast in beat_list:
            fh.write("%08x %012x %d\n" % (tdata, tuser, tlast))
