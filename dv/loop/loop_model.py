#!/usr/bin/env python3
# =============================================================================
# loop_model.py : bit-true CPE model and dump checker
# =============================================================================
"""Bit-true model of the common phase error, written from the tracking loop's
datapath section, and the checker of the unit testbench's dump.

Usage: python3 loop_model.py loop_dump.txt [--bound MTURNS] [--twin-bound UNITS]
"""
import argparse
import math
import sys

CP_SLOTS = 32
REJECT_RATIO = 4
CHANGE_SHIFT = 18
CLOSE_FACTOR = 4
APART_SHARE = 4
SPAN_HALF = 1800
RAMP_GAIN = 39383
SLIP_UNIT = 27264
PILOT_ANGLE_W = 14
PILOT_PHASE_W = 10
PILOT_NORM_MSB = 17
PILOT_ATAN = [2048, 1209, 639, 324, 163, 81, 41, 20, 10, 5]
PAIR_SPACING = 224
RAMP_SHIFT = 26
SCREEN_OFFSETS = (-3, -2, 2, 3)
BAD_LIMIT = 4
LOOSE_LIMIT = 8
TIMING_MAX = 511
ANGLE_W = 22
PHASE_W = 16
ROTATIONS = 18
NORM_MSB = 22
ATAN = [round(math.atan(2.0 ** -i) / (2 * math.pi) * 2 ** ANGLE_W) for i in range(ROTATIONS)]
WORK_LIMIT = 1 << 25
SUM_LIMIT = 1 << 23
PHASE = 1 << PHASE_W
SINE = [round(65536 * math.sin(i * math.pi / 512)) for i in range(257)]


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
def kept_sums(beats, reject=True):
    """Phasor sums of the kept pilots of (i, q, sign, span) beats: whole, lower and upper
    half of the span, whether both halves kept a pilot, and the kept beats."""
    stored = beats[:CP_SLOTS]
    count = len(stored)
    powers = [i * i + q * q for i, q, _, _ in stored]
    total = sum(powers)
    sums = {"all": [0, 0], True: [0, 0], False: [0, 0]}
    kept = {True: False, False: False}
    kept_beats = []
    keep = []
    for (i, q, sign, span), power in zip(stored, powers):
        keep.append(not reject or (count + REJECT_RATIO - 1) * power <= REJECT_RATIO * total)
        if keep[-1]:
            kept_beats.append((i, q, sign, span))
            value = (-i, -q) if sign else (i, q)
            low = span < SPAN_HALF
            for key in ("all", low):
                sums[key][0] += value[0]
                sums[key][1] += value[1]
            kept[low] = True
    assert all(-SUM_LIMIT <= v < SUM_LIMIT for pair in sums.values() for v in pair)
    return sums, kept[True] and kept[False], kept_beats, keep


def wrap16(value):
    value %= 1 << PHASE_W
    return value - (1 << PHASE_W) if value >= 1 << (PHASE_W - 1) else value


def wrap(value, bits):
    value %= 1 << bits
    return value - (1 << bits) if value >= 1 << (bits - 1) else value


