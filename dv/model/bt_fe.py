# =============================================================================
# bt_fe.py : bit-true front end
# =============================================================================

import hashlib
import importlib.util
import json
import math
import os

import numpy as np

from . import c2
from . import regs

SINE_ENTRIES = 256
SINE_LIMIT = (1 << 16) - 1
FINE_K = 51472                       # pi * 2^14, rounded
STEP_FRAC = 28
STEP_MIN = 1 << 28
STEP_MAX = (1 << 32) - 1
AGC_GEAR_SHIFT = 4                   # AGC gears
AGC_GEAR_STEP = 2
AGC_GEAR_OUTPUTS = 1024
AGC_GEARS = 4
AGC_BLOCK = 1024                     # manual mode: first block at agc_shift, then gears
AGC_GEARS_END = AGC_BLOCK + AGC_GEARS * AGC_GEAR_OUTPUTS
NOMINAL_STEP = {False: 1 << 29, True: 715827883}
DC_MEAN_SHIFT = 10                   # mean M gains 2^-14 per sample
DC_REPORT_POWER_MIN = 1 << 22
DC_RATIO_MAX = (1 << 19) - 1
DC_REPORT_LAG = {False: 4, True: 8}  # report of symbol s applied at the boundary of s + lag
DC_REPORT_SHIFT = 8
DC_SHARE_FRAC = 14
ACC_MIN = -(1 << 39)
ACC_MAX = (1 << 39) - 1
DC_COUNT_MAX = 1 << 23               # DC gears: count of loop samples
DC_LATCH_FIRST = 1 << 13             # L and q take nothing at a boundary before this sample
DC_AGE_EXTRA = 9                     # q is at most dc_shift + 9
DC_ZONE_MAX = 63

# Zone half-width W by bw6 and the age q, min(63, ceil(63 sqrt(S / 2^q)))
DC_ZONE_WIDTH = {
    False: (63,) * 14 + (45, 32, 23, 16, 12, 8, 6, 4, 3, 2),
    True: (63,) * 14 + (52, 37, 26, 19, 13, 10, 7, 5, 4, 3),
}


# -----------------------------------------------------------------------------
# Constant tables
# -----------------------------------------------------------------------------
def sine_table():
    return np.array([min(SINE_LIMIT, int(math.floor(
        math.sin((a + 0.5) * math.pi / (2 * SINE_ENTRIES)) * (1 << 16) + 0.5)))
        for a in range(SINE_ENTRIES)], dtype=np.int64)


_FARROW = []


def farrow_table():
    """B[m][k-1], taken from the generator that the datapath section names."""
    if not _FARROW:
        path = os.path.join(regs.ROOT, "scripts", "gen_farrow.py")
        spec = importlib.util.spec_from_file_location("gen_farrow", path)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        _FARROW.append(np.asarray(module.quantize(module.design()), dtype=np.int64))
    return _FARROW[0].copy()


_DC_GAIN = []


def dc_gain_tables():
    """(offset table, turn table) by ROM index, taken from the generator that the datapath
    section names. The generator takes about a minute, so its entries are kept in the build
    folder under the generator's digest."""
    if _DC_GAIN:
        return _DC_GAIN[0]
    path = os.path.join(regs.ROOT, "scripts", "gen_fe_dc_gain.py")
    digest = hashlib.sha1(open(path, "rb").read()).hexdigest()
    cache = os.path.join(regs.ROOT, "build", "model", "fe_dc_gain_%s.json" % digest[:12])
    if os.path.exists(cache):
        with open(cache) as fh:
            saved = json.load(fh)
        tables = tuple({int(code): tuple(value) for code, value in part.items()}
                       for part in saved)
    else:
        spec = importlib.util.spec_from_file_location("gen_fe_dc_gain", path)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        tables = (dict(module.offset_entries()), dict(module.turn_entries()))
        os.makedirs(os.path.dirname(cache), exist_ok=True)
        partial = "%s.%d" % (cache, os.getpid())
        with open(partial, "w") as fh:
            json.dump([{str(code): list(value) for code, value in part.items()}
                       for part in tables], fh)
        os.replace(partial, cache)
    _DC_GAIN.append(tables)
    return tables


_SINE = sine_table()


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def _round(x, s):
    return (x + (1 << (s - 1))) >> s


def _sat(x, width):
    lo = -(1 << (width - 1))
    hi = (1 << (width - 1)) - 1
    return np.minimum(np.maximum(x, lo), hi)


def _sat_int(x, width):
    lo = -(1 << (width - 1))
    hi = (1 << (width - 1)) - 1
    return lo if x < lo else hi if x > hi else x


