# =============================================================================
# bt_eq.py : bit-true equalizer
# =============================================================================

import math

import numpy as np

RECIP = [int(math.floor((1 << 17) / (1.0 + (n + 0.5) / 64) + 0.5)) for n in range(64)]
LOG = [int(math.floor(64 * math.log2(1.0 + n / 64) + 0.5)) for n in range(64)]
WEIGHT_SCALE = 3083


def _rnd(x, s):
    mag = (abs(x) + (1 << (s - 1))) >> s
    return -mag if x < 0 else mag


def _sat16(x):
    return -32768 if x < -32768 else 32767 if x > 32767 else x


def lg(x):
    e = x.bit_length() - 1
    f = ((x >> (e - 6)) if e >= 6 else (x << (6 - e))) & 63
    return 64 * e + LOG[f]


def cell(y_i, y_q, h_i, h_q, nvar, nvar_exp):
    """(Z_I, Z_Q, weight) of one data cell."""
    p = h_i * h_i + h_q * h_q
    if p == 0:
        return 0, 0, 0
    n_i = y_i * h_i + y_q * h_q
    n_q = y_q * h_i - y_i * h_q
    e = p.bit_length() - 1
    m = (p << (35 - e)) >> 18
    r0 = RECIP[(m >> 11) % 64]
    u = (((1 << 35) - m * r0 + (1 << 16)) >> 17) % (1 << 18)
    r = ((r0 * u + (1 << 16)) >> 17) % (1 << 18)
    z_i = _sat16(_rnd(n_i * r, e + 6))
    z_q = _sat16(_rnd(n_q * r, e + 6))
    if nvar == 0:
        weight = 0
    else:
        d = lg(p) - lg(nvar) - 64 * nvar_exp
        weight = min(255, max(0, (d * WEIGHT_SCALE + (1 << 13)) >> 14))
    return z_i, z_q, weight


def symbol(est, desc):
    """Equalizer output over the span: (i, q, weight) arrays."""
    n = len(est["i"])
    out_i = np.zeros(n, dtype=np.int64)
    out_q = np.zeros(n, dtype=np.int64)
    weight = np.zeros(n, dtype=np.int64)
    if desc["preamble"]:
        for s in range(n):
            out_i[s] = _sat16(_rnd(int(est["i"][s]), 2))
            out_q[s] = _sat16(_rnd(int(est["q"][s]), 2))
        weight[:] = desc["exponent"]
        return out_i, out_q, weight
    for s in range(n):
        out_i[s], out_q[s], weight[s] = cell(int(est["i"][s]), int(est["q"][s]), int(est["h_i"][s]),
                                             int(est["h_q"][s]), int(est["nvar"][s]),
                                             int(est["nvar_exp"][s]))
    return out_i, out_q, weight


def erased(est, desc):
    """The erased flag over the span, set where the estimator sent no noise value."""
    n = len(est["i"])
    if desc["preamble"]:
        return np.zeros(n, dtype=np.int64)
    return (np.asarray(est["nvar"], dtype=np.int64) == 0).astype(np.int64)