def saturate(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def round_away(value, shift):
    magnitude = (abs(value) + (1 << (shift - 1))) >> shift
    return -magnitude if value < 0 else magnitude


def rotate(x_i, x_q, phase):
    """Rotation by turns * 2^16 with the estimator's table and first-order trim."""
    phase %= PHASE
    quadrant, index, residue = phase >> 14, (phase >> 6) & 255, phase & 63
    trim = 25736 * residue
    cosine = SINE[256 - index] - ((trim * SINE[index] + (1 << 27)) >> 28)
    sine = SINE[index] + ((trim * SINE[256 - index] + (1 << 27)) >> 28)
    c, d = [(cosine, sine), (-sine, cosine), (-cosine, -sine), (sine, -cosine)][quadrant]
    return (saturate(round_away(x_i * c - x_q * d, 16), 18),
            saturate(round_away(x_i * d + x_q * c, 16), 18))


def pilot_phase(x, y):
    """Short vectoring CORDIC of one pilot, turns * 2^10."""
    angle = 0
    if x < 0:
        x, y, angle = -x, -y, 1 << (PILOT_ANGLE_W - 1)
    magnitude = x | abs(y)
    if magnitude == 0:
        return 0
    shift = PILOT_NORM_MSB - (magnitude.bit_length() - 1)
    x <<= shift
    y <<= shift
    for i, step in enumerate(PILOT_ATAN):
        if y >= 0:
            x, y, angle = x + (y >> i), y - (x >> i), angle + step
        else:
            x, y, angle = x - (y >> i), y + (x >> i), angle - step
    lift = PILOT_ANGLE_W - PILOT_PHASE_W
    return ((angle + (1 << (lift - 1))) >> lift) % (1 << PILOT_PHASE_W)


def coarse_sums(beats, keep):
    """Coarse sums A and B over adjacent kept (i, q, sign, span) beats."""
    coarse_a = coarse_b = 0
    phases = [pilot_phase(*((-i, -q) if sign else (i, q))) for i, q, sign, _ in beats]
    for j in range(1, len(beats)):
        spacing = beats[j][3] - beats[j - 1][3]
        if 1 <= spacing <= PAIR_SPACING and keep[j] and keep[j - 1]:
            coarse_a += wrap(phases[j] - phases[j - 1], PILOT_PHASE_W) * spacing
            coarse_b += spacing * spacing
    return coarse_a, coarse_b


def ramp_free_cpe(framed, slope, apply, coarse_a=0, coarse_b=0, step_woff=0):
    """CPE of the kept (i, q, sign, span) framed beats, each rotated back by the ramp of
    the framed slope, moved by a turn towards the coarse timing, when apply is set."""
    gap = slope * coarse_b - 4 * coarse_a * SLIP_UNIT + wrap(step_woff, 12) * SLIP_UNIT * coarse_b
    if gap > (coarse_b << 15):
        slope -= 1 << 16
    elif gap < -(coarse_b << 15):
        slope += 1 << 16
    gain = slope * RAMP_GAIN if apply else 0
    total = [0, 0]
    for i, q, sign, span in framed:
        turn = (gain * (span - SPAN_HALF) + (1 << (RAMP_SHIFT - 1))) >> RAMP_SHIFT
        r_i, r_q = rotate(i, q, -turn)
        total[0] += -r_i if sign else r_i
        total[1] += -r_q if sign else r_q
    assert all(-SUM_LIMIT <= v < SUM_LIMIT for v in total)
    return arctangent(*total)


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


def changes_apart(beats, previous):
    """Slots of (i, q, sign, span) beats whose change since the previous pass's beats
    disagrees with that of every neighbour with a change, none when more than n/4
    neighbouring pairs are not close."""
    if not previous:
        return set()
    stored = beats[:CP_SLOTS]
    count = len(stored)

    def value(beat):
        i, q, sign, _ = beat
        return (-i, -q) if sign else (i, q)

    change = []
    for j, beat in enumerate(stored):
        partners = [i for i in (j - 1, j, j + 1)
                    if 0 <= i < min(len(previous), CP_SLOTS) and previous[i][3] == beat[3]]
        if partners:
            (a, b), (c, d) = value(beat), value(previous[partners[0]])
            change.append(((a * c + b * d) >> CHANGE_SHIFT, (b * c - a * d) >> CHANGE_SHIFT))
        else:
            change.append(None)

    def product(j, k):
        (a, b), (c, d) = change[j], change[k]
        return a * c + b * d, abs(b * c - a * d)

    far = 0
    for j in range(1, count):
        if change[j] is not None and change[j - 1] is not None:
            real, imag = product(j, j - 1)
            far += not (real > 0 and CLOSE_FACTOR * imag <= real)
    if APART_SHARE * far > count:
        return set()
    apart = set()
    for j in range(count):
        near = [k for k in (j - 1, j + 1) if 0 <= k < count and change[k] is not None]
        if change[j] is None or not near:
            continue
        if not any(product(j, k)[0] > 0 and product(j, k)[1] <= product(j, k)[0] for k in near):
            apart.add(j)
    return apart


def manual_screen(beats, keep):
    """Slots of (i, q, sign, span) beats of a manual pass left out of the sum, and
    the bad pairs left out of the ramp sums, pair j joining slots j - 1 and j."""
    count = len(beats)
    phases = [pilot_phase(*((-i, -q) if sign else (i, q))) for i, q, sign, _ in beats]
    pairs = {}
    for j in range(1, count):
        spacing = beats[j][3] - beats[j - 1][3]
        if 1 <= spacing <= PAIR_SPACING and keep[j] and keep[j - 1]:
            pairs[j] = (wrap(phases[j] - phases[j - 1], PILOT_PHASE_W), spacing)
    loose = 0
    bad = set()
    for j, (psi, spacing) in pairs.items():
        others = [pairs[j + offset] for offset in SCREEN_OFFSETS if j + offset in pairs]
        apart = [4 * abs(psi * other_spacing - other_psi * spacing)
                 > spacing * other_spacing + 32 * (spacing + other_spacing)
                 for other_psi, other_spacing in others]
        loose += any(apart)
        if len(others) >= 2 and all(apart):
            bad.add(j)
    if len(bad) > BAD_LIMIT or loose > LOOSE_LIMIT:
        return set(), set()
    left_out = set()
    for k in range(count):
        own = [j for j in (k, k + 1) if j in pairs]
        if own and all(j in bad for j in own):
            left_out.add(k)
    return left_out, bad


def manual_cpe(beats, summed, bad_pairs=(), filtered=None):
    """CPE and q_p of the summed (i, q, sign, span) beats after the ramp of their coarse
    timing, the pairs of bad_pairs left out of it and the timing filtered with q_f of the
    previous pass when there is one."""
    phases = [pilot_phase(*((-i, -q) if sign else (i, q))) for i, q, sign, _ in beats]
    coarse_a = coarse_b = 0
    for j in range(1, len(beats)):
        spacing = beats[j][3] - beats[j - 1][3]
        if (1 <= spacing <= PAIR_SPACING and summed[j] and summed[j - 1]
                and j not in bad_pairs):
            coarse_a += wrap(phases[j] - phases[j - 1], PILOT_PHASE_W) * spacing
            coarse_b += spacing * spacing
    timing = 0
    if coarse_b:
        timing = min((512 * abs(coarse_a) + coarse_b) // (2 * coarse_b), TIMING_MAX)
        timing = -timing if coarse_a < 0 else timing
    fine = 16 * timing
    if filtered is not None:
        fine = filtered + ((fine - filtered) >> 2)
    gain = fine * (1 << 20)
    total = [0, 0]
    for (i, q, sign, span), used in zip(beats, summed):
        if not used:
            continue
        turn = (gain * (span - SPAN_HALF) + (1 << (RAMP_SHIFT - 1))) >> RAMP_SHIFT
        r_i, r_q = rotate(i, q, -turn)
        total[0] += -r_i if sign else r_i
        total[1] += -r_q if sign else r_q
    assert all(-SUM_LIMIT <= v < SUM_LIMIT for v in total)
    assert -(1 << 13) <= fine < 1 << 13
    return arctangent(*total), fine


def cpe(beats, reject=True, manual=False, previous=None, filtered=None):
    """CPE of a pass in manual mode or in automatic mode with no slip since the reset.
    previous holds the beats of the unit's previous pass for the consistency test. A
    manual pass is also screened by the slopes of its own pilot pairs, and returns its
    CPE with q_p, filtered with the q_f of the previous pass."""
    sums, slope_ok, kept_beats, keep = kept_sums(beats, reject)
    stored = beats[:CP_SLOTS]
    if manual:
        apart, bad_pairs = set(), set()
        if reject:
            apart, bad_pairs = manual_screen(stored, keep)
            apart |= changes_apart(beats, previous)
        return manual_cpe(stored, [keep[j] and j not in apart for j in range(len(stored))],
                          bad_pairs, filtered)
    slope = wrap16(arctangent(*sums[False]) - arctangent(*sums[True]))
    coarse_a, coarse_b = coarse_sums(stored, keep)
    apart = changes_apart(beats, previous) if reject else set()
    summed = [beat for j, beat in enumerate(stored) if keep[j] and j not in apart]
    return ramp_free_cpe(summed, slope, slope_ok and not manual, coarse_a, coarse_b)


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
    ap.add_argument("--twin-bound", type=int,
                    help="largest CPE difference in LSBs between a pass with the late tone "
                    "and the same pass of its twin run without it")
    opts = ap.parse_args()

    mismatches = 0
    passes = 0
    worst = {}
    unrejected = 0.0
    previous = None
    manual = False

    # a run of the late tone is compared pass by pass with the twin run before its reset
    twin_run = []
    twin = []
    index = 0
    twin_step = None
    unpaired = 0
    filtered = None
    for line in open(opts.dump):
        fields = line.split()
        if fields and fields[0] == "mode":
            manual = fields[1] == "manual"
        if fields and fields[0] == "reset":
            previous = None
            filtered = None
            if twin_run:
                twin, twin_run = twin_run, []
            index = 0
        if not fields or fields[0] != "pass":
            continue
        kind, true_phase = fields[1], float(fields[2])
        result, count = int(fields[4]), int(fields[5])
        numbers = [int(v) for v in fields[6:]]
        beats = [tuple(numbers[4 * n:4 * n + 4]) for n in range(count)]
        if manual:
            expected, filtered = cpe(beats, manual=True, previous=previous, filtered=filtered)
        else:
            expected = cpe(beats, previous=previous)
        previous = beats
        passes += 1
        if kind == "twin":
            twin_run.append(expected)
        elif kind in ("before", "late"):
            if index >= len(twin):
                unpaired += 1
            else:
                step = abs(wrap16(expected - twin[index]))
                if kind == "before" and step != 0:
                    print("FAIL pass %d: CPE %d before the tone, twin %d"
                          % (passes - 1, expected, twin[index]))
                    unpaired += 1
                if kind == "late":
                    twin_step = max(step, twin_step or 0)
        index += 1
        if result != expected:
            mismatches += 1
            if mismatches <= 10:
                print("FAIL pass %d (%s, %d pilots): CPE %d, model %d"
                      % (passes - 1, kind, count, result, expected))
        if true_phase >= 0.0:
            worst[kind] = max(worst.get(kind, 0.0), error_mturns(expected, true_phase))
            if kind in ("ingress", "start", "tone"):
                unrejected = max(unrejected, error_mturns(cpe(beats, False), true_phase))

    measured = max(worst.values()) if worst else None
    for kind in sorted(worst):
        print("error %-8s %.4f mturns" % (kind, worst[kind]))
        print("FIGURE loop_cpe_error_%s_mturns %.4f" % (kind, worst[kind]))
    if measured is not None:
        print("FIGURE loop_cpe_error_mturns %.4f" % measured)
    if {"ingress", "start", "tone"} & set(worst):
        print("FIGURE loop_cpe_error_without_rejection_mturns %.1f" % unrejected)
    if twin_step is not None:
        print("FIGURE loop_cpe_twin_step_lsb %d" % twin_step)
    print("passes %d, mismatches %d" % (passes, mismatches))
    failed = passes == 0 or mismatches > 0 or unpaired > 0
    if opts.twin_bound is not None:
        if twin_step is None:
            print("FAIL no pass with the late tone to compare with its twin")
            failed = True
        elif twin_step > opts.twin_bound:
            print("FAIL CPE %d LSBs from the twin, above the bound %d"
                  % (twin_step, opts.twin_bound))
            failed = True
    if measured is not None and measured > opts.bound:
        print("FAIL CPE error %.4f mturns above the bound %.4f" % (measured, opts.bound))
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