# -----------------------------------------------------------------------------
# Stages
# -----------------------------------------------------------------------------
GUARD_GRID = {False: 12, True: 24, None: 12}     # Dx of the guard in use, None for both


def _returns(step):
    """r(P): the step per symbol or per four symbols lies within 1/16 turn of a whole turn."""
    return step < 16384 or step > 245760 or step % 65536 < 4096 or step % 65536 > 61440


def _decisions(word, bw6, window_start, gi128):
    """(h, g, k_h, delta, P_64, P_32) of samples advanced with NCO word 'word' under the guard
    in use (gi128, None while both guards are judged)."""
    word = _signed_word(word)
    offset = (word * 87381) >> 16 if bw6 else word
    centre = window_start + c2.KL1 // 2
    e = (offset - 2048 * centre) % (1 << 18)
    above = (centre - (offset >> 11)) % (1 << 20)
    below = (centre - ((offset + 2047) >> 11)) % (1 << 20)
    steps = ((130 * e) % (1 << 18), (129 * e) % (1 << 18))
    grid = GUARD_GRID[gi128]
    fraction = offset % 2048
    if above % grid == 0:
        carrier, distance = above, fraction
    else:
        carrier, distance = below, -((-offset) % 2048)
    given = above % grid == 0 or below % grid == 0
    if gi128 is None:
        stop = given and (_returns(steps[0]) or (carrier % 24 == 0 and _returns(steps[1])))
    else:
        stop = given and _returns(steps[1] if gi128 else steps[0])
    return given, stop, carrier, distance, steps[0], steps[1]


def initial_guard(cfg):
    """Guard in use before the first framed boundary of a run: CTRL.GI128 while the guard
    is configured, None (both judged) while it is detected."""
    if cfg.get("manual", 1) or not cfg.get("guard_auto", 0):
        return bool(cfg.get("gi128", 0))
    return None


def hold_terms(word, bw6, window_start, gi128=None):
    """(k_h or None, delta, P_64, P_32) of samples advanced with NCO word 'word': the carrier
    given to the estimator (None when h is clear), its distance above 0 Hz in carriers * 2^11
    and the phase steps per symbol. gi128 is the guard in use, None while both are judged."""
    given, _, carrier, distance, p_64, p_32 = _decisions(word, bw6, window_start, gi128)
    return (carrier if given else None), distance, p_64, p_32


def held_carrier(word, bw6, window_start, gi128=None):
    """k_h when the carrier near 0 Hz of samples advanced with NCO word 'word' is given to
    the estimator, else None."""
    return hold_terms(word, bw6, window_start, gi128)[0]


def zone_width(age, word, bw6, given, entered=False):
    """z of samples advanced with NCO word 'word' for the age q of L. given is h, and entered
    tells whether a DC entry of the run has been added to A."""
    if given and entered:
        return 0
    word = _signed_word(word)
    offset = (word * 87381) >> 16 if bw6 else word
    fraction = offset % 2048
    near = min(fraction, 2048 - fraction)
    bound = min(1024, (13 * near + 7) >> 3)
    if given:
        return (DC_ZONE_WIDTH[bool(bw6)][0] * bound + 1023) >> 10
    return max(1, (DC_ZONE_WIDTH[bool(bw6)][age] * bound + 1023) >> 10)


def zone_terms(age, word, bw6, window_start, gi128=None, entered=False):
    """(z, k_h, delta) of samples advanced with NCO word 'word' for the age q of L, None
    when z is 0."""
    given, _, carrier, distance, _, _ = _decisions(word, bw6, window_start, gi128)
    width = zone_width(age, word, bw6, given, entered)
    return (width, carrier, distance) if width else None


def dc_hold(word, bw6, window_start, gi128=None):
    """g of the samples advanced with NCO word 'word': the DC loop stops, because a grid
    pilot near 0 Hz returns its phase."""
    return _decisions(word, bw6, window_start, gi128)[1]


def _rnd14(x):
    return (x + (1 << (DC_SHARE_FRAC - 1))) >> DC_SHARE_FRAC


def dc_share(continual, distance, turn, bw6=False, two_d=False):
    """(w_I, w_Q), the pilot's share of M times the DC gain into the held carrier."""
    offsets, turns = dc_gain_tables()
    w_i, w_q = offsets[(int(bool(bw6)) << 7) | ((abs(distance) + 16) >> 5)]
    if distance < 0:
        w_q = -w_q
    step = turn if continual else (4 * turn) % (1 << 18)
    g_i, g_q = turns[((((int(bool(bw6)) << 2) | (int(bool(two_d)) << 1) | int(bool(continual)))
                       << 7) | (((step + 1024) >> 11) % 128))]
    return _rnd14(w_i * g_i - w_q * g_q), _rnd14(w_i * g_q + w_q * g_i)


