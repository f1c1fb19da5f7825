#!/usr/bin/env python3
# =============================================================================
# fft_model.py : bit-true model of the FFT engine datapath
# =============================================================================
"""Bit-true model of the 4096-point block-floating radix-4 transform.

Written from the datapath section of the FFT engine. Used as a module by the
unit-test checks, or run alone to print the SQNR of a random transform.
"""
import math

import numpy as np

N = 4096
STAGES = 6
TW_BITS = 17
LEFT_MAX = 7
EXP_OFFSET = 9
STAGE_LIMIT = 23170
LAST_LIMIT = 32767
OUTPUT_LIMIT = 131069
CIR_N = 1024
CIR_STAGES = 5
CIR_EXP_OFFSET = 7


def round_half_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


def twiddle(exponent):
    """W^e = exp(-j 2 pi e / N) quantized to 18 bits, one at 2^17."""
    angle = 2.0 * math.pi * exponent / N
    real = round_half_away((1 << TW_BITS) * math.cos(angle))
    imag = -round_half_away((1 << TW_BITS) * math.sin(angle))
    clamp = (1 << TW_BITS) - 1
    return max(-clamp, min(clamp, real)), max(-clamp, min(clamp, imag))


def stage_shift(peak, last):
    limit = LAST_LIMIT if last else STAGE_LIMIT
    for shift in range(3):
        if peak <= limit << shift:
            return shift
    return 3


def left_shift_of(peak):
    left = 0
    while left < LEFT_MAX and peak << (left + 1) <= STAGE_LIMIT:
        left += 1
    return left


def round_shift(value, shift):
    """Right shift with round half to even."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1)) - 1 + ((value >> shift) & 1)) >> shift


def digit_reverse(index):
    out = 0
    for _ in range(STAGES):
        out = (out << 2) | (index & 3)
        index >>= 2
    return out


def run_stages(data_r, data_i, first_stage):
    """Stages first_stage to 5 on len(data_r) positions whose higher digits are 0."""
    size = len(data_r)
    peak = max(max(abs(v) for v in data_r), max(abs(v) for v in data_i))
    table = [twiddle(e) for e in range(N)]
    shifts = []
    left = left_shift_of(peak)
    for stage in range(first_stage, STAGES):
        shift = stage_shift(peak, stage == STAGES - 1)
        shifts.append(shift)
        gain = left if stage == first_stage else 0
        quarter = 4 ** (STAGES - 1 - stage)
        out_r = [0] * size
        out_i = [0] * size
        peak = 0
        for base in range(size):
            if (base // quarter) % 4:
                continue
            j = base % quarter
            br = [data_r[base + p * quarter] << gain for p in range(4)]
            bi = [data_i[base + p * quarter] << gain for p in range(4)]
            yr = [br[0] + br[1] + br[2] + br[3],
                  br[0] + bi[1] - br[2] - bi[3],
                  br[0] - br[1] + br[2] - br[3],
                  br[0] - bi[1] - br[2] + bi[3]]
            yi = [bi[0] + bi[1] + bi[2] + bi[3],
                  bi[0] - br[1] - bi[2] + br[3],
                  bi[0] - bi[1] + bi[2] - bi[3],
                  bi[0] + br[1] - bi[2] - br[3]]
            for q in range(4):
                exponent = (j * q * 4 ** stage) % N
                if exponent == 0:
                    zr = round_shift(yr[q], shift)
                    zi = round_shift(yi[q], shift)
                else:
                    wr, wi = table[exponent]
                    zr = round_shift(yr[q] * wr - yi[q] * wi, TW_BITS + shift)
                    zi = round_shift(yr[q] * wi + yi[q] * wr, TW_BITS + shift)
                assert abs(zr) <= OUTPUT_LIMIT and abs(zi) <= OUTPUT_LIMIT
                out_r[base + q * quarter] = zr
                out_i[base + q * quarter] = zi
                peak = max(peak, abs(zr), abs(zi))
        data_r, data_i = out_r, out_i
    return data_r, data_i, LEFT_MAX - left + sum(shifts), shifts


def transform(sample_i, sample_q):
    """Returns (mantissa_i, mantissa_q, exponent, shifts), in bin order."""
    data_r, data_i, exponent, shifts = run_stages([int(v) << 2 for v in sample_i],
                                                  [int(v) << 2 for v in sample_q], 0)
    mant_i = [data_r[digit_reverse(m)] for m in range(N)]
    mant_q = [data_i[digit_reverse(m)] for m in range(N)]
    return mant_i, mant_q, exponent, shifts


def cir_digit_reverse(index):
    out = 0
    for _ in range(CIR_STAGES):
        out = (out << 2) | (index & 3)
        index >>= 2
    return out


def cir_transform(grid_i, grid_q):
    """Inverse 1024-point transform of a grid, returns (cir_i, cir_q, exponent, shifts).

    The parts are exchanged on the way in and out, and stages 1 to 5 run on
    positions 0 to 1023.
    """
    data_r, data_i, exponent, shifts = run_stages([int(v) for v in grid_q],
                                                  [int(v) for v in grid_i], 1)
    cir_i = [data_i[cir_digit_reverse(m)] for m in range(CIR_N)]
    cir_q = [data_r[cir_digit_reverse(m)] for m in range(CIR_N)]
    return cir_i, cir_q, exponent, shifts


def sqnr_db(sample_i, sample_q, mant_i, mant_q, exponent):
    ref = np.fft.fft(np.asarray(sample_i, float) + 1j * np.asarray(sample_q, float))
    got = (np.asarray(mant_i, float) + 1j * np.asarray(mant_q, float)) * 2.0 ** (exponent - EXP_OFFSET)
    err = got - ref
    return 10 * np.log10(np.sum(np.abs(ref) ** 2) / np.sum(np.abs(err) ** 2))


if __name__ == "__main__":
    rng = np.random.default_rng(1)
    for scale in (30000, 8000, 500, 20):
        si = np.clip(np.round(rng.normal(0, scale / 4, N)), -32768, 32767).astype(int)
        sq = np.clip(np.round(rng.normal(0, scale / 4, N)), -32768, 32767).astype(int)
        mi, mq, exp, shifts = transform(si, sq)
        print("scale %5d shifts %s exponent %2d sqnr %.1f dB"
              % (scale, shifts, exp, sqnr_db(si, sq, mi, mq, exp)))
    tone = [int(round(30000 * math.cos(2 * math.pi * 7 * n / N))) for n in range(N)]
    mi, mq, exp, shifts = transform(tone, [0] * N)
    print("tone shifts %s exponent %d sqnr %.1f dB"
          % (shifts, exp, sqnr_db(tone, [0] * N, mi, mq, exp)))
