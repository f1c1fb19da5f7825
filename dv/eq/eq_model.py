#!/usr/bin/env python3
# =============================================================================
# eq_model.py : bit-true equalizer model and dump checker
# =============================================================================
"""Bit-true model of the equalizer datapath, written from its datapath
section, and the checker of the unit testbench's dump.

Usage: python3 eq_model.py eq_dump.txt
"""
import math
import sys

RECIP_FRAC = 17
SEED_ENTRIES = 64
DB_SCALE = 3083
DB_FRAC = 14


def seed_table():
    return [int(math.floor((1 << RECIP_FRAC) / (1.0 + (n + 0.5) / SEED_ENTRIES) + 0.5))
            for n in range(SEED_ENTRIES)]


def log_table():
    return [int(math.floor(64 * math.log2(1.0 + n / 64) + 0.5)) for n in range(64)]


SEED = seed_table()
LOG = log_table()


def fraction6(value, msb):
    """Six bits after the leading one, zero-filled below bit 0."""
    if msb >= 6:
        return (value >> (msb - 6)) & 63
    return (value << (6 - msb)) & 63


def log64(value):
    msb = value.bit_length() - 1
    return 64 * msb + LOG[fraction6(value, msb)]


def round_shift(value, shift):
    """value / 2^shift, half away from zero."""
    half = (1 << shift) >> 1
    mag = (abs(value) + half) >> shift
    return -mag if value < 0 else mag


def sat16(value):
    return max(-32768, min(32767, value))


def weight(power, nvar, nvar_exp):
    if power == 0 or nvar == 0:
        return 0
    ratio = log64(power) - log64(nvar) - 64 * nvar_exp
    raw = (ratio * DB_SCALE + (1 << (DB_FRAC - 1))) >> DB_FRAC
    return max(0, min(255, raw))


def reciprocal(power):
    """Returns (r, msb) with 1/power ~= r * 2^-(17 + msb)."""
    msb = power.bit_length() - 1
    mant = ((power << (35 - msb)) >> 18) & ((1 << 18) - 1)
    seed = SEED[(mant >> 11) & 63]
    check = mant * seed
    corr = (((1 << 35) - check + (1 << 16)) >> 17) & ((1 << 18) - 1)
    recip = ((seed * corr + (1 << 16)) >> 17) & ((1 << 18) - 1)
    return recip, msb


def equalize(y_i, y_q, h_i, h_q, nvar, nvar_exp, preamble, exponent):
    if preamble:
        return sat16(round_shift(y_i, 2)), sat16(round_shift(y_q, 2)), exponent
    power = h_i * h_i + h_q * h_q
    if power == 0:
        return 0, 0, 0
    cross_i = y_i * h_i + y_q * h_q
    cross_q = y_q * h_i - y_i * h_q
    recip, msb = reciprocal(power)
    shift = msb + RECIP_FRAC - 11
    return (sat16(round_shift(cross_i * recip, shift)), sat16(round_shift(cross_q * recip, shift)),
            weight(power, nvar, nvar_exp))


def main():
    path = sys.argv[1] if len(sys.argv) > 1 else "eq_dump.txt"
    segments = [([], [])]
    for line in open(path):
        f = line.split()
        if not f:
            continue
        if f[0] == "IN":
            segments[-1][0].append([int(v) for v in f[1:]])
        elif f[0] == "OUT":
            segments[-1][1].append([int(v) for v in f[1:]])
        elif f[0] == "RESET":
            segments.append(([], []))
    inputs, outputs = [], []
    for n, (seg_in, seg_out) in enumerate(segments):
        last = n == len(segments) - 1
        if len(seg_out) > len(seg_in) or (last and len(seg_out) != len(seg_in)):
            print("FAIL eq model: %d inputs, %d outputs" % (len(seg_in), len(seg_out)))
            return 1
        inputs += seg_in[:len(seg_out)]
        outputs += seg_out
    if not inputs:
        print("FAIL eq model: no cells")
        return 1
    errors = 0
    err_pow = sig_pow = 0.0
    worst = 0.0
    weights_seen = set()
    unmeasured = 0
    erased = 0
    for n, (cin, cout) in enumerate(zip(inputs, outputs)):
        y_i, y_q, h_i, h_q, nvar, nvar_exp, preamble, exponent, span = cin
        o_i, o_q, o_w, o_span, o_erased = cout
        e_i, e_q, e_w = equalize(y_i, y_q, h_i, h_q, nvar, nvar_exp, preamble, exponent)
        # a cell without a noise value is an erasure, a preamble cell never
        e_erased = int(not preamble and nvar == 0)
        if (o_i, o_q, o_w, o_span, o_erased) != (e_i, e_q, e_w, span, e_erased):
            errors += 1
            if errors <= 10:
                print("FAIL eq cell %d: got %d %d w%d span %d erased %d, model %d %d w%d span %d "
                      "erased %d" % (n, o_i, o_q, o_w, o_span, o_erased, e_i, e_q, e_w, span,
                                     e_erased))
        power = h_i * h_i + h_q * h_q
        if not preamble and power and nvar == 0:
            unmeasured += 1
        erased += o_erased
        if not preamble and power:
            weights_seen.add(o_w)
            z = complex(y_i, y_q) * complex(h_i, -h_q) / power * 2048.0
            if abs(z.real) < 32000 and abs(z.imag) < 32000 and abs(z) > 256:
                err = abs(complex(o_i, o_q) - z) ** 2
                err_pow += err
                sig_pow += abs(z) ** 2
                worst = max(worst, err / abs(z) ** 2)
    print("model compared %d cells, %d mismatches" % (len(inputs), errors))
    if sig_pow > 0:
        print("FIGURE eq_recip_error_db %.1f" % (10 * math.log10(err_pow / sig_pow)))
        print("FIGURE eq_recip_worst_cell_db %.1f" % (10 * math.log10(max(worst, 1e-30))))
    print("FIGURE eq_weight_codes_seen %d" % len(weights_seen))
    print("FIGURE eq_unmeasured_noise_cells %d" % unmeasured)
    print("FIGURE eq_erased_cells %d" % erased)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