def _div(n, m):
    size = min(DC_RATIO_MAX, (abs(n) << 16) // m)
    return size if n >= 0 else -size


def _rnd16(x):
    return (x + (1 << 15)) >> 16


class DcAmplitude:
    """Least-squares estimate of the held pilot's amplitude over the reports.

    amp is the estimate (2^-8 front-end LSB per part) and weight its weight N (Q.16), both 0
    after the datapath reset and a restart, and seq the report sigma_e whose symbol amp
    refers to.
    """

    def __init__(self, bw6=False, two_d=False):
        self.bw6 = bw6
        self.two_d = two_d
        self.amp = (0, 0)
        self.weight = 0
        self.seq = 0

    def turn_to(self, seq, turn):
        """Turn the estimate by the pilot's step into the symbol of report seq."""
        theta = (turn * ((seq - self.seq) & 0xFFFF)) % (1 << 18)
        quarter, index = theta >> 16, (theta >> 8) & 255
        table = sine_table()
        cos, sin = int(table[255 - index]), int(table[index])
        c, s = ((cos, sin), (-sin, cos), (-cos, -sin), (sin, -cos))[quarter]
        a_i, a_q = self.amp
        self.amp = (_sat_int(_rnd16(c * a_i - s * a_q), 24),
                    _sat_int(_rnd16(s * a_i + c * a_q), 24))
        self.seq = seq & 0xFFFF

    def entry(self, t_i, t_q, v_i, v_q, continual, distance, turn):
        """(K0, K1, H, b, N_n) of one report, None when the report is dropped."""
        power = v_i * v_i + v_q * v_q
        if power < DC_REPORT_POWER_MIN:
            return None
        r_i = t_i - v_i
        r_q = t_q - v_q
        s_i = _div(r_i * v_i + r_q * v_q, power)
        s_q = _div(r_q * v_i - r_i * v_q, power)
        w_i, w_q = dc_share(continual, distance, turn, self.bw6, self.two_d)
        c_i = s_i + 4 * w_i
        c_q = s_q + 4 * w_q
        kept = self.weight - (self.weight >> 2)
        weight = kept + ((c_i * c_i + c_q * c_q) >> 16)
        if weight == 0:
            return None
        a = (kept << 16) // weight
        b_i = _div(c_i, weight)
        b_q = -_div(c_q, weight)
        k1 = (_sat_int(_rnd16(s_i * b_i - s_q * b_q), 20),
              _sat_int(_rnd16(s_i * b_q + s_q * b_i), 20))
        h = (_rnd16(a * self.amp[0]), _rnd16(a * self.amp[1]))
        k0 = (_sat_int(_rnd16(h[0] * s_i - h[1] * s_q), 24),
              _sat_int(_rnd16(h[0] * s_q + h[1] * s_i), 24))
        return k0, k1, h, (b_i, b_q), weight

    def taken(self, entry, d, seq):
        """The step of the entry of report seq was added with the difference d = (d_I, d_Q)."""
        _, _, h, b, weight = entry
        d_i, d_q = d
        self.amp = (_sat_int(h[0] + ((d_i * b[0] - d_q * b[1]) >> 8), 24),
                    _sat_int(h[1] + ((d_i * b[1] + d_q * b[0]) >> 8), 24))
        self.weight = weight
        self.seq = seq & 0xFFFF


def _signed_word(word):
    word = int(word) % (1 << 24)
    return word - (1 << 24) if word >= 1 << 23 else word


class DcLoop:
    """One part (I or Q) of the DC loop, run over consecutive samples.

    count is c, the number of samples that have taken the loop term at their gear, from 1
    after the datapath reset or a restart to DC_COUNT_MAX. The gear of a sample is
    min(dc_shift + 8, floor(log2 c)) once the gears have started and h is clear, and
    dc_shift + 8 otherwise. age is q, kept when L takes A >> 24.
    """

    def __init__(self, cfg, value):
        self.override = cfg.get("dc_override", 0)
        self.freeze = cfg.get("dc_freeze", 0)
        self.shift = cfg.get("dc_shift", 0)
        self.value = value
        self.acc = value << 24
        self.mean = value << 24
        self.latched = value
        self.count = DC_COUNT_MAX if self.override else 1
        self.age = 0

    def run(self, u, held=False, delta=None, geared=False, given=False):
        """Outputs a of the 16-bit front-end words u. held is g and given is h of every
        sample of u, and geared tells whether the gears have started at u[0].

        delta, when given, is the report update of the first sample of u, which then takes
        no term of the loop.
        """
        out = np.empty(len(u), dtype=np.int64)
        limit = self.shift + 8
        counting = geared and not given
        acc = self.acc
        mean = self.mean
        count = self.count
        d = self.value if self.override else self.latched
        for j, x in enumerate(u.tolist()):
            out[j] = _sat_int(x - d, 16)
            if self.override:
                acc = self.value << 24
                mean = self.value << 24
                count = DC_COUNT_MAX
                continue
            mean += _sat_int(x - (mean >> 24), 16) << DC_MEAN_SHIFT
            if self.freeze:
                continue
            if j == 0 and delta is not None:
                acc = min(ACC_MAX, max(ACC_MIN, acc + (delta << 16)))
            elif not held:
                gear = min(limit, count.bit_length() - 1) if counting else limit
                acc = acc + (_sat_int(x - (acc >> 24), 16) << (24 - gear))
                if counting:
                    count = min(DC_COUNT_MAX, count + 1)
        self.acc = acc
        self.mean = mean
        self.count = count
        return out

    def latch(self):
        """L takes A >> 24 before the next sample, at sample J of a framed boundary, unless
        dc_freeze is set, and q the age of that value. Returns whether it took it."""
        if self.freeze:
            return False
        self.latched = self.value if self.override else self.acc >> 24
        self.age = min(self.count.bit_length() - 1, self.shift + DC_AGE_EXTRA)
        return True

    def estimate(self):
        """D in use, which FE_DC_STAT shows."""
        return self.value if self.override else self.latched

    def difference(self):
        """d = (M >> 24) - D of the next sample."""
        return (self.mean >> 24) - self.estimate()


def report_update(loops, entry, shift=DC_REPORT_SHIFT):
    """((Delta_I, Delta_Q), d) of an entry applied before the next sample of the two parts."""
    d_i, d_q = loops[0].difference(), loops[1].difference()
    k0, k1 = entry[0], entry[1]
    return ((k0[0] + ((d_i * k1[0] - d_q * k1[1]) >> shift),
             k0[1] + ((d_i * k1[1] + d_q * k1[0]) >> shift)), (d_i, d_q))


def dc_removal(u, cfg, value, held=False, given=False):
    """One part (I or Q) of the DC loop over a whole stream with one hold state and no framed
    boundary, so the gears never start."""
    return DcLoop(cfg, value).run(u, held, given=given)


class IqLoop:
    """IQ imbalance correction, run over consecutive samples."""

    def __init__(self, cfg):
        self.override = cfg.get("iq_override", 0)
        self.freeze = cfg.get("iq_freeze", 0)
        self.shift = cfg.get("iq_shift", 0)
        self.g_value = cfg.get("iq_gain_value", 0)
        self.p_value = cfg.get("iq_phase_value", 0)
        self.g_acc = self.g_value << 23
        self.p_acc = self.p_value << 23

    def run(self, a_i, a_q):
        out = np.empty(len(a_q), dtype=np.int64)
        g_acc, p_acc, shift = self.g_acc, self.p_acc, self.shift
        for j, (xi, xq) in enumerate(zip(a_i.tolist(), a_q.tolist())):
            g = self.g_value if self.override else g_acc >> 23
            p = self.p_value if self.override else p_acc >> 23
            cq = _sat_int(_round(xq * ((1 << 15) + g) - xi * p, 15), 16)
            out[j] = cq
            if self.override:
                g_acc = self.g_value << 23
                p_acc = self.p_value << 23
            elif not self.freeze:
                g_acc = _sat_int(g_acc + ((xi * xi - cq * cq) >> shift), 39)
                p_acc = _sat_int(p_acc + ((xi * cq) >> shift), 39)
        self.g_acc, self.p_acc = g_acc, p_acc
        return a_i.copy(), out


def iq_correction(a_i, a_q, cfg):
    return IqLoop(cfg).run(a_i, a_q)


def nco_cos_sin(theta):
    """(cos, sin) in units of 2^-16 of 24-bit phases."""
    psi = np.asarray(theta, dtype=np.int64) >> 6
    quadrant = psi >> 16
    addr = (psi >> 8) & 0xFF
    fine = (psi & 0xFF) - 128
    s_tab = _SINE[addr]
    c_tab = _SINE[255 - addr]
    delta = fine * FINE_K
    s = s_tab + _round(delta * c_tab, 31)
    c = c_tab - _round(delta * s_tab, 31)
    cos = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c, -s, -c], s)
    sin = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [s, c, -s], -c)
    return cos, sin


