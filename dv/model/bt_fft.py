# =============================================================================
# bt_fft.py : bit-true FFT engine
# =============================================================================

import numpy as np

from . import c2

STAGES = 6
TWIDDLE_BITS = 17
TWIDDLE_ONE = 1 << TWIDDLE_BITS
EXPONENT_OFFSET = 9      # DFT = mantissa * 2^(E - 9)


# -----------------------------------------------------------------------------
# Twiddles
# -----------------------------------------------------------------------------
def _round_away(x):
    return np.sign(x) * np.floor(np.abs(x) + 0.5)


def twiddles():
    """(w_r, w_i) for e = 0..4095, 18-bit, 1.0 at 2^17, magnitude at most 2^17 - 1."""
    e = np.arange(c2.FFT_N)
    ang = 2 * np.pi * e / c2.FFT_N
    wr = np.clip(_round_away(TWIDDLE_ONE * np.cos(ang)), -(TWIDDLE_ONE - 1), TWIDDLE_ONE - 1)
    wi = -np.clip(_round_away(TWIDDLE_ONE * np.sin(ang)), -(TWIDDLE_ONE - 1), TWIDDLE_ONE - 1)
    return wr.astype(np.int64), wi.astype(np.int64)


_WR, _WI = twiddles()


def digit_reverse(r):
    r = np.asarray(r, dtype=np.int64)
    out = np.zeros_like(r)
    for digit in range(STAGES):
        out = out * 4 + ((r >> (2 * digit)) & 3)
    return out


_DIGIT_REV = digit_reverse(np.arange(c2.FFT_N))


# -----------------------------------------------------------------------------
# Transform
# -----------------------------------------------------------------------------
PEAK_LIMIT = (23170, 23170, 23170, 23170, 23170, 32767)
MAX_SHIFT = 3
MAX_LEFT = 7
OUTPUT_LIMIT = 131069


def _right_shift(peak, stage):
    """Smallest s in 0..3 with peak <= T_t * 2^s, else 3."""
    for shift in range(MAX_SHIFT + 1):
        if peak <= PEAK_LIMIT[stage] << shift:
            return shift
    return MAX_SHIFT


def _left_shift(peak):
    """Largest L in 0..7 with peak * 2^L <= 23,170."""
    left = 0
    while left < MAX_LEFT and peak << (left + 1) <= PEAK_LIMIT[0]:
        left += 1
    return left


def round_even(a, k):
    """R_k: divide by 2^k and round half to even."""
    if k == 0:
        return a
    return (a + (1 << (k - 1)) - 1 + ((a >> k) & 1)) >> k


def transform(i16, q16):
    """Forward 4096-point transform of signed 16-bit I/Q in time order.

    Returns (I, Q, E, shifts): 18-bit mantissas in bin order m = 0..4095, the
    block exponent and the per-stage right shifts with the input left shift.
    """
    re = 4 * np.asarray(i16, dtype=np.int64)
    im = 4 * np.asarray(q16, dtype=np.int64)
    shifts = []
    left = 0
    for t in range(STAGES):
        peak = int(max(np.max(np.abs(re)), np.max(np.abs(im))))
        shift = _right_shift(peak, t)
        shifts.append(shift)
        if t == 0 and shift == 0:
            left = _left_shift(peak)
            re = re << left
            im = im << left
        quarter = 4 ** (STAGES - 1 - t)
        groups = c2.FFT_N // (4 * quarter)
        br = re.reshape(groups, 4, quarter)
        bi = im.reshape(groups, 4, quarter)
        b0r, b1r, b2r, b3r = (br[:, p, :] for p in range(4))
        b0i, b1i, b2i, b3i = (bi[:, p, :] for p in range(4))

        # radix-4 butterfly, -j*(x+jy) = y - jx
        yr = [b0r + b1r + b2r + b3r,
              b0r + b1i - b2r - b3i,
              b0r - b1r + b2r - b3r,
              b0r - b1i - b2r + b3i]
        yi = [b0i + b1i + b2i + b3i,
              b0i - b1r - b2i + b3r,
              b0i - b1i + b2i - b3i,
              b0i + b1r - b2i - b3r]

        # twiddle and one rounding per output
        jj = np.arange(quarter)
        out_r = np.empty_like(br)
        out_i = np.empty_like(bi)
        for q in range(4):
            e = (jj * q * 4 ** t) % c2.FFT_N
            wr = _WR[e]
            wi = _WI[e]
            zr = round_even(yr[q] * wr - yi[q] * wi, TWIDDLE_BITS + shift)
            zi = round_even(yr[q] * wi + yi[q] * wr, TWIDDLE_BITS + shift)
            skip = e == 0
            zr[:, skip] = round_even(yr[q][:, skip], shift)
            zi[:, skip] = round_even(yi[q][:, skip], shift)
            out_r[:, q, :] = zr
            out_i[:, q, :] = zi
        re = out_r.reshape(-1)
        im = out_i.reshape(-1)
        if max(np.max(np.abs(re)), np.max(np.abs(im))) > OUTPUT_LIMIT:
            raise ArithmeticError("FFT stage %d output beyond %d" % (t, OUTPUT_LIMIT))

    exponent = 7 - left + sum(shifts)
    bins_r = np.empty_like(re)
    bins_i = np.empty_like(im)
    bins_r[_DIGIT_REV] = re
    bins_i[_DIGIT_REV] = im
    return bins_r, bins_i, exponent, {"right": shifts, "left": left}


def to_float(mant_r, mant_i, exponent):
    return (mant_r + 1j * mant_i) * 2.0 ** (exponent - EXPONENT_OFFSET)


def span(mant_r, mant_i):
    """Drained cells: span index s is bin (s - 1800) mod 4096."""
    bins = c2.span_bins()
    return mant_r[bins], mant_i[bins]
