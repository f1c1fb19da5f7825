# =============================================================================
# bt_est.py : bit-true channel estimator, frequency-only mode
# =============================================================================

import importlib.util
import math
import os

import numpy as np

from . import c2
from . import regs

LS_SCALE = 56174                 # 3/7 at 2^17
SLOPE_PILOTS = 5
CORDIC_ANGLES = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1)
PHASES = 96
TAPS = 16
CENTRE = 7
GROUPS = 75
PRED_PILOTS = 14
PRED_POINTS = 8
PRED_FRAC = 12
VIRTUAL = 8
MAX_EXP_STEP = 2
NVAR_MAX = (1 << 32) - 1
LOO_FULL = 49                    # leave-one-out rows after the 49 filter rows
LOO_NEAR = 50
CP_NOISE_SCALE = 356807          # 2^16 * 49/9
GROUP_CELLS = 48
RESIDUAL_FIRST = 7               # grid periods at a span end without a grid residual
RESIDUAL_LAST = 8
GRID_VALUES = 1024
ERASE_SYMBOLS = {False: 12, True: 24}  # held data cells erased until sigma_1 + this
REPORT_LEAD = {False: 4, True: 8}       # symbols from a report to its apply point
ERASE_DISTANCE = 16                     # 1/128 carrier
UNSCALE = 38229                   # 7/3 at 2^14, the inverse of the least-squares scale
HALF_TURN = 1 << 15
CENTRE_STEP = {False: 4096, True: 2048}  # G, the centre carrier's step per symbol
TURN_BITS = 18
OUTLIER_TAPS = 8
OUTLIER_FIRST = VIRTUAL + 2       # sequence index of the third pilot
OUTLIER_RATIO = 6                 # 64 = 2^6 times the two pilots before
OUTLIER_FLOOR = 2                 # a quarter of the predicted power
OUTLIER_WIDTH = 0.421875          # of pi, below the band's upper edge
OUTLIER_FILL = (-8, -7, -6, -5, -4, -3, -2, -1, 1, 2)
OUTLIER_CUT = {(2,): (-8, -7, -6, -5, -4, -3, -2, -1, 1),    # row A, without j + 2
               (1,): (-8, -7, -6, -5, -4, -3, -2, -1, 2),    # row B, without j + 1
               (1, 2): (-8, -7, -6, -5, -4, -3, -2, -1)}     # U, without both
CLASS_SHIFT = 6144                # band step of a class per tap, turns * 2^16
SCREEN_TAPS = 3
SCREEN_PILOTS = 5                 # pilots screened at each segment end
SCREEN_EDGE_PILOTS = 5            # grid pilots a segment needs to screen its edge pilots
SCREEN_REACH = 5                  # pilots a left flag needs above it
SCREEN_RIGHT_FIRST = 6            # lowest pilot number a right flag may take
LEVEL_STEPS = 16                  # level steps of an octave
FALL_MARGIN = 16                  # one octave of global fall before a group is scaled
FALL_FRAC = 15
FALL_TABLE = (32768, 31379, 30048, 28774, 27554, 26386, 25268, 24196,
              23170, 22188, 21247, 20347, 19484, 18658, 17867, 17109)
GLOBAL_START = 3                  # residuals whose median starts an empty global state
GLOBAL_SETTLE = 16                # global updates at a quarter gain after its start
CP_FAR = 16                       # CP residuals above 16 R stay out of the global state
SPREAD_SHIFT = 32


# -----------------------------------------------------------------------------
# Helpers and tables
# -----------------------------------------------------------------------------
def rnd(x, s):
    """Divide by 2^s, round half away from zero."""
    x = np.asarray(x, dtype=np.int64)
    mag = (np.abs(x) + (1 << (s - 1))) >> s
    return np.where(x < 0, -mag, mag)