def rotate(c_i, c_q, theta):
    cos, sin = nco_cos_sin(theta)
    m_i = _sat(_round(c_i * cos + c_q * sin, 16), 16)
    m_q = _sat(_round(c_q * cos - c_i * sin, 16), 16)
    return m_i, m_q


def mixer(c_i, c_q, word):
    """Rotate sample j by exp(-j*theta_j), theta_j = j*W mod 2^24, constant word."""
    j = np.arange(len(c_i), dtype=np.int64)
    theta = (j * (int(word) % (1 << 24))) % (1 << 24)
    return rotate(c_i, c_q, theta)


def interpolate(m_i, m_q, pos, table):
    """Farrow outputs (4 fraction bits) at the given positions; x[j] = 0 for j < 0."""
    pos = np.asarray(pos, dtype=np.int64)
    base = pos >> STEP_FRAC
    t = ((pos & ((1 << STEP_FRAC) - 1)) >> (STEP_FRAC - 16)) - (1 << 15)
    pad = 4
    xi = np.concatenate([np.zeros(pad, dtype=np.int64), m_i])
    xq = np.concatenate([np.zeros(pad, dtype=np.int64), m_q])
    w2 = _round(t * t, 16)
    w3 = _round(w2 * t, 16)
    weights = [np.full(len(t), 1 << 16, dtype=np.int64), t, w2, w3]
    out = []
    for x in (xi, xq):
        acc = np.zeros(len(t), dtype=np.int64)
        for m in range(4):
            branch = np.zeros(len(t), dtype=np.int64)
            for k in range(1, 5):
                near = x[base + k + pad]
                far = x[base + 1 - k + pad]
                z = near + far if m % 2 == 0 else near - far
                branch = branch + table[m][k - 1] * z
            v = _round(branch, 12)
            acc = acc + v * weights[m]
        out.append(_round(acc, 16))
    return out[0], out[1]


