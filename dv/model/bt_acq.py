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
    """l and flush of released symbols, in release order.

    In automatic mode a preamble, a gap in seq, the reset and a dropped symbol
    set the remeasure flag, and the next decided comb then sets l mod 4 at
    once. A data symbol held back between the judging and the release point is
    dropped with remeasure False, so it leaves the flag as it is.
    """

    def __init__(self, manual, man_lmod):
        self.manual = manual
        self.next_l = man_lmod if manual else 0
        self.last_seq = None
        self.last_dropped = False
        self.mismatch = None            # d of a remembered single mismatch
        self.remeasure = not manual
        self.timeline_woff = 0

    def release(self, seq, preamble, rc_enable, gi128, exponent, cpe=0, woff=0, comb=None,
                drop=False, remeasure=None):
        follows = self.last_seq is not None and seq == ((self.last_seq + 1) & 0xFFFF)
        gap = 1 if self.last_seq is None else (seq - self.last_seq) & 0xFFFF
        flush = not follows
        if not self.manual:
            flush = flush or self.last_dropped
            if not follows:
                self.remeasure = True
        self.last_seq = seq
        if preamble:
            lidx = 0
            self.next_l = 0
            self.mismatch = None

            # The count restarts after a preamble, which is wrong when the vote was
            if not self.manual:
                self.remeasure = True
        else:
            lidx = self.next_l
            if not self.manual and gap > 1:
                lidx = (lidx + gap - 1) % LIDX_MOD
            step = None if comb is None else (comb - lidx) % c2.DY
            if not self.manual and self.remeasure and step is not None:
                lidx = (lidx + step) % LIDX_MOD
                flush = flush or step != 0
                self.remeasure = False
                self.mismatch = None
            elif step:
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
        if remeasure is None:
            remeasure = drop
        if remeasure and not self.manual:
            self.remeasure = True
        self.last_dropped = bool(drop) and not self.manual
        if flush:
            self.timeline_woff = woff
        return {"seq": seq, "lidx": lidx, "preamble": bool(preamble), "rc_enable": bool(rc_enable),
                "gi128": bool(gi128), "cpe": cpe, "woff": woff - self.timeline_woff,
                "exponent": exponent,
                "flush": flush, "drop": bool(drop)}


# -----------------------------------------------------------------------------
# Integer offset search
# -----------------------------------------------------------------------------
INT_RANGE = 50
INT_READ = 52
INT_MIN_VOTES = 8


def int_votes(mant_r, mant_i, cp_spans, threshold):
    """Vote count V_m of m = -50 to +50 over the pass's list entries."""
    votes = np.zeros(2 * INT_RANGE + 1, dtype=np.int64)
    for c in (int(s) for s in cp_spans):
        d = np.arange(-INT_READ, INT_READ + 1)
        bins = (c + d + 2296) % c2.FFT_N
        power = [int(mant_r[b]) ** 2 + int(mant_i[b]) ** 2 for b in bins.tolist()]
        for m in range(-INT_RANGE, INT_RANGE + 1):
            own = power[m + INT_READ]
            side = power[m - 2 + INT_READ] + power[m + 2 + INT_READ]
            if 512 * own > threshold * side:
                votes[m + INT_RANGE] += 1
    return votes


def int_decide(votes):
    """Decided hypothesis or None."""
    top = int(votes.max()) if len(votes) else 0
    m_star = int(np.argmax(votes)) - INT_RANGE
    far = [int(v) for m, v in zip(range(-INT_RANGE, INT_RANGE + 1), votes.tolist())
           if abs(m - m_star) >= 2]
    second = max(far) if far else 0
    if top < INT_MIN_VOTES or top <= 2 * second:
        return None

    # the lower of two neighbours that share a pilot at half a carrier
    if m_star > -INT_RANGE and 2 * int(votes[m_star - 1 + INT_RANGE]) >= top:
        return m_star - 1
    return m_star


class IntSearch:
    """Search per probed symbol until two consecutive symbols agree."""

    def __init__(self):
        self.valid = False
        self.int_cfo = 0
        self.last = None                # (seq, m*) of the last searched symbol

    def symbol(self, seq, mant_r, mant_i, cp_spans, threshold):
        """Search one pass; returns (m* or None, confirmed now)."""
        if self.valid:
            return None, False
        m_star = None
        if len(cp_spans):
            m_star = int_decide(int_votes(mant_r, mant_i, cp_spans, threshold))
        confirmed = (m_star is not None and self.last is not None and
                     self.last[1] == m_star and seq == ((self.last[0] + 1) & 0xFFFF))
        if confirmed:
            self.valid = True
            self.int_cfo = -m_star
        self.last = (seq, m_star)
        return m_star, confirmed
