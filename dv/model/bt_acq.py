# =============================================================================
# bt_acq.py : bit-true probe pass, preamble vote and descriptor
# =============================================================================

import numpy as np

from . import c2

LIDX_MOD = 512


def preamble_vote(mant_r, mant_i, cp_spans, threshold):
    """Vote of one held result: mantissas in bin order, CP span list, Q8.8 threshold."""
    n = len(cp_spans)
    if n == 0:
        return False, 0, 0
    bins = (np.asarray(cp_spans) + 2296) % c2.FFT_N
    power = mant_r.astype(object) ** 2 + mant_i.astype(object) ** 2
    passed = 0
    for b in bins:
        own = power[b]
        side = power[(b - 1) % c2.FFT_N] + power[(b + 1) % c2.FFT_N]
        if 512 * own > threshold * side:
            passed += 1
    return 2 * passed < n, n, passed


COMB_MIN_VOTES = 8


def comb_check(mant_r, mant_i, cfg, gi128):
    """Scattered-pilot comb of a held result: (comb or None, votes per comb)."""
    dx = c2.dx_of(gi128)
    ws = cfg["window_start"]
    first = -(-ws // dx) * dx
    grid = np.arange(first, ws + c2.KL1, dx)
    probed = (grid >= cfg["kmin"]) & (grid <= cfg["kmax"])
    bins = (grid - ws + c2.SPAN_MARGIN + 2296) % c2.FFT_N
    power = [int(mant_r[b]) ** 2 + int(mant_i[b]) ** 2 for b in bins.tolist()]
    votes = [0] * c2.DY
    for start in range(0, len(grid), c2.DY):
        best = None
        for n in range(start, min(start + c2.DY, len(grid))):
            if probed[n] and (best is None or power[n] > power[best]):
                best = n
        if best is not None:
            votes[(int(grid[best]) % (c2.DY * dx)) // dx] += 1
    top = max(votes)
    comb = votes.index(top)
    second = max(votes[j] for j in range(c2.DY) if j != comb)
    if top >= COMB_MIN_VOTES and top > 2 * second:
        return comb, votes
    return None, votes


class Descriptors:
    """l and flush of released symbols, in release order."""

    def __init__(self, manual, man_lmod):
        self.manual = manual
        self.next_l = man_lmod if manual else 0
        self.last_seq = None
        self.mismatch = None            # d of a remembered single mismatch

    def release(self, seq, preamble, rc_enable, gi128, exponent, cpe=0, woff=0, comb=None):
        follows = self.last_seq is not None and seq == ((self.last_seq + 1) & 0xFFFF)
        flush = not follows
        self.last_seq = seq
        if preamble:
            lidx = 0
            self.next_l = 0
            self.mismatch = None
        else:
            lidx = self.next_l
            step = None if comb is None else (comb - lidx) % c2.DY
            if step:
                if self.mismatch == step and follows:
                    # manual mode keeps the counted l
                    if not self.manual:
                        lidx = (lidx + step) % LIDX_MOD
                        flush = True
                    self.mismatch = None
                else:
                    self.mismatch = step
            else:
                self.mismatch = None
            self.next_l = (lidx + 1) % LIDX_MOD
        return {"seq": seq, "lidx": lidx, "preamble": bool(preamble), "rc_enable": bool(rc_enable),
                "gi128": bool(gi128), "cpe": cpe, "woff": woff, "exponent": exponent,
                "flush": flush}