def limit_step(step):
    return min(max(int(step), STEP_MIN), STEP_MAX)


def farrow(m_i, m_q, step, table=None):
    """Outputs y (4 fraction bits) at positions n*step, constant step."""
    if table is None:
        table = farrow_table()
    step = limit_step(step)
    count = len(m_i)
    positions = []
    p = 0
    while (p >> STEP_FRAC) + 4 <= count - 1:
        positions.append(p)
        p += step
    pos = np.array(positions, dtype=np.int64)
    y_i, y_q = interpolate(m_i, m_q, pos, table)
    return y_i, y_q, pos


class Agc:
    """AGC loop with its accumulator kept between calls."""

    def __init__(self, cfg):
        self.override = cfg.get("agc_override", 0)
        self.freeze = cfg.get("agc_freeze", 0)
        self.shift = cfg.get("agc_shift", 0)
        self.value = cfg.get("agc_gain_value", 1 << 12)
        self.target = cfg.get("agc_target", 0)
        self.manual = cfg.get("manual", 1)
        self.h = 2 * (self.target.bit_length() - 1) if self.target > 0 else 0
        self.acc = self.value << 16
        self.clips = 0
        self.count = 0

        # gear start n_g: output 0 in automatic mode, decided at output 1023 in manual mode
        self.gear_start = None if self.manual else 0
        self.geared = False
        self.block_power = 0

    def settled(self, power):
        target = self.target * self.target
        mean = power >> 10
        return target - (target >> 2) <= mean <= target + (target >> 2)

    def run(self, y_i, y_q):
        value = self.value
        target = self.target
        acc = self.acc
        o_i = np.empty(len(y_i), dtype=np.int64)
        o_q = np.empty(len(y_q), dtype=np.int64)
        count = self.count
        for n, (yi, yq) in enumerate(zip(y_i.tolist(), y_q.tolist())):
            g = value if self.override else acc >> 16
            ri = _round(yi * g, 16)
            rq = _round(yq * g, 16)
            oi = _sat_int(ri, 16)
            oq = _sat_int(rq, 16)
            self.clips += (oi != ri) or (oq != rq)
            o_i[n] = oi
            o_q[n] = oq
            if self.override:
                acc = value << 16
            elif not self.freeze:
                e = _sat_int(((target * target - oi * oi - oq * oq) << 12) >> self.h, 16)
                shift = self.shift
                if self.gear_start is not None and count >= self.gear_start:
                    gear = (count - self.gear_start) // AGC_GEAR_OUTPUTS
                    if gear < AGC_GEARS:
                        shift = min(shift, AGC_GEAR_SHIFT + AGC_GEAR_STEP * gear)
                acc = min((1 << 32) - 1, max(1 << 16, acc + ((g * e) >> shift)))

            # manual mode: gears only after an unsettled first block
            if self.manual and count < AGC_BLOCK:
                self.block_power += oi * oi + oq * oq
                if count == AGC_BLOCK - 1 and not (self.freeze or self.override or
                                                   self.settled(self.block_power)):
                    self.gear_start = AGC_BLOCK
                    self.geared = True
            count += 1
        self.acc = acc
        self.count = count
        return o_i, o_q


