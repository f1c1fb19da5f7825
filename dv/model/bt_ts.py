# =============================================================================
# bt_ts.py : bit-true time synchronizer and framer
# =============================================================================

import numpy as np

from . import c2


# -----------------------------------------------------------------------------
# Guard correlator
# -----------------------------------------------------------------------------
CORDIC_ANGLES = (131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
                 652, 326, 163, 81, 41, 20, 10, 5)
CORDIC_GAIN = 39797
DELAY = 4096


def reduce8(x):
    return np.clip((np.asarray(x, dtype=np.int64) + 128) >> 8, -128, 127)


def cordic(x, y):
    """Vectoring CORDIC on arrays: (M, a) with a signed turns * 2^16."""
    x = np.asarray(x, dtype=np.int64).copy()
    y = np.asarray(y, dtype=np.int64).copy()
    neg = x < 0
    x[neg] = -x[neg]
    y[neg] = -y[neg]
    z = np.where(neg, 1 << 19, 0).astype(np.int64)
    for i, step in enumerate(CORDIC_ANGLES):
        up = y >= 0
        x_new = np.where(up, x + (y >> i), x - (y >> i))
        y_new = np.where(up, y - (x >> i), y + (x >> i))
        z = np.where(up, z + step, z - step)
        x, y = x_new, y_new
    mag = (x * CORDIC_GAIN) >> 16
    ang = (((z + 8) % (1 << 20)) >> 4)
    ang = np.where(ang >= (1 << 15), ang - (1 << 16), ang)
    return mag, ang


def correlate(o_i, o_q, ng):
    """Metric inputs of every sample n >= 4096: dict of arrays indexed by n."""
    r_i = reduce8(o_i)
    r_q = reduce8(o_q)
    n_all = len(r_i)
    c_re = np.zeros(n_all, dtype=np.int64)
    c_im = np.zeros(n_all, dtype=np.int64)
    energy = np.zeros(n_all, dtype=np.int64)
    a_i, a_q = r_i[DELAY:], r_q[DELAY:]
    b_i, b_q = r_i[:-DELAY], r_q[:-DELAY]
    c_re[DELAY:] = a_i * b_i + a_q * b_q
    c_im[DELAY:] = a_q * b_i - a_i * b_q
    energy[DELAY:] = a_i * a_i + a_q * a_q + b_i * b_i + b_q * b_q

    def run_sum(v):
        total = np.cumsum(v)
        out = total.copy()
        out[ng:] = total[ng:] - total[:-ng]
        return out

    p_re = run_sum(c_re)
    p_im = run_sum(c_im)
    e_sum = run_sum(energy)
    mag, ang = cordic(p_re, p_im)
    metric = mag - (e_sum >> 1)
    return {"M": mag, "E": e_sum, "a": ang, "metric": metric}


