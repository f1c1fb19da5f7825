# =============================================================================
# bt_fe.py : bit-true front end
# =============================================================================

import importlib.util
import math
import os

import numpy as np

from . import regs

SINE_ENTRIES = 256
SINE_LIMIT = (1 << 16) - 1
FINE_K = 51472                       # pi * 2^14, rounded
STEP_FRAC = 28
STEP_MIN = 1 << 28
STEP_MAX = (1 << 32) - 1
NOMINAL_STEP = {False: 1 << 29, True: 715827883}


# -----------------------------------------------------------------------------
# Constant tables
# -----------------------------------------------------------------------------
def sine_table():
    return np.array([min(SINE_LIMIT, int(math.floor(
        math.sin((a + 0.5) * math.pi / (2 * SINE_ENTRIES)) * (1 << 16) + 0.5)))
        for a in range(SINE_ENTRIES)], dtype=np.int64)


def farrow_table():
    """B[m][k-1], taken from the generator that the datapath section names."""
    path = os.path.join(regs.ROOT, "scripts", "gen_farrow.py")
    spec = importlib.util.spec_from_file_location("gen_farrow", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return np.asarray(module.quantize(module.design()), dtype=np.int64)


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
def dc_removal(u, cfg, value):
    """One part (I or Q) of the DC loop; u is the 16-bit front-end word."""
    override = cfg.get("dc_override", 0)
    freeze = cfg.get("dc_freeze", 0)
    shift = cfg.get("dc_shift", 0)
    acc = value << 24
    out = np.empty(len(u), dtype=np.int64)
    for j, x in enumerate(u.tolist()):
        d = value if override else acc >> 24
        a = _sat_int(x - d, 16)
        out[j] = a
        if override:
            acc = value << 24
        elif not freeze:
            acc = acc + (a << (16 - shift)) if shift <= 16 else acc + (a >> (shift - 16))
    return out


def iq_correction(a_i, a_q, cfg):
    override = cfg.get("iq_override", 0)
    freeze = cfg.get("iq_freeze", 0)
    shift = cfg.get("iq_shift", 0)
    g_value = cfg.get("iq_gain_value", 0)
    p_value = cfg.get("iq_phase_value", 0)
    g_acc = g_value << 23
    p_acc = p_value << 23
    out = np.empty(len(a_q), dtype=np.int64)
    for j, (xi, xq) in enumerate(zip(a_i.tolist(), a_q.tolist())):
        g = g_value if override else g_acc >> 23
        p = p_value if override else p_acc >> 23
        cq = _sat_int(_round(xq * ((1 << 15) + g) - xi * p, 15), 16)
        out[j] = cq
        if override:
            g_acc = g_value << 23
            p_acc = p_value << 23
        elif not freeze:
            g_acc = _sat_int(g_acc + ((xi * xi - cq * cq) >> shift), 39)
            p_acc = _sat_int(p_acc + ((xi * cq) >> shift), 39)
    return a_i.copy(), out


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


def mixer(c_i, c_q, word):
    """Rotate sample j by exp(-j*theta_j), theta_j = j*W mod 2^24, constant word."""
    j = np.arange(len(c_i), dtype=np.int64)
    theta = (j * (int(word) % (1 << 24))) % (1 << 24)
    cos, sin = nco_cos_sin(theta)
    m_i = _sat(_round(c_i * cos + c_q * sin, 16), 16)
    m_q = _sat(_round(c_q * cos - c_i * sin, 16), 16)
    return m_i, m_q


def farrow(m_i, m_q, step, table=None):
    """Outputs y (4 fraction bits) at positions n*step, constant step."""
    if table is None:
        table = farrow_table()
    step = min(max(int(step), STEP_MIN), STEP_MAX)
    count = len(m_i)
    positions = []
    p = 0
    while (p >> STEP_FRAC) + 4 <= count - 1:
        positions.append(p)
        p += step
    pos = np.array(positions, dtype=np.int64)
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
    return out[0], out[1], pos


def agc(y_i, y_q, cfg):
    override = cfg.get("agc_override", 0)
    freeze = cfg.get("agc_freeze", 0)
    shift = cfg.get("agc_shift", 0)
    value = cfg.get("agc_gain_value", 1 << 12)
    target = cfg.get("agc_target", 0)
    h = 2 * (target.bit_length() - 1) if target > 0 else 0
    acc = value << 16
    o_i = np.empty(len(y_i), dtype=np.int64)
    o_q = np.empty(len(y_q), dtype=np.int64)
    clips = 0
    for n, (yi, yq) in enumerate(zip(y_i.tolist(), y_q.tolist())):
        g = value if override else acc >> 16
        ri = _round(yi * g, 16)
        rq = _round(yq * g, 16)
        oi = _sat_int(ri, 16)
        oq = _sat_int(rq, 16)
        clips += (oi != ri) or (oq != rq)
        o_i[n] = oi
        o_q[n] = oq
        if override:
            acc = value << 16
        elif not freeze:
            e = _sat_int(((target * target - oi * oi - oq * oq) << 12) >> h, 16)
            acc = min((1 << 32) - 1, max(1 << 16, acc + ((g * e) >> shift)))
    return o_i, o_q, clips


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
    a_i = dc_removal(u_i, cfg, cfg.get("dc_i_value", 0))
    a_q = dc_removal(u_q, cfg, cfg.get("dc_q_value", 0))
    c_i, c_q = iq_correction(a_i, a_q, cfg)
    m_i, m_q = mixer(c_i, c_q, cfg.get("man_nco", 0))
    y_i, y_q, _ = farrow(m_i, m_q, cfg["man_step"])
    o_i, o_q, clips = agc(y_i, y_q, cfg)
    return o_i, o_q, clips