def agc(y_i, y_q, cfg):
    loop = Agc(cfg)
    o_i, o_q = loop.run(y_i, y_q)
    return o_i, o_q, loop.clips


# -----------------------------------------------------------------------------
# Whole front end, manual mode (loops open, constant word and step)
# -----------------------------------------------------------------------------
def front_end(in_i, in_q, cfg):
    """Elementary samples (16-bit I, Q) of an input stream with no dropped strobe.

    cfg holds the front-end fields of cfg_t (dc_*, iq_*, agc_*), man_nco and
    man_step.
    """
    u_i = 8 * np.asarray(in_i, dtype=np.int64)
    u_q = 8 * np.asarray(in_q, dtype=np.int64)
    given, held = _decisions(cfg.get("man_nco", 0), cfg.get("bw6", 0),
                             cfg.get("window_start", 0), bool(cfg.get("gi128", 0)))[:2]
    a_i = dc_removal(u_i, cfg, cfg.get("dc_i_value", 0), held, given)
    a_q = dc_removal(u_q, cfg, cfg.get("dc_q_value", 0), held, given)
    c_i, c_q = iq_correction(a_i, a_q, cfg)
    m_i, m_q = mixer(c_i, c_q, cfg.get("man_nco", 0))
    y_i, y_q, _ = farrow(m_i, m_q, cfg["man_step"])
    o_i, o_q, clips = agc(y_i, y_q, cfg)
    return o_i, o_q, clips


