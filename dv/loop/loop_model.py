#!/usr/bin/env python3
# =============================================================================
# loop_model.py : bit-true CPE model and dump checker
# =============================================================================
"""Bit-true model of the common phase error, written from the tracking loop's
datapath section, and the checker of the unit testbench's dump.

Usage: python3 loop_model.py loop_dump.txt [--bound MTURNS] [--kinds K,K]
"""
import argparse
import math
import sys

CP_SLOTS = 32
REJECT_RATIO = 4
SPAN_HALF = 1800
HALF_DISTANCE = 1704
CENTROID_SHIFT = 10
RAMP_SHIFT = 16
ANGLE_W = 22
PHASE_W = 16
ROTATIONS = 18
NORM_MSB = 22
ATAN = [round(math.atan(2.0 ** -i) / (2 * math.pi) * 2 ** ANGLE_W) for i in range(ROTATIONS)]
WORK_LIMIT = 1 << 25
SUM_LIMIT = 1 << 23


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
def kept_sums(beats, reject=True):
    """Phasor sums of the kept pilots of (i, q, sign, span) beats: whole, lower and upper
    half of the span, and whether both halves kept a pilot."""
    stored = beats[:CP_SLOTS]
    count = len(stored)
    powers = [i * i + q * q for i, q, _, _ in stored]
    total = sum(powers)
    sums = {"all": [0, 0], True: [0, 0], False: [0, 0]}
    kept = {True: False, False: False}
    for (i, q, sign, span), power in zip(stored, powers):
        if not reject or (count + REJECT_RATIO - 1) * power <= REJECT_RATIO * total:
            value = (-i, -q) if sign else (i, q)
            low = span < SPAN_HALF
            for key in ("all", low):
                sums[key][0] += value[0]
                sums[key][1] += value[1]
            kept[low] = True
    assert all(-SUM_LIMIT <= v < SUM_LIMIT for pair in sums.values() for v in pair)
    return sums, kept[True] and kept[False]


def wrap16(value):
    value %= 1 << PHASE_W
    return value - (1 << PHASE_W) if value >= 1 << (PHASE_W - 1) else value


def centroid_gain(spans):
    """2^16 times the centroid of the beats' bins over the nominal half distance."""
    spans = spans[:CP_SLOTS]
    if not spans:
        return 0
    count = len(spans)
    reciprocal = ((1 << 26) + HALF_DISTANCE * count // 2) // (HALF_DISTANCE * count)
    bins = sum(span - SPAN_HALF for span in spans)
    gain = (bins * reciprocal + (1 << (CENTROID_SHIFT - 1))) >> CENTROID_SHIFT
    return wrap(gain, 18)


def wrap(value, bits):
    value %= 1 << bits
    return value - (1 << bits) if value >= 1 << (bits - 1) else value


def ramp(slope, gain):
    """Phase of the slope's ramp at the centroid."""
    return wrap16((slope * gain + (1 << (RAMP_SHIFT - 1))) >> RAMP_SHIFT)


def arctangent(x, y):
    """Normalized vectoring CORDIC, turns * 2^16 as a signed value."""
    angle = 0
    if x < 0:
        x, y, angle = -x, -y, 1 << (ANGLE_W - 1)
    magnitude = x | abs(y)
    if magnitude == 0:
        return 0
    shift = NORM_MSB - (magnitude.bit_length() - 1)
    x <<= shift
    y <<= shift
    for i in range(ROTATIONS):
        if y >= 0:
            x, y, angle = x + (y >> i), y - (x >> i), angle + ATAN[i]
        else:
            x, y, angle = x - (y >> i), y + (x >> i), angle - ATAN[i]
        assert -WORK_LIMIT <= x < WORK_LIMIT and -WORK_LIMIT <= y < WORK_LIMIT
    angle %= 1 << ANGLE_W
    phase = ((angle + (1 << (ANGLE_W - PHASE_W - 1))) >> (ANGLE_W - PHASE_W)) % (1 << PHASE_W)
    return phase - (1 << PHASE_W) if phase >= 1 << (PHASE_W - 1) else phase


def cpe(beats, reject=True, manual=False):
    """CPE of a pass in manual mode or in automatic mode with no slip since the reset."""
    sums, slope_ok = kept_sums(beats, reject)
    whole = arctangent(*sums["all"])
    if manual or not slope_ok:
        return whole
    slope = wrap16(arctangent(*sums[False]) - arctangent(*sums[True]))
    return wrap16(whole - ramp(slope, centroid_gain([beat[3] for beat in beats])))


# -----------------------------------------------------------------------------
# Dump check
# -----------------------------------------------------------------------------
def error_mturns(phase_lsb, true_turns):
    error = phase_lsb / 2.0 ** PHASE_W - true_turns
    error -= round(error)
    return abs(error) * 1000.0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("dump")
    ap.add_argument("--bound", type=float, default=0.2,
                    help="largest allowed CPE error in milliturns")
    opts = ap.parse_args()

    mismatches = 0
    passes = 0
    worst = {}
    unrejected = 0.0
    for line in open(opts.dump):
        fields = line.split()
        if not fields or fields[0] != "pass":
            continue
        kind, true_phase = fields[1], float(fields[2])
        result, count = int(fields[4]), int(fields[5])
        numbers = [int(v) for v in fields[6:]]
        beats = [tuple(numbers[4 * n:4 * n + 4]) for n in range(count)]
        expected = cpe(beats)
        passes += 1
        if result != expected:
            mismatches += 1
            if mismatches <= 10:
                print("FAIL pass %d (%s, %d pilots): CPE %d, model %d"
                      % (passes - 1, kind, count, result, expected))
        if true_phase >= 0.0:
            worst[kind] = max(worst.get(kind, 0.0), error_mturns(expected, true_phase))
            if kind == "ingress":
                unrejected = max(unrejected, error_mturns(cpe(beats, False), true_phase))

    measured = max(worst.values()) if worst else None
    for kind in sorted(worst):
        print("error %-8s %.4f mturns" % (kind, worst[kind]))
    if measured is not None:
        print("FIGURE loop_cpe_error_mturns %.4f" % measured)
    if "ingress" in worst:
        print("FIGURE loop_cpe_error_without_rejection_mturns %.1f" % unrejected)
    print("passes %d, mismatches %d" % (passes, mismatches))
    failed = passes == 0 or mismatches > 0
    if measured is not None and measured > opts.bound:
        print("FAIL CPE error %.4f mturns above the bound %.4f" % (measured, opts.bound))
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