def ratio(mag, energy):
    if energy == 0:
        return 0
    if mag >= energy:
        return 65535
    return min((2 * mag << 16) // energy, 65535)


def window_results(o_i, o_q):
    """Window peaks of both guards in decision order: (end, ng, p, R, a)."""
    results = []
    for ng in (64, 32):
        ns = c2.FFT_N + ng
        corr = correlate(o_i, o_q, ng)
        # window 0 gives no result
        for k in range(1, len(o_i) // ns):
            lo = k * ns
            hi = (k + 1) * ns
            seg = corr["metric"][lo:hi]
            n = lo + int(np.argmax(seg))
            results.append((hi - 1, 0 if ng == 64 else 1, n % ns,
                            ratio(int(corr["M"][n]), int(corr["E"][n])), int(corr["a"][n]), ng))
    results.sort(key=lambda r: (r[0], r[1]))
    return results


def guard_status(o_i, o_q, guard_auto, gi128, threshold):
    """Status after every window result: guard_found, gi128, timing, frac_cfo, corr_metric."""
    last = {64: {"p": 0, "above": False, "qualify": False, "R": 0},
            32: {"p": 0, "above": False, "qualify": False, "R": 0}}
    found = None
    avg = 0
    status = {"guard_found": 0, "gi128": 0, "timing": 0, "frac_cfo": 0, "corr_metric": 0}
    history = []
    paired = False
    for end, _, p, r, a, ng in window_results(o_i, o_q):
        ns = c2.FFT_N + ng
        other = 32 if ng == 64 else 64
        mine = last[ng]
        dist = (p - mine["p"]) % ns
        if dist >= ns // 2:
            dist -= ns
        above = r >= threshold
        close = abs(dist) <= 4
        qualify = above and close and mine["above"]
        allowed = guard_auto or ng == (32 if gi128 else 64)
        outranked = guard_auto and last[other]["qualify"] and last[other]["R"] > r
        shadowed = guard_auto and ng == 32 and (not paired or 4 * last[64]["R"] >= 3 * r)
        acquire = found is None and qualify and allowed and not outranked and not shadowed
        track = found == ng and above
        t = (p + ng + 1) % ns
        if acquire:
            found = ng
            avg = 4 * t
        elif track:
            d = 4 * t - avg
            if d >= 2 * ns:
                d -= 4 * ns
            elif d < -2 * ns:
                d += 4 * ns
            avg = (avg + (d >> 2)) % (4 * ns)
        if acquire or track or found is None:
            status["corr_metric"] = r
        if acquire or track:
            status["frac_cfo"] = (-a) % (1 << 16)
        if found is not None:
            ns_found = c2.FFT_N + found
            status["guard_found"] = 1
            status["gi128"] = int(found == 32)
            status["timing"] = 0 if avg + 2 >= 4 * ns_found else (avg + 2) >> 2
        mine.update(p=p, above=above, qualify=qualify, R=r)
        paired = ng == 64
        history.append((end, ng, dict(status)))
    return history


# -----------------------------------------------------------------------------
# Correlator and guard decision run on demand
# -----------------------------------------------------------------------------
class TimeSync:
    """Window results taken in order as elementary samples become available."""

    def __init__(self, guard_auto, gi128, threshold):
        self.guard_auto = bool(guard_auto)
        self.gi128 = bool(gi128)
        self.threshold = threshold
        self.window = {64: 0, 32: 0}
        self.last = {ng: {"p": 0, "above": False, "qualify": False, "R": 0} for ng in (64, 32)}
        self.found = None
        self.paired = False
        self.avg = 0
        self.status = {"guard_found": 0, "gi128": 0, "timing": 0, "frac_cfo": 0,
                       "corr_metric": 0}
        self.history = []

    def next_end(self):
        ends = [((self.window[ng] + 1) * (c2.FFT_N + ng) - 1, 0 if ng == 64 else 1, ng)
                for ng in (64, 32)]
        return min(ends)

    def _peak(self, o_i, o_q, ng, k):
        ns = c2.FFT_N + ng
        lo = k * ns
        hi = (k + 1) * ns
        first = lo - ng + 1 - DELAY
        corr = correlate(o_i[first:hi], o_q[first:hi], ng)
        seg = corr["metric"][lo - first:]
        n = lo + int(np.argmax(seg))
        m = n - first
        return n % ns, ratio(int(corr["M"][m]), int(corr["E"][m])), int(corr["a"][m])

    def advance(self, o_i, o_q, available):
        """Take every window that ends before sample 'available'; return the new history."""
        start = len(self.history)
        while True:
            end, _, ng = self.next_end()
            if end >= available:
                break
            k = self.window[ng]
            self.window[ng] += 1

            # Window 0 gives no result, because its sums hold fewer than Ng terms
            if k == 0:
                continue
            p, r, a = self._peak(o_i, o_q, ng, k)
            acquired = self._decide(ng, p, r, a)
            self.history.append({"end": end, "ng": ng, "p": p, "R": r, "a": a,
                                 "acquired": acquired, "status": dict(self.status)})
        return self.history[start:]

    def _decide(self, ng, p, r, a):
        ns = c2.FFT_N + ng
        other = 32 if ng == 64 else 64
        mine = self.last[ng]
        dist = (p - mine["p"]) % ns
        if dist >= ns // 2:
            dist -= ns
        above = r >= self.threshold
        close = abs(dist) <= 4
        qualify = above and close and mine["above"]
        allowed = self.guard_auto or ng == (32 if self.gi128 else 64)
        outranked = self.guard_auto and self.last[other]["qualify"] and self.last[other]["R"] > r
        shadowed = self.guard_auto and ng == 32 and \
            (not self.paired or 4 * self.last[64]["R"] >= 3 * r)
        acquire = self.found is None and qualify and allowed and not outranked and not shadowed
        track = self.found == ng and above
        t = (p + ng + 1) % ns
        if acquire:
            self.found = ng
            self.avg = 4 * t
        elif track:
            d = 4 * t - self.avg
            if d >= 2 * ns:
                d -= 4 * ns
            elif d < -2 * ns:
                d += 4 * ns
            self.avg = (self.avg + (d >> 2)) % (4 * ns)
        if acquire or track or self.found is None:
            self.status["corr_metric"] = r
        if acquire or track:
            self.status["frac_cfo"] = (-a) % (1 << 16)
        if self.found is not None:
            ns_found = c2.FFT_N + self.found
            self.status["guard_found"] = 1
            self.status["gi128"] = int(self.found == 32)
            self.status["timing"] = 0 if self.avg + 2 >= 4 * ns_found else (self.avg + 2) >> 2
        mine.update(p=p, above=above, qualify=qualify, R=r)
        self.paired = ng == 64
        return acquire


# -----------------------------------------------------------------------------
# Framer with boundaries and window slips
# -----------------------------------------------------------------------------
class Framer:
    """Symbol placement from a first useful sample, moved by every slip.

    In automatic mode the window starts backoff samples before the useful
    start u and the boundary lies Ng + backoff samples before u.
    """

    def __init__(self, ng, first_useful, backoff=0):
        self.ng = ng
        self.backoff = backoff
        self.next_seq = 0
        self.next_useful = first_useful
        self.woff = 0
        self.pending = None              # signed slip, positive late

    def request_slip(self, late, count=1):
        """A newer request replaces a waiting one, and a count of 0 is taken as 1."""
        self.pending = max(1, int(count)) * (1 if late else -1)

    def next_boundary(self):
        """Boundary of the next symbol, None when it lies before sample 0."""
        n = self.next_useful - self.ng - self.backoff
        return n if n >= 0 else None

    def take(self):
        """Place the next symbol at its boundary: (seq, boundary, useful start, woff, slip)."""
        boundary = self.next_boundary()
        slip = 0
        if boundary is not None and self.pending is not None:
            slip = self.pending
            self.pending = None
        useful = self.next_useful + slip
        self.woff += slip
        seq = self.next_seq
        self.next_seq = (seq + 1) & 0xFFFF
        self.next_useful = useful + c2.FFT_N + self.ng
        return {"seq": seq, "boundary": boundary, "useful": useful, "woff": self.woff,
                "slip": slip, "backoff": self.backoff}


def window_end(place):
    """Elementary index after the last sample of a placed symbol's window."""
    return place["useful"] + c2.FFT_N - place.get("backoff", 0)


def window(o_i, o_q, place):
    """FFT input of a placed symbol, rotated so that it starts at the useful start."""
    u = place["useful"]
    b = place.get("backoff", 0)
    order = np.concatenate([np.arange(u, u + c2.FFT_N - b), np.arange(u - b, u)])
    return o_i[order], o_q[order]


def ratio_at(o_i, o_q, ng, n):
    """Correlation ratio R of guard ng at sample n, None before the sums exist."""
    if n < DELAY:
        return None
    first = max(0, n - ng + 1 - DELAY)
    corr = correlate(o_i[first:n + 1], o_q[first:n + 1], ng)
    return ratio(int(corr["M"][-1]), int(corr["E"][-1]))


def symbol_report(o_i, o_q, ng, last):
    """(R, peak offset d) of the framed guard around the last useful sample, or None.

    d is the first position of the largest metric among last - 2 to last + 2,
    less last. No report exists when the search would start before sample 4096.
    """
    if last - 2 < DELAY:
        return None
    first = last - 2 - ng + 1 - DELAY
    corr = correlate(o_i[first:last + 3], o_q[first:last + 3], ng)
    metric = corr["metric"][-5:]
    r = ratio(int(corr["M"][-3]), int(corr["E"][-3]))
    return r, int(np.argmax(metric)) - 2


def first_guard(after, timing, ng):
    """First sample at or after 'after' whose position modulo Ns is (timing - Ng) mod Ns."""
    ns = c2.FFT_N + ng
    target = (timing - ng) % ns
    return after + (target - after) % ns