# -----------------------------------------------------------------------------
# Front end run on demand, word and step changing at given samples
# -----------------------------------------------------------------------------
class Stream:
    """Elementary samples produced in order as the chain asks for them.

    The NCO word set for input sample j advances the phase from j to j + 1,
    and the Farrow step set for output n gives p_(n+1) = p_n + S, or p_n plus
    the limited sum of S and a position step once. A change may only name a
    sample that has not been used yet.
    """

    def __init__(self, in_i, in_q, cfg, word, step):
        self.u_i = 8 * np.asarray(in_i, dtype=np.int64)
        self.u_q = 8 * np.asarray(in_q, dtype=np.int64)
        self.count = len(self.u_i)

        # DC and IQ stages follow the word in use, because it decides the DC hold
        self.bw6 = cfg.get("bw6", 0)
        self.window_start = cfg.get("window_start", 0)
        self.dc = (DcLoop(cfg, cfg.get("dc_i_value", 0)), DcLoop(cfg, cfg.get("dc_q_value", 0)))
        self.iq = IqLoop(cfg)
        self.table = farrow_table()
        self.agc = Agc(cfg)

        # DC reports: ratios waiting by symbol, ratios due at an input sample, and the
        # boundary of the last ratio that became due (sigma_a)
        self.two_d = bool(cfg.get("est_2d"))
        self.report_lag = DC_REPORT_LAG[self.two_d]
        self.ratios = {}
        self.dc_due = {}
        self.last_boundary = None
        self.last_due = None
        self.first_framed = None
        self.amplitude = DcAmplitude(self.bw6, self.two_d)
        self.dc_override = cfg.get("dc_override", 0)
        self.dc_freeze = cfg.get("dc_freeze", 0)
        self.dc_dropped = []
        self.dc_stale = []

        # L and its age q are taken at sample J of every framed boundary from input sample
        # 2^13 on, and the gears start at J of the first framed boundary
        self.latches = set()
        self.age_history = [(0, 0)]
        self.gear_start = None

        # input sample J - 1 of the first DC entry added to A in the run
        self.first_entry = None

        # guard in use for the hold decisions, guards[j0] from input sample j0 on
        self.guard = initial_guard(cfg)
        self.guards = {}
        self.guard_history = []

        # NCO: words[j0] applies from input sample j0 on
        self.words = {0: int(word) % (1 << 24)}
        self.word = self.words[0]
        self.history = []
        self.theta = 0
        self.m_i = np.zeros(self.count, dtype=np.int64)
        self.m_q = np.zeros(self.count, dtype=np.int64)
        self.mixed = 0

        # Farrow: steps[n0] applies to the advance after output n0
        self.steps = {0: limit_step(step)}
        self.step = self.steps[0]
        self.jumps = {}
        self.next_pos = 0
        size = self.count + 8
        self.pos = np.zeros(size, dtype=np.int64)
        self.o_i = np.zeros(size, dtype=np.int64)
        self.o_q = np.zeros(size, dtype=np.int64)
        self.produced = 0
        self.ended = False

    @property
    def clips(self):
        return self.agc.clips

    def set_word(self, first_input, word):
        if first_input < self.mixed:
            raise RuntimeError("NCO word for input %d, mixer already at %d" % (
                first_input, self.mixed))
        self.words[int(first_input)] = int(word) % (1 << 24)

    def set_step(self, first_output, step, jump=0):
        """Step from first_output on, and a one-time position step at that output."""
        if first_output < self.produced:
            raise RuntimeError("Farrow step for output %d, already %d produced" % (
                first_output, self.produced))
        self.steps[int(first_output)] = limit_step(step)
        if jump:
            self.jumps[int(first_output)] = int(jump)

    def base(self, n):
        return int(self.pos[n]) >> STEP_FRAC

    # -------------------------------------------------------------------------
    # DC reports of the held pilot
    # -------------------------------------------------------------------------
    def word_at(self, j):
        """Word in use for input sample j (j < mixed)."""
        word = None
        for first, value in self.history:
            if first > j:
                break
            word = value
        return word

    def guard_at(self, j):
        """Guard in use for input sample j (j < mixed), None while both are judged."""
        guard = None
        for first, value in self.guard_history:
            if first > j:
                break
            guard = value
        return guard

    def held_carrier_at(self, n):
        """k_h of the word in use for the base of output n, None when not held."""
        return self.hold_terms_at(n)[0]

    def hold_terms_at(self, n):
        """hold_terms of the word and guard in use for the base of output n."""
        j = self.base(n)
        return hold_terms(self.word_at(j), self.bw6, self.window_start, self.guard_at(j))

    def age_at(self, j):
        """q kept with the L in use at input sample j (j < mixed)."""
        age = 0
        for first, value in self.age_history:
            if first > j:
                break
            age = value
        return age

    def entered_at(self, j):
        """A DC entry of the run has been added to A at or before input sample j."""
        return self.first_entry is not None and self.first_entry <= j

    def zone_at(self, n, word=None, gi128=None):
        """zone_terms of the base of output n, with the q, entry flag, word and guard in use
        there unless the word and guard are given."""
        j = self.base(n)
        word = self.word_at(j) if word is None else word
        gi128 = self.guard_at(j) if gi128 is None else gi128
        return zone_terms(self.age_at(j), word, self.bw6, self.window_start, gi128,
                          self.entered_at(j))

    def dc_report(self, seq, t_i, t_q, v_i, v_q, continual, distance, turn):
        """Report of the held pilot of symbol seq: its ratio waits for its boundary.

        A report is taken only for a symbol framed in the run: from one symbol before the
        first framed boundary, whose own boundary is not reported, to the last one.
        """
        first = self.first_framed
        if first is None or ((seq - first + 1) & 0xFFFF) > ((self.last_boundary - first + 1)
                                                            & 0xFFFF):
            self.dc_dropped.append(seq)
            return

        # a step due at a boundary already reported is taken before the report arrives, and
        # every report taken turns the estimate, also one whose entry is dropped
        if self.dc_due:
            self._mix_to(max(self.dc_due) + 1)
        full = len(self.ratios) >= 2
        self.amplitude.turn_to(seq, turn)
        ratio = self.amplitude.entry(t_i, t_q, v_i, v_q, continual, distance, turn)
        if ratio is None:
            return
        late = (self.last_boundary is not None and
                ((self.last_boundary - seq) & 0xFFFF) < 0x8000 and
                ((self.last_boundary - seq) & 0xFFFF) >= self.report_lag)
        if late or full:
            self.dc_dropped.append(seq)
            return
        self.ratios[seq & 0xFFFF] = ratio

    def dc_boundary(self, seq, first_input, gi128=None):
        """Boundary of symbol seq reported, J = first_input: its guard gi128 applies from J on,
        and a waiting ratio becomes due."""
        if gi128 is not None:
            last = self.guards[max(self.guards)] if self.guards else self.guard
            if bool(gi128) != last:
                if first_input < self.mixed:
                    raise RuntimeError("guard for input %d, mixer already at %d" % (
                        first_input, self.mixed))
                self.guards[int(first_input)] = bool(gi128)
        if first_input < self.mixed:
            raise RuntimeError("DC latch for input %d, mixer already at %d" % (
                first_input, self.mixed))
        self.latches.add(int(first_input))
        if self.first_framed is None:
            self.first_framed = seq & 0xFFFF
            self.gear_start = int(first_input)
        self.last_boundary = seq & 0xFFFF
        owner = (seq - self.report_lag) & 0xFFFF
        if owner not in self.ratios:
            return
        ratio = self.ratios.pop(owner)

        # a ratio measured before the boundary of the last step taken is stale
        if self.last_due is not None and ((owner - self.last_due) & 0xFFFF) >= 0x8000:
            self.dc_stale.append(owner)
            return
        self.last_due = seq & 0xFFFF
        if first_input - 1 < self.mixed:
            raise RuntimeError("DC ratio for input %d, mixer already at %d" % (
                first_input - 1, self.mixed))
        if first_input - 1 < self.count:
            self.dc_due[first_input - 1] = (ratio, owner)

    def dc_status(self):
        return self.dc[0].estimate(), self.dc[1].estimate()

    def finish(self):
        """Run the DC, IQ and NCO stages over the rest of the input."""
        self._mix_to(self.count)

    def _mix_to(self, end):
        end = min(end, self.count)
        j = self.mixed
        while j < end:
            if j in self.words:
                self.word = self.words.pop(j)
            if not self.history or self.history[-1][1] != self.word:
                self.history.append((j, self.word))
            if j in self.guards:
                self.guard = self.guards.pop(j)
            if not self.guard_history or self.guard_history[-1][1] != self.guard:
                self.guard_history.append((j, self.guard))
            later = [k for k in list(self.words) + list(self.dc_due) + list(self.guards)
                     + list(self.latches) if j < k < end]
            stop = min(later) if later else end
            delta = (None, None)
            given, stopped = _decisions(self.word, self.bw6, self.window_start, self.guard)[:2]
            geared = self.gear_start is not None and j >= self.gear_start
            if j in self.latches:
                self.latches.discard(j)
                if j >= DC_LATCH_FIRST and all([loop.latch() for loop in self.dc]):
                    self.age_history.append((j, self.dc[0].age))
            if j in self.dc_due:
                # a step is taken only where the loop stops, and the entry is dropped where
                # the loop runs, also when the carrier is given to the estimator there
                entry, owner = self.dc_due.pop(j)
                step, d = report_update(self.dc, entry)
                if stopped and not (self.dc_override or self.dc_freeze):
                    delta = step
                    self.amplitude.taken(entry, d, owner)
                    if self.first_entry is None:
                        self.first_entry = j
                else:
                    self.dc_dropped.append(owner)
            a_i = self.dc[0].run(self.u_i[j:stop], stopped, delta[0], geared, given)
            a_q = self.dc[1].run(self.u_q[j:stop], stopped, delta[1], geared, given)
            c_i, c_q = self.iq.run(a_i, a_q)
            span = np.arange(stop - j, dtype=np.int64)
            theta = (self.theta + span * self.word) % (1 << 24)
            self.m_i[j:stop], self.m_q[j:stop] = rotate(c_i, c_q, theta)
            self.theta = (self.theta + (stop - j) * self.word) % (1 << 24)
            j = stop
        self.mixed = max(self.mixed, j)

    def holds(self, position):
        """True when the input holds every sample that the output at position needs."""
        return (position >> STEP_FRAC) + 4 <= self.count - 1

    def next_formed(self):
        return self.holds(self.next_pos)

    def produce(self, end):
        """Produce outputs up to end (exclusive) while input lasts; return the count."""
        n = self.produced
        positions = []
        p = self.next_pos
        while n < end:
            if n in self.steps:
                self.step = self.steps.pop(n)
            if not self.holds(p):
                self.ended = True
                break
            positions.append(p)
            p += limit_step(self.step + self.jumps.pop(n)) if n in self.jumps else self.step
            n += 1
        if not positions:
            return self.produced
        pos = np.array(positions, dtype=np.int64)
        self._mix_to(int(pos[-1] >> STEP_FRAC) + 5)
        low = max(0, int(pos[0] >> STEP_FRAC) - 3)
        y_i, y_q = interpolate(self.m_i[low:self.mixed], self.m_q[low:self.mixed],
                               pos - (low << STEP_FRAC), self.table)
        o_i, o_q = self.agc.run(y_i, y_q)
        a = self.produced
        self.pos[a:n] = pos
        self.o_i[a:n] = o_i
        self.o_q[a:n] = o_q
        self.produced = n
        self.next_pos = p
        return n
