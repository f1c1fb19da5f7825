# =============================================================================
# c2.py : DVB-C2 carrier geometry, pilots and cell classes
# =============================================================================

import numpy as np

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
FFT_N = 4096
KL1 = 3408
S0_BITS = 8 * KL1
S0_WORDS = S0_BITS // 32
SPAN_MARGIN = 96
SPAN_CELLS = KL1 + 2 * SPAN_MARGIN
SPAN_HALF = SPAN_CELLS // 2
PILOT_STEP = 6
DY = 4
PILOT_AMP = 7.0 / 3.0
NUM_NOTCH = 8

# Table 21.63
CP_INDEX = (96, 216, 306, 390, 450, 486, 780, 804, 924, 1026, 1224, 1422,
            1554, 1620, 1680, 1902, 1956, 2016, 2142, 2220, 2310, 2424, 2466,
            2736, 3048, 3126, 3156, 3228, 3294, 3366)

# Cell classes, decision order as in cpd_pkg
CLS_MARGIN = 0
CLS_NULL = 1
CLS_EDGE = 2
CLS_CP = 3
CLS_SP = 4
CLS_RESERVED = 5
CLS_DATA = 6
CLASS_NAMES = ("MARGIN", "NULL", "EDGE", "CP", "SP", "RESERVED", "DATA")

_CP_MASK = np.zeros(KL1, dtype=bool)
_CP_MASK[list(CP_INDEX)] = True


def guard_len(gi128):
    return 32 if gi128 else 64


def dx_of(gi128):
    return 24 if gi128 else 12


# -----------------------------------------------------------------------------
# Pilot reference sequence (21.47)
# -----------------------------------------------------------------------------
def prbs_w(length):
    """x^10 + x^3 + 1 from ten ones: w_n = w_(n-7) xor w_(n-10)."""
    w = np.zeros(max(length, 10), dtype=np.uint8)
    w[:10] = 1
    for n in range(10, length):
        w[n] = w[n - 7] ^ w[n - 10]
    return w[:length]


def prbs_w_prime(length):
    """x^11 + x^2 + 1 from eleven ones: w'_n = w'_(n-9) xor w'_(n-11)."""
    w = np.zeros(max(length, 11), dtype=np.uint8)
    w[:11] = 1
    for n in range(11, length):
        w[n] = w[n - 9] ^ w[n - 11]
    return w[:length]


_W = prbs_w(KL1 // PILOT_STEP)
_WP = prbs_w_prime(2047)


def pilot_ref(k):
    """r_k for absolute carriers k (array); non-multiples of 6 take r of the one below."""
    k = np.asarray(k, dtype=np.int64)
    base = (k // PILOT_STEP) * PILOT_STEP
    out = np.empty(base.shape, dtype=np.uint8)
    flat_in = base.ravel()
    flat_out = out.ravel()
    cache = {}
    for idx, kk in enumerate(flat_in):
        block = int(kk) // KL1
        if block not in cache:
            cache[block] = _ref_block(block)
        flat_out[idx] = cache[block][(int(kk) % KL1) // PILOT_STEP]
    return out


def _ref_block(block):
    """r over the 568 multiples of 6 in KL1 block number 'block'."""
    k0 = block * KL1
    r = np.zeros(KL1 // PILOT_STEP, dtype=np.uint8)
    prev = 0
    for i in range(KL1 // PILOT_STEP):
        k = k0 + PILOT_STEP * i
        wp = _WP[k % 2047] ^ _W[i]
        prev = wp if i == 0 else (prev ^ wp)
        r[i] = prev
    return r


def pilot_value(k):
    """Real pilot value: +7/3 for r_k = 0, -7/3 for r_k = 1."""
    return PILOT_AMP * (1.0 - 2.0 * pilot_ref(k).astype(float))


# -----------------------------------------------------------------------------
# Reserved tones S0
# -----------------------------------------------------------------------------
def s0_random(rng, density=0.01):
    """A test S0 bitmap (27264 entries); the real set is not in the documents."""
    return (rng.random(S0_BITS) < density).astype(np.uint8)


def s0_words(bits):
    """Pack the bitmap into 852 words, bit b of word w is entry 32w+b."""
    bits = np.asarray(bits, dtype=np.uint64).reshape(S0_WORDS, 32)
    weights = (np.uint64(1) << np.arange(32, dtype=np.uint64))
    return [int(x) for x in (bits * weights).sum(axis=1)]


# -----------------------------------------------------------------------------
# Cell classes
# -----------------------------------------------------------------------------
def enabled_notches(cfg):
    """Notches that take effect: one with START above STOP counts as disabled."""
    return [(start, stop) for start, stop in cfg.get("notches", []) if start <= stop]


def signal_classes(k, lmod, cfg, preamble=False):
    """Transmitter classes of absolute carriers k for a data symbol with l mod 4 = lmod.

    MARGIN is never returned: the transmitter does not know the window.
    A preamble returns NULL or DATA only.
    """
    k = np.asarray(k, dtype=np.int64)
    cls = np.full(k.shape, CLS_DATA, dtype=np.int8)
    kmin, kmax = cfg["kmin"], cfg["kmax"]
    null = (k < kmin) | (k > kmax)
    edge = (k == kmin) | (k == kmax)
    for start, stop in enabled_notches(cfg):
        null |= (k >= start) & (k <= stop)
        edge |= (k == start - 1) | (k == stop + 1)
    if preamble:
        cls[null] = CLS_NULL
        return cls
    dx = dx_of(cfg["gi128"])
    cp = _CP_MASK[k % KL1]
    sp = (k % (dx * DY)) == dx * lmod
    res = np.zeros(k.shape, dtype=bool)
    if cfg.get("rc_enable", False):
        s0 = np.asarray(cfg["s0"], dtype=np.uint8)
        entry = (k % S0_BITS) - dx * lmod
        res = (entry >= 0) & (s0[np.maximum(entry, 0)] == 1)
    # first match wins, so paint in reverse order
    cls[res] = CLS_RESERVED
    cls[sp] = CLS_SP
    cls[cp] = CLS_CP
    cls[edge] = CLS_EDGE
    cls[null] = CLS_NULL
    return cls


def span_carriers(window_start):
    return window_start - SPAN_MARGIN + np.arange(SPAN_CELLS, dtype=np.int64)


def span_bins(window_start=None):
    """FFT bin of each span index: (s - 1800) mod 4096."""
    return (np.arange(SPAN_CELLS) - SPAN_HALF) % FFT_N


def span_classes(lmod, cfg, preamble=False):
    """Receiver classes over the 3600-cell span, MARGIN first."""
    k = span_carriers(cfg["window_start"])
    cls = signal_classes(k, lmod, cfg, preamble)
    s = np.arange(SPAN_CELLS)
    cls[(s < SPAN_MARGIN) | (s >= SPAN_MARGIN + KL1)] = CLS_MARGIN
    return cls


def is_pilot(cls):
    return (cls == CLS_EDGE) | (cls == CLS_CP) | (cls == CLS_SP)


# -----------------------------------------------------------------------------
# QAM
# -----------------------------------------------------------------------------
def qam_levels(order):
    side = int(round(np.sqrt(order)))
    if side * side != order:
        raise ValueError("square QAM only: %d" % order)
    lev = np.arange(-(side - 1), side, 2, dtype=float)
    return lev / np.sqrt(2.0 * (order - 1) / 3.0)


def qam_random(rng, order, n):
    lev = qam_levels(order)
    side = len(lev)
    return lev[rng.integers(0, side, n)] + 1j * lev[rng.integers(0, side, n)]