def sat(x, width):
    return np.clip(x, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def level(x):
    """lg(x) = 16·(n(x) - 1) + m(x), with m(x) the four bits below the leading one."""
    if x <= 0:
        return 0
    n = x.bit_length()
    mantissa = (x >> (n - 5)) & 15 if n >= 5 else (x << (5 - n)) & 15
    return LEVEL_STEPS * (n - 1) + mantissa


def fall_scale(value, fall):
    """A·T[F mod 16] >> (15 + F div 16)."""
    return (value * FALL_TABLE[fall % LEVEL_STEPS]) >> (FALL_FRAC + fall // LEVEL_STEPS)


def spread_term(coefficient, lam):
    """X = (a^2·(16 + lambda mod 16)·2^(lambda div 16)) >> 32."""
    return ((coefficient * coefficient * (LEVEL_STEPS + lam % LEVEL_STEPS))
            << (lam // LEVEL_STEPS)) >> SPREAD_SHIFT


def sine_table():
    return np.array([int(math.floor(math.sin(n * math.pi / 512) * (1 << 16) + 0.5))
                     for n in range(257)], dtype=np.int64)


def _generator():
    path = os.path.join(regs.ROOT, "scripts", "gen_est_filters.py")
    spec = importlib.util.spec_from_file_location("gen_est_filters", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def filter_table():
    """rows[c][f][t] for class c, row f = 0..48, from the generator the section names."""
    module = _generator()
    return np.array([module.filter_rows(c) for c in range(4)], dtype=np.int64)


def predictor_table():
    """B[t-1][n] of the span-end predictor, from the generator the section names."""
    table = np.array(_generator().predictor_rows(), dtype=np.int64)
    return table.reshape(PRED_POINTS, PRED_PILOTS)


def predictor_design(band=0.75 * 33 / 32):
    """B rebuilt from the section's description, for the self-test."""
    omega = np.linspace(-band * np.pi, band * np.pi, 801)
    omega = np.concatenate([omega, [0.75 * np.pi, -0.75 * np.pi]])
    weight = np.sqrt(np.concatenate([np.ones(801), [1000.0, 1000.0]]))
    basis = np.exp(1j * np.outer(omega, np.arange(PRED_PILOTS))) * weight[:, None]
    lhs = np.vstack([basis.real, basis.imag])
    gram = lhs.T @ lhs + 1e-7 * 801 * np.eye(PRED_PILOTS)
    rows = []
    for t in range(1, PRED_POINTS + 1):
        target = np.exp(-1j * omega * t) * weight
        coef = np.linalg.solve(gram, lhs.T @ np.concatenate([target.real, target.imag]))
        rows.append(np.floor(coef * (1 << PRED_FRAC) + 0.5).astype(np.int64))
    return np.array(rows)


def outlier_design(fclass):
    """(a_t, b_t), t = 1..8, of the pilot outlier predictor of a class, 14 fraction bits."""
    band = 0.75 * ((4 - fclass) / 4.0 + 1 / 32.0) * np.pi
    omega = np.linspace(max(-band, band - OUTLIER_WIDTH * np.pi), band, 801)
    basis = np.exp(-1j * np.outer(omega, np.arange(1, OUTLIER_TAPS + 1)))
    gram = basis.conj().T @ basis + 1e-7 * 801 * np.eye(OUTLIER_TAPS)
    coef = np.linalg.solve(gram, basis.conj().T @ np.ones(len(omega)))
    return (np.floor(coef.real * (1 << 14) + 0.5).astype(np.int64),
            np.floor(coef.imag * (1 << 14) + 0.5).astype(np.int64))


def outlier_fill_design(fclass):
    """(f_t, g_t) of the outlier replacement over OUTLIER_FILL, 14 fraction bits."""
    band = 0.75 * ((4 - fclass) / 4.0 + 1 / 32.0) * np.pi
    omega = np.linspace(max(-band, band - OUTLIER_WIDTH * np.pi), band, 801)
    basis = np.exp(1j * np.outer(omega, np.array(OUTLIER_FILL)))
    gram = basis.conj().T @ basis + 1e-7 * 801 * np.eye(len(OUTLIER_FILL))
    coef = np.linalg.solve(gram, basis.conj().T @ np.ones(len(omega)))
    return (np.floor(coef.real * (1 << 14) + 0.5).astype(np.int64),
            np.floor(coef.imag * (1 << 14) + 0.5).astype(np.int64))


def outlier_cut_design(taps):
    """(f_t, g_t) of a shortened class-0 replacement over taps, 14 fraction bits."""
    band = 0.75 * (1 + 1 / 32.0) * np.pi
    omega = np.linspace(band - OUTLIER_WIDTH * np.pi, band, 801)
    basis = np.exp(1j * np.outer(omega, np.array(taps)))
    gram = basis.conj().T @ basis + 1e-7 * 801 * np.eye(len(taps))
    coef = np.linalg.solve(gram, basis.conj().T @ np.ones(len(omega)))
    return (np.floor(coef.real * (1 << 14) + 0.5).astype(np.int64),
            np.floor(coef.imag * (1 << 14) + 0.5).astype(np.int64))


def screen_design():
    """h_t(f), f = 0..96, t = 1..3, of the segment-end screen, 14 fraction bits."""
    omega = np.linspace(-0.3984375 * np.pi, 0.0234375 * np.pi, 801)
    basis = np.exp(1j * np.outer(omega, np.arange(SCREEN_TAPS)))
    gram = basis.conj().T @ basis + 1e-7 * 801 * np.eye(SCREEN_TAPS)
    rows = []
    for f in range(PHASES + 1):
        coef = np.linalg.solve(gram, basis.conj().T @ np.exp(-1j * omega * f / PHASES))
        rows.append([(int(np.floor(c.real * (1 << 14) + 0.5)),
                      int(np.floor(c.imag * (1 << 14) + 0.5))) for c in coef])
    return rows


_SCREEN = None


def screen_row(f):
    global _SCREEN
    if _SCREEN is None:
        _SCREEN = screen_design()
    return _SCREEN[f]


def screen_predict(raw_i, raw_q, row, points):
    """W = sat_18(rnd_14(sum of c_t·L_t)) over the pilots named by points."""
    acc_i = 0
    acc_q = 0
    for (c_i, c_q), n in zip(row, points):
        acc_i += c_i * raw_i[n] - c_q * raw_q[n]
        acc_q += c_i * raw_q[n] + c_q * raw_i[n]
    return int(sat(rnd(acc_i, 14), 18)), int(sat(rnd(acc_q, 14), 18))


def screen_flag(value, near, prediction):
    """Both bounds of the screen on a value against its prediction."""
    w_i, w_q = prediction
    d_i = int(value[0]) - w_i
    d_q = int(value[1]) - w_q
    error = d_i * d_i + d_q * d_q
    return error > (near << OUTLIER_RATIO) and error > ((w_i * w_i + w_q * w_q) >> 2)


def screen_ends(pil_i, pil_q, period, edges=(None, None)):
    """Segment-end screen over the raw grid pilots of a segment, in span order.

    edges holds, for the left and the right side, None or (L, d) of the edge pilot that
    anchors that side, d carriers outside the nearest grid pilot. Returns the values as
    screened for the left side and for the right side (each a pair of lists), the pilot
    indices (0-based) flagged at the left side and, per side, whether its edge pilot is
    flagged.
    """
    raw_i = [int(v) for v in pil_i]
    raw_q = [int(v) for v in pil_q]
    count = len(raw_i)
    inward = screen_row(PHASES)
    outward = [(c_i, -c_q) for c_i, c_q in inward]
    taps = range(1, SCREEN_TAPS + 1)
    errors = {}

    def predict(n, step):
        row = inward if step > 0 else outward
        w = screen_predict(raw_i, raw_q, row, [n + step * t for t in taps])
        d_i = raw_i[n] - w[0]
        d_q = raw_q[n] - w[1]
        errors[(n, step)] = d_i * d_i + d_q * d_q
        return w

    def error(n, step):
        if (n, step) not in errors:
            predict(n, step)
        return errors[(n, step)]

    left = (list(raw_i), list(raw_q))
    right = (list(raw_i), list(raw_q))
    left_flags = set()
    for n in range(min(count, SCREEN_PILOTS)):
        if n + 1 + SCREEN_REACH > count:
            break
        w = predict(n, +1)
        near = max(error(n + 1, +1), error(n + 2, +1))
        if screen_flag((raw_i[n], raw_q[n]), near, w):
            left[0][n], left[1][n] = w
            left_flags.add(n)
    for n in range(max(count - SCREEN_PILOTS, SCREEN_RIGHT_FIRST - 1), count):
        w = predict(n, -1)
        near = max(error(n - 1, -1), error(n - 2, -1))
        if screen_flag((raw_i[n], raw_q[n]), near, w):
            right[0][n], right[1][n] = w

    # an edge pilot that anchors a side, predicted from the three grid pilots nearest it
    edge_flags = [False, False]
    for side, edge in enumerate(edges):
        if edge is None or count < SCREEN_EDGE_PILOTS or edge[1] == 0:
            continue
        value, distance = edge
        row = screen_row(distance * PHASES // period)
        if side == 0:
            w = screen_predict(raw_i, raw_q, row, [0, 1, 2])
            near = max(error(0, +1), error(1, +1))
        else:
            row = [(c_i, -c_q) for c_i, c_q in row]
            w = screen_predict(raw_i, raw_q, row, [count - 1, count - 2, count - 3])
            near = max(error(count - 1, -1), error(count - 2, -1))
        edge_flags[side] = screen_flag(value, near, w)
    return left, right, left_flags, edge_flags


def replacement_row(fclass, later):
    """Taps and coefficients of V when the entries j + t, t in later, are left out."""
    if not later:
        return OUTLIER_FILL, outlier_fill_row(fclass)
    taps = OUTLIER_CUT[later]
    if later == (1, 2):
        a, b = outlier_row(fclass)
        return taps, (a[[-t - 1 for t in taps]], b[[-t - 1 for t in taps]])
    return taps, outlier_cut_row(fclass, later)


def replace_outliers(seq_i, seq_q, pilots, fclass, forced=(), levels=None, tested=None):
    """Pilot entries VIRTUAL .. VIRTUAL + pilots - 1 that are outliers, replaced in place.

    The entries listed in forced are replaced without the tests, also in a segment with two
    pilots or fewer, where no other pilot is replaced. A later replacement reads them as
    replaced, and an earlier one within two entries leaves them out with a shorter row.
    Returns the indices of the pilots that meet the first bound only, which stand out. When
    levels is a dict, it receives lg(E_j) of each of them, and when tested is a list, it
    receives the indices of the pilots replaced by the tests.
    """
    standing = []
    short = pilots <= 2
    if short and not forced:
        return standing
    a, b = outlier_row(fclass)
    raw_i = [int(v) for v in seq_i]
    raw_q = [int(v) for v in seq_q]
    fill_i = list(raw_i)
    fill_q = list(raw_q)
    energy = {}
    for j in range(VIRTUAL, VIRTUAL + pilots):
        past_i = raw_i[j - OUTLIER_TAPS:j][::-1]
        past_q = raw_q[j - OUTLIER_TAPS:j][::-1]
        u_i = int(sat(rnd(sum(int(a[t]) * past_i[t] - int(b[t]) * past_q[t]
                              for t in range(OUTLIER_TAPS)), 14), 18))
        u_q = int(sat(rnd(sum(int(a[t]) * past_q[t] + int(b[t]) * past_i[t]
                              for t in range(OUTLIER_TAPS)), 14), 18))
        d_i = raw_i[j] - u_i
        d_q = raw_q[j] - u_q
        energy[j] = d_i * d_i + d_q * d_q
        if j not in forced:
            if short or j < OUTLIER_FIRST:
                continue
            if energy[j] <= (max(energy[j - 1], energy[j - 2]) << OUTLIER_RATIO):
                continue
            if energy[j] <= ((u_i * u_i + u_q * u_q) >> OUTLIER_FLOOR):
                standing.append(j)
                if levels is not None:
                    levels[j] = level(energy[j])
                continue
            if tested is not None:
                tested.append(j)
        # the entries before j that were replaced without the tests are read as their V,
        # and those at j + 1 and j + 2 are left out
        later = tuple(t for t in (1, 2) if j + t in forced and j + t < VIRTUAL + pilots)
        taps, (f, g) = replacement_row(fclass, later)
        near_i = [(fill_i if t < 0 else raw_i)[j + t] for t in taps]
        near_q = [(fill_q if t < 0 else raw_q)[j + t] for t in taps]
        seq_i[j] = int(sat(rnd(sum(int(f[n]) * near_i[n] - int(g[n]) * near_q[n]
                                   for n in range(len(taps))), 14), 18))
        seq_q[j] = int(sat(rnd(sum(int(f[n]) * near_q[n] + int(g[n]) * near_i[n]
                                   for n in range(len(taps))), 14), 18))
        if j in forced:
            fill_i[j] = int(seq_i[j])
            fill_q[j] = int(seq_q[j])
    return standing


def leave_one_out_scale(row):
    """K = round(2^16 * (49/9) / (1 + G)), G the sum of the squared taps."""
    gain = 1.0 + sum((int(c) / 16384.0) ** 2 for c in row)
    return int(math.floor(65536 * 49.0 / 9.0 / gain + 0.5))


def time_weight(j):
    """Noise of a pilot interpolated over j symbols against a single pilot."""
    return ((c2.DY - j) ** 2 + j ** 2) / float(c2.DY * c2.DY)


def leave_one_out_scale_2d(row, j):
    """K at P = Dx for a grid pilot j symbols away from its own comb."""
    gain = time_weight(j) + sum((int(c) / 16384.0) ** 2 * time_weight((j + t - CENTRE) % c2.DY)
                                for t, c in enumerate(row))
    return int(math.floor(65536 * 49.0 / 9.0 / gain + 0.5))


def slope_scale(period):
    """K = round(2^22/P) of the virtual points."""
    return ((1 << 23) // period + 1) >> 1


_SINE = sine_table()
_ROWS = None
_PRED = None
_OUTLIER = {}
_OUTLIER_FILL = {}
_OUTLIER_CUT = {}


def rows():
    global _ROWS
    if _ROWS is None:
        _ROWS = filter_table()
    return _ROWS


def predictor():
    global _PRED
    if _PRED is None:
        _PRED = predictor_table()
    return _PRED


def outlier_row(fclass):
    if fclass not in _OUTLIER:
        _OUTLIER[fclass] = outlier_design(fclass)
    return _OUTLIER[fclass]


def outlier_fill_row(fclass):
    if fclass not in _OUTLIER_FILL:
        _OUTLIER_FILL[fclass] = outlier_fill_design(fclass)
    return _OUTLIER_FILL[fclass]


# The band of class c lies c·0.1875·pi below that of class 0, so the shortened rows of class c
# are the class-0 rows with each coefficient rotated by 6144·c·t.
def outlier_cut_row(fclass, later):
    key = (fclass, later)
    if key not in _OUTLIER_CUT:
        taps = OUTLIER_CUT[later]
        f, g = outlier_cut_design(taps)
        if fclass:
            turn = [(CLASS_SHIFT * fclass * t) % (1 << 16) for t in taps]
            f, g = rotate(f, g, turn)
        _OUTLIER_CUT[key] = (np.asarray(f, dtype=np.int64), np.asarray(g, dtype=np.int64))
    return _OUTLIER_CUT[key]


def rotate(x_i, x_q, p):
    """x * exp(+j*2*pi*p/2^16) for 18-bit pairs, element-wise."""
    x_i = np.asarray(x_i, dtype=np.int64)
    x_q = np.asarray(x_q, dtype=np.int64)
    p = np.asarray(p, dtype=np.int64) % (1 << 16)
    quad = p >> 14
    n = (p >> 6) & 0xFF
    r = p & 0x3F
    t = 25736 * r
    s_n = _SINE[n]
    s_c = _SINE[256 - n]
    big_c = s_c - ((t * s_n + (1 << 27)) >> 28)
    big_d = s_n + ((t * s_c + (1 << 27)) >> 28)
    c = np.select([quad == 0, quad == 1, quad == 2], [big_c, -big_d, -big_c], big_d)
    d = np.select([quad == 0, quad == 1, quad == 2], [big_d, big_c, -big_d], -big_c)
    y_i = sat(rnd(x_i * c - x_q * d, 16), 18)
    y_q = sat(rnd(x_i * d + x_q * c, 16), 18)
    return y_i, y_q


def angle(x, y):
    """Vectoring CORDIC of the phase-step sum, turns * 2^16, signed."""
    x = int(x)
    y = int(y)
    z = 0
    if x < 0:
        x, y, z = -x, -y, 32768
    for i, step in enumerate(CORDIC_ANGLES):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + step
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - step
    z %= 1 << 16
    return z - (1 << 16) if z >= (1 << 15) else z


def phase_step(pil_i, pil_q, left, skip=()):
    """Phase advance per grid interval going outwards, from up to five end pilots, and the
    number of pairs summed. A pair holding a pilot of 'skip' (0-based) is left out."""
    n = min(len(pil_i), SLOPE_PILOTS)
    if n < 2:
        return 0, 0
    first = 0 if left else len(pil_i) - n
    a_i = [int(v) for v in pil_i[first:first + n]]
    a_q = [int(v) for v in pil_q[first:first + n]]
    u_i = 0
    u_q = 0
    pairs = 0
    for j in range(n - 1):
        if first + j in skip or first + j + 1 in skip:
            continue
        # L_j * conj(L_(j+1))
        u_i += a_i[j] * a_i[j + 1] + a_q[j] * a_q[j + 1]
        u_q += a_q[j] * a_i[j + 1] - a_i[j] * a_q[j + 1]
        pairs += 1
    if not left:
        u_q = -u_q
    if u_i == 0 and u_q == 0:
        return 0, pairs
    return angle(u_i, u_q), pairs


def end_slopes(left, right, distance):
    """Phase slopes (left, right) per carrier, 2^-22 units, of a segment with fewer than
    two grid pilots, from its first and last pilot 'distance' carriers apart."""
    if distance <= 0:
        return 0, 0
    u_i = int(left[0]) * int(right[0]) + int(left[1]) * int(right[1])
    u_q = int(left[1]) * int(right[0]) - int(left[0]) * int(right[1])
    slopes = []
    for y in (u_q, -u_q):
        phi = angle(u_i, y) if (u_i or y) else 0
        mag = (abs(phi) << 22) // distance
        slopes.append(-mag if phi < 0 else mag)
    return slopes[0], slopes[1]


# -----------------------------------------------------------------------------
# Steps shared by both modes
# -----------------------------------------------------------------------------
def preamble_fields(y_i, y_q):
    s = np.arange(c2.SPAN_CELLS)
    win = (s >= c2.SPAN_MARGIN) & (s < c2.SPAN_MARGIN + c2.KL1)
    zero = np.zeros(c2.SPAN_CELLS, dtype=np.int64)
    return {"i": y_i, "q": y_q, "h_i": zero, "h_q": zero, "nvar": zero,
            "nvar_exp": zero, "cls": np.where(win, c2.CLS_DATA, c2.CLS_MARGIN)}


def filter_class(cfg):
    return min(cfg.get("man_fclass", 0), 3) if cfg.get("fclass_force", 0) else 0


def derotation_offset(cfg, desc):
    """w = woff, plus the framer's back-off Ng/16 in automatic mode."""
    back_off = 0 if cfg.get("manual", 1) else c2.guard_len(desc["gi128"]) // 16
    return desc.get("woff", 0) + back_off


def derotate(desc, y_i, y_q, offset=None):
    """Cells rotated by -(cpe + 16·((w·m) mod 4096)), w = woff unless offset is given."""
    m = np.arange(c2.SPAN_CELLS) - c2.SPAN_HALF
    w = desc.get("woff", 0) if offset is None else offset
    p_in = -(desc.get("cpe", 0) + 16 * ((w * m) % 4096))
    y_i = np.asarray(y_i, dtype=np.int64)
    y_q = np.asarray(y_q, dtype=np.int64)
    if np.any(p_in % (1 << 16)):
        return rotate(y_i, y_q, p_in)
    return y_i.copy(), y_q.copy()


def least_squares(yd_i, yd_q, sign):
    """L = sgn·rnd_17(56174·Y') over the span."""
    sgn = np.where(np.asarray(sign) == 1, -1, 1)
    return sgn * rnd(LS_SCALE * yd_i, 17), sgn * rnd(LS_SCALE * yd_q, 17)


def live_cells(cfg, k):
    """Live mask over the carriers k and the set of edge-pilot carriers."""
    live = (k >= cfg["kmin"]) & (k <= cfg["kmax"])
    edge_carriers = {cfg["kmin"], cfg["kmax"]}
    for start, stop in c2.enabled_notches(cfg):
        live &= ~((k >= start) & (k <= stop))
        edge_carriers.update((start - 1, stop + 1))
    return live, edge_carriers


def held_distance(entry):
    """delta of the hold terms of a released symbol entry, 0 when it has none."""
    terms = entry.get("held_terms")
    return 0 if terms is None else terms[1]


def held_turn(entry):
    """Phase step of the held carrier for the symbol's guard, 0 when it has none."""
    terms = entry.get("held_terms")
    if terms is None:
        return 0
    return terms[3] if entry["desc"]["gi128"] else terms[2]


# -----------------------------------------------------------------------------
# Estimator state across symbols
# -----------------------------------------------------------------------------
class Estimator:
    def __init__(self, cfg):
        self.cfg = cfg
        self.group = [None] * GROUPS    # (v, E_v, mark) or None
        self.glob = None
        self.settling = 0
        self.cp_reference = None
        self.first_report = None        # sigma_1 since the reset or the last flush
        self.kept = None                # terms of the last report since then
        self.reported = []              # sequence numbers of the reports since then

    @staticmethod
    def _aligned(state, exponent):
        """Value of a state read for a symbol with this exponent, None when empty."""
        if state is None:
            return None
        value, stamp = state[:2]
        shift = stamp - exponent
        if abs(shift) > MAX_EXP_STEP:
            return None
        if shift >= 0:
            return min(NVAR_MAX, value << (2 * shift))
        return value >> (-2 * shift)

    def _update(self, residuals, exponent):
        """Applies the residuals in span order. Returns, for each group, the global state
        after the residuals of every cell before the group and the group state as the
        group's cells read it."""
        start = self._aligned(self.glob, exponent)
        held = [] if start is None else None
        before = [None] * GROUPS
        group_read = [None] * GROUPS
        pending = sorted(residuals, key=lambda residual: residual[0])
        index = 0
        for g in range(GROUPS):
            while index < len(pending) and pending[index][0] < GROUP_CELLS * g:
                held = self._apply(pending[index], exponent, held)
                index += 1
            before[g] = self._aligned(self.glob, exponent) if held is None else None
            group_read[g] = self._aligned(self.group[g], exponent)

            # scale the group down by the fall of the global state
            if group_read[g] is not None and before[g] is not None and start is not None:
                fall = max(0, level(start) - level(max(before[g], 1)) - FALL_MARGIN)
                if fall > 0:
                    group_read[g] = fall_scale(group_read[g], fall)
                    self.group[g] = (group_read[g], exponent, self.group[g][2])
        while index < len(pending):
            held = self._apply(pending[index], exponent, held)
            index += 1
        return before, group_read

    # A residual is (s, e[, cap[, far[, measures]]]). cap is the replacement that limits the
    # group of a replaced grid residual, far marks a CP residual above 16 R, and measures
    # marks a CP residual or the residual of a grid pilot that stands out.
    def _group_step(self, residual, exponent, glob):
        s, e = residual[:2]
        cap = residual[2] if len(residual) > 2 else None
        measures = len(residual) > 4 and residual[4]
        g = s // GROUP_CELLS
        old = self._aligned(self.group[g], exponent)
        mark = old is not None and self.group[g][2]
        if old is None:
            old = 0 if glob is None else glob
        value = old + ((e - old) >> 2)
        if cap is not None and not mark:
            value = min(value, cap)
        if cap is None and e > old:
            mark = measures
        self.group[g] = (value, exponent, mark)

    # An empty global state holds the symbol's first residuals and starts from the median
    # of three, and the global state then settles with a fast gain. Every residual,
    # also one of the start, moves its group.
    def _apply(self, residual, exponent, held=None):
        e = residual[1]
        glob = self._aligned(self.glob, exponent)
        self._group_step(residual, exponent, glob)
        if len(residual) > 3 and residual[3]:
            # a CP residual far above R updates its group only
            return held
        if held is not None:
            held.append(e)
            if len(held) < GLOBAL_START:
                return held
            self.glob = (sorted(held)[GLOBAL_START // 2], exponent)
            self.settling = GLOBAL_SETTLE
            return None
        shift = 2 if self.settling > 0 else 4
        self.settling = max(0, self.settling - 1)
        self.glob = (glob + ((min(e, 4 * glob) - glob) >> shift), exponent)
        return None

    # On the Dx·Dy grid the leave-one-out rows cannot follow a channel that fills the class
    # band, so a grid residual above four times the CP reference after the CP cells below it
    # is replaced by a value falling to that reference at seven times it. A pilot that stands
    # out keeps its residual.
    def _limit(self, grid, cp, exponent, limited, standing=()):
        out = []
        cp = sorted(cp)
        held = [] if self._aligned(self.cp_reference, exponent) is None else None
        index = 0
        tagged = []
        for sp, e in sorted(grid):
            while index < len(cp) and cp[index][0] < sp:
                tagged.append(self._far_above(cp[index], exponent, held))
                held = self._reference(cp[index][1], exponent, held)
                index += 1
            reference = self._aligned(self.cp_reference, exponent) if held is None else None
            # a replaced residual also caps its group state at its new value
            if (limited and reference is not None and e > 4 * reference
                    and sp not in standing):
                replaced = max(reference, 8 * reference - e)
                out.append((sp, replaced, replaced))
            elif sp in standing:
                out.append((sp, e, None, False, True))
            else:
                out.append((sp, e))
        for residual in cp[index:]:
            tagged.append(self._far_above(residual, exponent, held))
            held = self._reference(residual[1], exponent, held)
        return out + tagged

    # A CP residual above 16 R, R as it stands before it, stays out of the global state
    def _far_above(self, residual, exponent, held):
        sp, e = residual
        reference = self._aligned(self.cp_reference, exponent) if held is None else None
        return (sp, e, None, reference is not None and e > CP_FAR * reference, True)

    # An empty reference starts from the median of three CP residuals
    def _reference(self, e, exponent, held=None):
        if held is not None:
            held.append(e)
            if len(held) < GLOBAL_START:
                return held
            self.cp_reference = (sorted(held)[GLOBAL_START // 2], exponent)
            return None
        old = self._aligned(self.cp_reference, exponent)
        self.cp_reference = (old + ((min(e, 2 * old) - old) >> 2), exponent)
        return None

    @staticmethod
    def _nvar_fields(value):
        mant = np.zeros(len(value), dtype=np.int64)
        expo = np.zeros(len(value), dtype=np.int64)
        for s, v in enumerate(value):
            e_v = max(0, v.bit_length() - 1 - 15) if v > 0 else 0
            mant[s] = v >> e_v
            expo[s] = e_v
        return mant, expo

    @staticmethod
    def _predict(seq_i, seq_q, first, inward, outward):
        """Virtual points from the 14 grid pilots nearest a span end, in place."""
        pilots = first + inward * np.arange(PRED_PILOTS)
        c_i = seq_i[pilots]
        c_q = seq_q[pilots]
        table = predictor()
        for t in range(1, PRED_POINTS + 1):
            slot = first + outward * t
            seq_i[slot] = sat(rnd(int(np.dot(table[t - 1], c_i)), PRED_FRAC), 18)
            seq_q[slot] = sat(rnd(int(np.dot(table[t - 1], c_q)), PRED_FRAC), 18)

    def symbol(self, desc, y_i, y_q, cls, sign, pilot_grid=None, fclass=None, held=None,
               held_distance=0, held_turn=0, zone=None):
        """One symbol's output fields over the span (dict of arrays).

        pilot_grid, for the two-dimensional mode: period (Dx), g0, the pilot values l_i, l_q
        (span arrays) that replace the symbol's own least-squares values at the positions
        listed in pilot_grid["at"], and g0_own, the grid phase of the symbol's own pilots.
        fclass, when given, replaces the class of the configuration. held is the held span
        cell s_h or None, held_distance the held carrier's distance above 0 Hz and held_turn
        its phase step for the symbol's guard. The report that the core sends for the held
        pilot is the field dc_report (or None), erased lists the held data cells whose noise
        value is forced to 0 and corrected the held data cell taken from the last report.
        zone is (z, k_h, delta) of a symbol whose term_zone is not 0, else None.
        """
        y_i = np.asarray(y_i, dtype=np.int64)
        y_q = np.asarray(y_q, dtype=np.int64)
        if desc["preamble"]:
            return preamble_fields(y_i, y_q)
        dx = c2.dx_of(desc["gi128"])
        period = dx * c2.DY
        k0 = self.cfg["window_start"] - c2.SPAN_MARGIN
        g0 = (k0 - dx * (desc["lidx"] % c2.DY)) % period
        yd_i, yd_q = derotate(desc, y_i, y_q, derotation_offset(self.cfg, desc))
        l_i, l_q = least_squares(yd_i, yd_q, sign)
        own = None
        own_ls = (l_i.copy(), l_q.copy())
        if pilot_grid is not None:
            at = pilot_grid["at"]
            period = pilot_grid["period"]
            g0 = pilot_grid["g0"]
            own = pilot_grid["g0_own"]
            l_i[at] = pilot_grid["l_i"][at]
            l_q[at] = pilot_grid["l_q"][at]
        if fclass is None:
            fclass = filter_class(self.cfg)
        if desc["flush"]:
            self.first_report = None
            self.kept = None
            self.reported = []
        out = self.interpolate(desc, yd_i, yd_q, l_i, l_q, cls, period, g0, fclass, own,
                               held, own_ls)
        out = self._held(desc, held, held_distance, held_turn, sign, out, zone is not None)
        return self._near_zero(out, zone)

    def _erase(self, out, cell):
        out["nvar"][cell] = 0
        out["nvar_exp"][cell] = 0
        if cell not in out["erased"]:
            out["erased"].append(cell)

    def _near_zero(self, out, zone):
        """The data cells of the zone near 0 Hz, abs(2048 (k - k_h) + delta) < 2048 z, erased
        where the DC loop of the front end runs."""
        if zone is None:
            return out
        width, carrier, distance = zone
        k0 = self.cfg["window_start"] - c2.SPAN_MARGIN
        for offset in range(-width, width + 1):
            if abs(2048 * offset + distance) >= 2048 * width:
                continue
            cell = (carrier + offset - k0 + (1 << 19)) % (1 << 20) - (1 << 19)
            if 0 <= cell < c2.SPAN_CELLS and int(out["cls"][cell]) == c2.CLS_DATA:
                self._erase(out, cell)
        return out

    def _correction(self, desc):
        """C, the DC of the kept report carried to this symbol's held data cell."""
        kept = self.kept
        steps = (desc["seq"] - kept["seq"]) & 0xFFFF
        phi = (kept["cpe"] - desc.get("cpe", 0) - kept["centre"] + kept["half"]
               - ((steps * kept["turn"] + 2) >> 2)) % (1 << 16)
        r_i, r_q = rotate(kept["r"][0], kept["r"][1], phi)
        shift = 14 - (kept["exponent"] - desc["exponent"])
        return (int(sat(rnd(UNSCALE * int(r_i), shift), 18)),
                int(sat(rnd(UNSCALE * int(r_q), shift), 18)))

    def _held(self, desc, held, distance, turn, sign, out, zoned=False):
        """Report sent for the held pilot and the data cells beside 0 Hz.

        Only a symbol whose own scattered pilot lies on the held carrier reports. The data
        cell on the held carrier is corrected by the DC of the last report, aligned to the
        symbol's exponent, or erased while there is none or an entry may have applied since.
        At a fractional offset the data cell on the other side of 0 Hz is erased until the
        first three entries have applied. In a symbol with a zone (zoned), the held carrier
        lies inside it, so its data cell is left to the zone's erasure.
        """
        out["erased"] = []
        out["corrected"] = None
        if held is None:
            return out
        dx = c2.dx_of(desc["gi128"])
        carrier = held + self.cfg["window_start"] - c2.SPAN_MARGIN
        if (carrier - dx * (desc["lidx"] % c2.DY)) % (c2.DY * dx):
            out["dc_report"] = None

        # the held data cell, corrected by the kept report while no entry can have applied
        kept = self.kept
        if int(out["cls"][held]) == c2.CLS_DATA and not zoned:
            lead = REPORT_LEAD[bool(self.cfg.get("est_2d"))]
            current = False
            if kept is not None:
                age = (desc["seq"] - kept["seq"]) & 0xFFFF
                current = age < lead
                if current and kept["earliest"] is not None:
                    current = ((kept["earliest"] + lead - kept["seq"]) & 0xFFFF) > age
            if current and kept["cell"] == held and \
                    abs(kept["exponent"] - desc["exponent"]) <= MAX_EXP_STEP:
                c_i, c_q = self._correction(desc)
                out["i"][held] = int(sat(int(out["i"][held]) - c_i, 18))
                out["q"][held] = int(sat(int(out["q"][held]) - c_q, 18))
                value = min(NVAR_MAX, 2 * int(out["value"][held]))
                mant, expo = self._nvar_fields([value])
                out["nvar"][held] = mant[0]
                out["nvar_exp"][held] = expo[0]
                out["corrected"] = (c_i, c_q)
            else:
                self._erase(out, held)

        # the other side of 0 Hz from 1/128 carrier off, where the loop cannot flip it
        span = ERASE_SYMBOLS[bool(self.cfg.get("est_2d"))]
        if abs(distance) >= ERASE_DISTANCE and (
                self.first_report is None
                or ((desc["seq"] - self.first_report) & 0xFFFF) < span):
            cell = held - 1 if distance > 0 else held + 1
            if 0 <= cell < c2.SPAN_CELLS and int(out["cls"][cell]) == c2.CLS_DATA:
                self._erase(out, cell)

        report = out["dc_report"]
        if report is not None:
            seq = desc["seq"] & 0xFFFF
            if self.first_report is None:
                self.first_report = seq
            # the earliest report less than a lead before, whose entry may apply after it
            lead = REPORT_LEAD[bool(self.cfg.get("est_2d"))]
            within = [rho for rho in self.reported if 0 < ((seq - rho) & 0xFFFF) < lead]
            earliest = max(within, key=lambda rho: (seq - rho) & 0xFFFF) if within else None
            self.reported = (self.reported + [seq])[-lead:]
            self.kept = {"r": (int(sat(report[0] - report[2], 18)),
                               int(sat(report[1] - report[3], 18))),
                         "seq": seq, "earliest": earliest,
                         # the NCO offset's step, without the centre carrier's
                         "turn": (turn + CENTRE_STEP[bool(desc["gi128"])]
                                  * (self.cfg["window_start"] + c2.KL1 // 2))
                         % (1 << TURN_BITS),
                         "cpe": desc.get("cpe", 0), "exponent": desc["exponent"],
                         "cell": held, "centre": out["held_centre"],
                         "half": HALF_TURN if int(sign[held]) == 1 else 0}
        return out

    def interpolate(self, desc, yd_i, yd_q, l_i, l_q, cls, period, g0, fclass, own=None,
                    held=None, own_ls=None):
        """Estimate, noise and grid of one derotated data symbol.

        yd_i, yd_q: the derotated cells, l_i, l_q: the pilot values over the span, read at
        the grid points (s + g0) mod period = 0, at the edge pilots and at the continual
        pilots off the grid. period is Dx·Dy in frequency-only mode. In two-dimensional
        mode period is Dx, the grid points carry the time-interpolated values, own is
        the grid phase of the symbol's own pilots on Dx·Dy and own_ls the symbol's own
        least-squares values, which its continual pilots on the grid read.
        """
        cfg = self.cfg
        s = np.arange(c2.SPAN_CELLS)
        exponent = desc["exponent"]
        dx = c2.dx_of(desc["gi128"])
        tau = (c2.guard_len(desc["gi128"]) // 8) * (4 - fclass)
        if own is not None:
            tau *= 4
        k0 = cfg["window_start"] - c2.SPAN_MARGIN
        k = k0 + s
        live, edge_carriers = live_cells(cfg, k)
        grid_phase = (s + g0) % period
        continual = (np.asarray(cls) == c2.CLS_CP) & live
        # at P = Dx a continual pilot on the grid is replaced and taken as one off the grid
        grid_cp = continual & (grid_phase == 0) if own is not None else np.zeros_like(live)
        # and one in a margin is replaced and excluded the same way, by its block position
        margin_cp = np.zeros_like(live)
        if own is not None:
            margin_cp = ((np.asarray(cls) == c2.CLS_MARGIN) & live & (grid_phase == 0)
                         & np.isin(k % c2.KL1, c2.CP_INDEX) & ~np.isin(k, list(edge_carriers)))
        forced_cp = grid_cp | margin_cp
        if own_ls is None:
            own_ls = (l_i, l_q)
        edges = np.diff(np.concatenate([[0], live.astype(int), [0]]))
        seg_a = np.where(edges == 1)[0]
        seg_b = np.where(edges == -1)[0] - 1

        h_i = np.zeros(c2.SPAN_CELLS, dtype=np.int64)
        h_q = np.zeros(c2.SPAN_CELLS, dtype=np.int64)
        table = rows()[fclass]
        loo = [table[LOO_FULL], table[LOO_NEAR]]
        if own is None:
            loo_scale = [[leave_one_out_scale(row)] * c2.DY for row in loo]
        else:
            loo_scale = [[leave_one_out_scale_2d(row, j) for j in range(c2.DY)] for row in loo]
        residuals = []
        standing = set()
        spread = [0] * c2.SPAN_CELLS
        near_standing = np.zeros(c2.SPAN_CELLS, dtype=bool)
        grid_i = np.zeros(GRID_VALUES, dtype=np.int64)
        grid_q = np.zeros(GRID_VALUES, dtype=np.int64)
        dc_report = []

        def centre_phase(x):
            return 16 * ((tau * (np.asarray(x, dtype=np.int64) - 1800)) % 4096)

        def pos(n):
            return n * period - g0

        for a, b in zip(seg_a.tolist(), seg_b.tolist()):
            q_f = -(-(a + g0) // period)
            q_l = (b + g0) // period
            edge_a = int(k[a]) in edge_carriers
            edge_b = int(k[b]) in edge_carriers
            has_grid = q_l >= q_f
            inner = np.arange(q_f, q_l + 1)
            pil_i = l_i[pos(inner)] if has_grid else np.zeros(0, dtype=np.int64)
            pil_q = l_q[pos(inner)] if has_grid else np.zeros(0, dtype=np.int64)

            # the held pilot carries the tuner DC and anchors no side
            count = len(inner)
            held_pilot = None
            if held is not None and has_grid and (held + g0) % period == 0 and \
                    q_f <= (held + g0) // period <= q_l:
                held_pilot = (held + g0) // period - q_f
            free_a = edge_a and a != held
            free_b = edge_b and b != held

            # the end pilots as screened feed the anchors and phase steps of their side
            edges = (((l_i[a], l_q[a]), int(pos(q_f)) - a) if free_a and has_grid else None,
                     ((l_i[b], l_q[b]), b - int(pos(q_l))) if free_b and has_grid else None)
            screen_left, screen_right, screen_flags, edge_flags = screen_ends(
                pil_i, pil_q, period, edges)

            # the held pilot and, at P = Dx, the continual pilots on the grid anchor no side
            # and take no part in the phase steps
            excluded = set() if held_pilot is None else {held_pilot}
            if has_grid:
                excluded.update(np.where(forced_cp[pos(inner)])[0].tolist())

            # a flagged edge pilot gives up its anchor to the nearest grid pilot, and an
            # excluded end grid pilot to the next one
            anchor_a = free_a and not edge_flags[0]
            anchor_b = free_b and not edge_flags[1]
            first_pilot = 1 if 0 in excluded else 0
            last_pilot = count - 2 if count - 1 in excluded else count - 1
            grid_left = has_grid and first_pilot < count
            grid_right = has_grid and last_pilot >= 0
            if anchor_a and has_grid and pos(q_f) == a:
                left = (screen_left[0][0], screen_left[1][0])
                left_pos = a
            elif anchor_a:
                left = (l_i[a], l_q[a])
                left_pos = a
            elif grid_left:
                left = (screen_left[0][first_pilot], screen_left[1][first_pilot])
                left_pos = pos(q_f + first_pilot)
            elif free_b:
                left = (l_i[b], l_q[b])
                left_pos = b
            else:
                left = (0, 0)
                left_pos = b
            if anchor_b and has_grid and pos(q_l) == b:
                right = (screen_right[0][-1], screen_right[1][-1])
                right_pos = b
            elif anchor_b:
                right = (l_i[b], l_q[b])
                right_pos = b
            elif grid_right:
                right = (screen_right[0][last_pilot], screen_right[1][last_pilot])
                right_pos = pos(q_f + last_pilot)
            elif free_a:
                right = (l_i[a], l_q[a])
                right_pos = a
            else:
                right = (0, 0)
                right_pos = a

            left_pairs = 0
            if count >= 2:
                theta, left_pairs = phase_step(*screen_left, True, excluded)
                slope_left = theta * slope_scale(period)
                slope_right = phase_step(*screen_right, False, excluded)[0] * \
                    slope_scale(period)
            else:
                slope_left, slope_right = end_slopes(left, right, right_pos - left_pos)

            grid = np.arange(q_f - 8, q_l + 9)
            x = pos(grid)
            seq_i = np.empty(len(grid), dtype=np.int64)
            seq_q = np.empty(len(grid), dtype=np.int64)
            extra = np.zeros(len(grid), dtype=np.int64)
            for idx, n in enumerate(grid.tolist()):
                if n < q_f:
                    seq_i[idx], seq_q[idx] = left
                    dist = abs(int(x[idx]) - left_pos)
                    extra[idx] = (slope_left * dist + (1 << 21)) >> 22
                elif n > q_l:
                    seq_i[idx], seq_q[idx] = right
                    dist = abs(int(x[idx]) - right_pos)
                    extra[idx] = (slope_right * dist + (1 << 21)) >> 22
                else:
                    seq_i[idx], seq_q[idx] = l_i[pos(n)], l_q[pos(n)]
            seq_i, seq_q = rotate(seq_i, seq_q, centre_phase(x) + extra)

            # outlier rule on the continued sequence, before any prediction reads it
            forced = {VIRTUAL + n for n in screen_flags}
            if has_grid:
                forced.update(VIRTUAL + n for n in np.where(forced_cp[pos(inner)])[0].tolist())
            held_index = None if held_pilot is None else held_pilot + VIRTUAL
            if held_index is not None:
                forced.add(held_index)
                entry = (int(seq_i[held_index]), int(seq_q[held_index]))
            levels = {}
            tested = []
            marked = replace_outliers(seq_i, seq_q, len(inner), fclass, forced, levels, tested)
            # no report without a measured slope: a phase-step pair free of the excluded
            # pilots, or two distinct anchors of a short segment
            measured = left_pairs > 0 if count >= 2 else right_pos > left_pos
            # nor when V read an entry after it that the tests replace
            clean = held_index is not None and not {held_index + 1, held_index + 2} & set(tested)
            if clean and measured:
                dc_report.append(entry + (int(seq_i[held_index]), int(seq_q[held_index])))
            standing.update(int(x[j]) for j in marked)

            # span-end prediction replaces the continued virtual points
            predict = period == 48 and fclass == 0 and len(inner) >= PRED_PILOTS
            if predict and a == 0 and not edge_a:
                self._predict(seq_i, seq_q, VIRTUAL, 1, -1)
            if predict and b == c2.SPAN_CELLS - 1 and not edge_b:
                self._predict(seq_i, seq_q, len(grid) - 1 - VIRTUAL, -1, +1)

            cells = np.arange(a, b + 1)
            q = (cells + g0) // period
            d = (cells + g0) % period
            f = d * PHASES // period
            first = q - 7 - (q_f - 8)
            tap_idx = first[:, None] + np.arange(TAPS)[None, :]
            taps_i = seq_i[tap_idx]
            taps_q = seq_q[tap_idx]
            flip = f > 48
            coef = table[np.where(flip, PHASES - f, f)]
            coef = np.where(flip[:, None], coef[:, ::-1], coef)
            e_i = sat(rnd(np.sum(coef * taps_i, axis=1), 14), 18)
            e_q = sat(rnd(np.sum(coef * taps_q, axis=1), 14), 18)
            r_i, r_q = rotate(e_i, e_q, -centre_phase(cells))
            h_i[cells] = r_i
            h_q[cells] = r_q

            # spread of the entries that stand out into the cells off the grid, on the
            # Dx·Dy grid only
            window_marked = np.isin(tap_idx, marked if period == dx * c2.DY else [])
            hit = window_marked.any(axis=1) & (d != 0)
            near_standing[cells[hit]] = True
            for row in np.where(hit)[0].tolist():
                taps = [t for t in range(TAPS) if int(tap_idx[row, t]) in levels]
                largest = max(abs(int(coef[row, t])) for t in taps)
                lam = max(levels[int(tap_idx[row, t])] for t in taps)
                spread[int(cells[row])] = spread_term(largest, lam)

            # grid residuals, the smaller of the two leave-one-out rows
            on_grid = np.where(d == 0)[0]
            if own is None:
                comb = np.zeros(len(on_grid), dtype=np.int64)
            else:
                comb = ((cells[on_grid] + own) % (c2.DY * dx)) // dx
            for row, scales in zip(loo, loo_scale):
                u_i = sat(rnd(taps_i[on_grid] @ row, 14), 18)
                u_q = sat(rnd(taps_q[on_grid] @ row, 14), 18)
                diff_i = taps_i[on_grid, CENTRE] - u_i
                diff_q = taps_q[on_grid, CENTRE] - u_q
                energy = [min(NVAR_MAX, ((int(a) * int(a) + int(b) * int(b)) * scales[j]
                                         + (1 << 15)) >> 16)
                          for a, b, j in zip(diff_i, diff_q, comb.tolist())]
                if row is loo[0]:
                    grid_energy = energy
                else:
                    grid_energy = [min(a, b) for a, b in zip(grid_energy, energy)]
            # a window past a span end of the segment gives no residual
            low = RESIDUAL_FIRST * period if a == 0 else 0
            high = c2.SPAN_CELLS - 1 - (RESIDUAL_LAST * period if b == c2.SPAN_CELLS - 1 else 0)
            others = np.delete(window_marked[on_grid], CENTRE, axis=1).any(axis=1).tolist()
            kept = [(sp, e) for sp, e, spread_in in zip(cells[on_grid].tolist(), grid_energy,
                                                        others)
                    if low <= sp <= high and not spread_in and not grid_cp[sp]]
            residuals.extend(kept)

            # grid values for the CIR slot, the symbol's own pilots on Dx·Dy only
            if has_grid and own is None:
                slots = inner - (q_f - 8)
                grid_i[inner] = seq_i[slots]
                grid_q[inner] = seq_q[slots]
            elif has_grid:
                mine = inner[(pos(inner) + own) % (c2.DY * dx) == 0]
                index = (pos(mine) + own) // (c2.DY * dx)
                grid_i[index] = seq_i[mine - (q_f - 8)]
                grid_q[index] = seq_q[mine - (q_f - 8)]

        # CP residuals off the grid, pilot value against the cell's own estimate
        cp_residuals = []
        cp_l_i = np.where(grid_cp, own_ls[0], l_i)
        cp_l_q = np.where(grid_cp, own_ls[1], l_q)
        cp_cells = continual & ((grid_phase != 0) | grid_cp) & ~near_standing
        for sp in np.where(cp_cells)[0].tolist():
            di = int(cp_l_i[sp]) - int(h_i[sp])
            dq = int(cp_l_q[sp]) - int(h_q[sp])
            cp_residuals.append((sp, min(NVAR_MAX, ((di * di + dq * dq) * CP_NOISE_SCALE
                                                    + (1 << 15)) >> 16)))
        residuals = self._limit(residuals, cp_residuals, exponent, period == dx * c2.DY,
                                standing)

        # an off-grid continual pilot leaves the mean of its estimate and its own value
        off_grid_cp = np.where(continual & ((grid_phase != 0) | grid_cp))[0]
        h_i[off_grid_cp] = rnd(h_i[off_grid_cp] + cp_l_i[off_grid_cp], 1)
        h_q[off_grid_cp] = rnd(h_q[off_grid_cp] + cp_l_q[off_grid_cp], 1)

        # each cell reads its group as the symbol started and the global state so far
        global_read, group_read = self._update(residuals, exponent)
        value = []
        for sp in range(c2.SPAN_CELLS):
            g = sp // GROUP_CELLS
            found = [v for v in (group_read[g], global_read[g]) if v is not None]
            value.append(min(NVAR_MAX, max(1, max(found)) + spread[sp]) if found else 0)
        nvar, nvar_exp = self._nvar_fields(value)

        return {"i": yd_i.copy(), "q": yd_q.copy(), "h_i": h_i, "h_q": h_q, "nvar": nvar,
                "nvar_exp": nvar_exp, "value": value, "cls": np.asarray(cls), "grid_i": grid_i,
                "grid_q": grid_q, "dc_report": dc_report[0] if dc_report else None,
                "held_centre": None if held is None else int(centre_phase(held))}
