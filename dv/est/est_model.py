#!/usr/bin/env python3
# =============================================================================
# est_model.py : bit-true channel estimator model and dump checker
# =============================================================================
"""Bit-true model of the frequency-only channel estimator, written from its
datapath section, and the checker of the unit testbench's dump.

Usage: python3 est_model.py est_dump.txt [--target DB]
"""
import argparse
import math
import os
import sys

ROOT = os.environ.get("CPD_ROOT", os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
import gen_est_filters  # noqa: E402
sys.path.insert(0, os.path.join(ROOT, "dv"))
from model import bt_est  # noqa: E402

SPAN = 3600
MARGIN = 96
KL1 = 3408
CENTRE = 1800
TAPS = 16
CENTRE_TAP = 7
SIDE = 8
LS_SCALE = 56174
CLS_MARGIN, CLS_NULL, CLS_EDGE, CLS_CP, CLS_SP, CLS_RESERVED, CLS_DATA = range(7)
CP_INDEX = frozenset(bt_est.c2.CP_INDEX)

COEF, SINE = gen_est_filters.tables()
PREDICT = gen_est_filters.predictor_rows()
PRED_PILOTS = gen_est_filters.PRED_PILOTS
PRED_FRAC = gen_est_filters.PRED_FRAC


def rnd_shift(value, shift):
    half = 1 << (shift - 1)
    mag = (abs(value) + half) >> shift
    return -mag if value < 0 else mag


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def rotate(x_i, x_q, phase):
    """x * exp(+j 2 pi phase / 2^16), bit-true."""
    phase &= 0xFFFF
    quadrant = phase >> 14
    index = (phase >> 6) & 0xFF
    residue = phase & 0x3F
    s = SINE[index]
    c = SINE[256 - index]
    turn = residue * 25736
    s_trim = (turn * s + (1 << 27)) >> 28
    c_trim = (turn * c + (1 << 27)) >> 28
    fc = c - s_trim
    fs = s + c_trim
    if quadrant == 0:
        cos_v, sin_v = fc, fs
    elif quadrant == 1:
        cos_v, sin_v = -fs, fc
    elif quadrant == 2:
        cos_v, sin_v = -fc, -fs
    else:
        cos_v, sin_v = fs, -fc
    y_i = x_i * cos_v - x_q * sin_v
    y_q = x_i * sin_v + x_q * cos_v
    return sat(rnd_shift(y_i, 16), 18), sat(rnd_shift(y_q, 16), 18)


def scale_pilot(value, negate):
    v = rnd_shift(value * LS_SCALE, 17)
    return -v if negate else v


ATAN = [int(math.floor(math.atan(2.0 ** -i) / (2 * math.pi) * 65536 + 0.5)) for i in range(15)]
SLOPE_PAIRS = 4
STEP_RECIP = {12: 349525, 24: 174763, 48: 87381, 96: 43691}


def cordic_angle(x, y):
    """Angle of (x, y) in turns * 2^16, bit-true vectoring CORDIC."""
    if x == 0 and y == 0:
        return 0
    z = 0
    if x < 0:
        x, y, z = -x, -y, 32768
    for i in range(15):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
    return z & 0xFFFF


def signed16(value):
    value &= 0xFFFF
    return value - 65536 if value >= 32768 else value


def extend_phase(angle, distance, step):
    """Phase advance of a held anchor over distance carriers, angle per grid step."""
    return (signed16(angle) * distance * STEP_RECIP[step] + (1 << 21)) >> 22


NOISE_ALIGN_LIMIT = 2
NOISE_MAX = (1 << 32) - 1
# factors 2^(-r/16) of the fall rule at 2^15
FALL_TABLE = [int(math.floor(32768 * 2.0 ** (-r / 16.0) + 0.5)) for r in range(16)]
LOO_FULL_ROW = 49
LOO_NEAR_ROW = 50
CP_NOISE_SCALE = 356807
LOO_FULL_SCALE = [gen_est_filters.leave_one_out_scale(c, False) for c in range(4)]
LOO_NEAR_SCALE = [gen_est_filters.leave_one_out_scale(c, True) for c in range(4)]
LOO_FULL_SCALE_2D = [[gen_est_filters.leave_one_out_scale_2d(c, False, j) for j in range(4)]
                     for c in range(4)]
LOO_NEAR_SCALE_2D = [[gen_est_filters.leave_one_out_scale_2d(c, True, j) for j in range(4)]
                     for c in range(4)]


def class_limit(fclass, step, gi128):
    """Largest delay spread a class takes: the upper end of its delay range less a
    quarter guard, rounded down."""
    ng = 32 if gi128 else 64
    tau = (ng // 8) * (4 - fclass) * (4 if step in (12, 24) else 1)
    band = 0.75 * ((4 - fclass) / 4.0 + 1.0 / 32.0)
    return int(math.floor(tau + band * 2048.0 / step - ng / 4.0))


def measured_class(spread, step, gi128):
    for fclass in (3, 2, 1):
        if spread <= class_limit(fclass, step, gi128):
            return fclass
    return 0


def aligned(state, exponent):
    """A (value, exponent) state read at another exponent, None when empty."""
    if state is None:
        return None
    value, own = state[:2]
    shift = own - exponent
    if abs(shift) > NOISE_ALIGN_LIMIT:
        return None
    if shift >= 0:
        return min(NOISE_MAX, value << (2 * shift))
    return value >> (-2 * shift)


def level(value):
    """Level in sixteenths of an octave: 16·(bit length - 1) plus the next four bits."""
    if value <= 0:
        return 0
    n = value.bit_length()
    mantissa = (value >> (n - 5)) & 15 if n >= 5 else (value << (5 - n)) & 15
    return 16 * (n - 1) + mantissa


def noise_energy(d_i, d_q, scale):
    return min(NOISE_MAX, ((d_i * d_i + d_q * d_q) * scale + (1 << 15)) >> 16)


def predict(distance, pilots):
    """Centred virtual point 'distance' grid steps beyond a span end, from the
    centred pilots counted inwards from that end."""
    row = PREDICT[distance - 1]
    acc_i = sum(c * p[0] for c, p in zip(row, pilots))
    acc_q = sum(c * p[1] for c, p in zip(row, pilots))
    return sat(rnd_shift(acc_i, PRED_FRAC), 18), sat(rnd_shift(acc_q, PRED_FRAC), 18)


def short_slope(early, late, distance):
    """Slope per carrier in 2^-22 units from two pilots of a short segment, phase
    advance from late towards early."""
    if distance <= 0:
        return 0
    re = early[0] * late[0] + early[1] * late[1]
    im = early[1] * late[0] - early[0] * late[1]
    angle = signed16(cordic_angle(re, im))
    magnitude = (abs(angle) << 22) // distance
    return -magnitude if angle < 0 else magnitude


def pair_sum(pilots, excluded=()):
    """Sum of L[i] * conj(L[i+1]) over consecutive pilots, without the pairs that hold
    an excluded one."""
    re = im = 0
    for n, ((a_i, a_q), (b_i, b_q)) in enumerate(zip(pilots[:-1], pilots[1:])):
        if excluded and (excluded[n] or excluded[n + 1]):
            continue
        re += a_i * b_i + a_q * b_q
        im += a_q * b_i - a_i * b_q
    return re, im


class Config:
    def __init__(self, fields):
        self.window_start = fields["window_start"]
        self.kmin = fields["kmin"]
        self.kmax = fields["kmax"]
        self.notches = fields["notches"]
        self.fclass_force = fields["fclass_force"]
        self.man_fclass = fields["man_fclass"]
        self.est_2d = fields.get("est_2d", 0)

    def live(self, k):
        if k < self.kmin or k > self.kmax:
            return False
        for start, stop in self.notches:
            if start <= k <= stop:
                return False
        return True

    def edge(self, k):
        """Signal edge or notch border, by the estimator's own compare."""
        if not self.live(k):
            return False
        if k in (self.kmin, self.kmax):
            return True
        return any(k == start - 1 or k == stop + 1 for start, stop in self.notches)


class Estimator:
    def __init__(self, cfg):
        self.cfg = cfg
        self.group = [None] * 75
        self.glob = None
        self.settling = 0
        self.reference = None

    def refer(self, residual, exponent, held=None):
        """CP reference, a fast average of the CP residuals alone. While it starts, the
        residuals go to held, and the return value is the list still held."""
        if held is not None:
            held.append(residual)
            if len(held) < 3:
                return held
            self.reference = (sorted(held)[1], exponent)
            return None
        old = aligned(self.reference, exponent)
        self.reference = (old + ((min(residual, old << 1) - old) >> 2), exponent)
        return None

    def apply(self, residual, group, exponent, replaced=False, held=None, far=False,
              measures=False):
        """Updates the group and global states. While the global state starts, the
        residuals go to held, and the return value is the list still held. Every residual
        moves its group, and a CP residual far above R moves its group only. A measuring
        residual (a CP residual or that of a pilot that stands out) above the old value
        marks the group, any other one used as it is clears the mark, and a marked group is
        not limited by a replaced residual."""
        glob = aligned(self.glob, exponent)
        old = aligned(self.group[group], exponent)
        mark = old is not None and self.group[group][2]
        if old is None:
            old = 0 if glob is None else glob
        new = old + ((residual - old) >> 2)
        if replaced and not mark:
            new = min(new, residual)
        if not replaced and residual > old:
            mark = measures
        self.group[group] = (new, exponent, mark)
        if far:
            return held
        if held is not None:
            held.append(residual)
            if len(held) < 3:
                return held
            self.glob = (sorted(held)[1], exponent)
            self.settling = 16
            return None
        gain = 2 if self.settling else 4
        self.settling = max(0, self.settling - 1)
        self.glob = (glob + ((min(residual, glob << 2) - glob) >> gain), exponent)
        return None

    def symbol(self, desc, cells, classes, signs, two_d=0, pilots=None, spread=None):
        cfg = self.cfg
        pre = desc["preamble"]
        gi128 = desc["gi128"]
        dx = 24 if gi128 else 12
        comb = 4 * dx
        step = dx if two_d else comb
        lmod = desc["lidx"] & 3
        if cfg.fclass_force:
            fclass = min(3, cfg.man_fclass)
        elif cfg.est_2d and spread is not None:
            fclass = measured_class(spread, step, gi128)
        else:
            fclass = 0
        self.fclass = fclass
        tau = (4 if gi128 else 8) * (4 - fclass) * (4 if two_d else 1)
        k0 = cfg.window_start - MARGIN
        comb0 = (k0 - dx * lmod) % comb
        ph0 = k0 % dx if two_d else comb0
        predictor = step == 48 and fclass == 0

        exponent = desc["exponent"]

        # input derotation
        y = []
        for s in range(SPAN):
            if pre:
                y.append(cells[s])
                continue
            ramp = (desc["woff"] * (s - CENTRE)) % 4096
            phase = -(desc["cpe"] + ramp * 16)
            y.append(rotate(cells[s][0], cells[s][1], phase))

        live = [(not pre) and cfg.live(k0 + s) for s in range(SPAN)]
        grid_phase = [(ph0 + s) % step for s in range(SPAN)]
        grid_index = [(ph0 + s) // step for s in range(SPAN)]
        ls = [(scale_pilot(y[s][0], signs[s]), scale_pilot(y[s][1], signs[s])) for s in range(SPAN)]
        own_ls = list(ls)
        if two_d:
            for s in range(SPAN):
                if pilots[s] is not None:
                    ls[s] = pilots[s]
        comb_phase = [(comb0 + s) % comb for s in range(SPAN)]
        # on the Dx grid a continual pilot is replaced and read as one off the grid
        grid_cp = [bool(two_d) and live[s] and grid_phase[s] == 0 and classes[s] == CLS_CP
                   for s in range(SPAN)]
        # a continual pilot of a margin, known by its block position, is replaced and
        # excluded as well, and is otherwise a margin pilot
        forced_cp = [grid_cp[s] or (bool(two_d) and live[s] and grid_phase[s] == 0 and
                                    classes[s] == CLS_MARGIN and (k0 + s) % KL1 in CP_INDEX and
                                    not cfg.edge(k0 + s))
                     for s in range(SPAN)]

        def centre(value, pos, extra=0):
            phase = ((tau * (pos - CENTRE)) % 4096) * 16 + extra
            return rotate(value[0], value[1], phase)

        # segments and their grid sequences, and the exported grid
        export = [(0, 0)] * 1024
        segments = []   # (first_grid, sequence)
        seg_of = [None] * SPAN
        s = 0
        while s < SPAN:
            if not live[s]:
                s += 1
                continue
            a = s
            while s + 1 < SPAN and live[s + 1]:
                s += 1
            b = s
            s += 1
            edge_left = (ls[a], a) if cfg.edge(k0 + a) else None
            edge_right = (ls[b], b) if cfg.edge(k0 + b) else None
            grids = [t for t in range(a, b + 1) if grid_phase[t] == 0]
            if grids:
                q_first = grid_index[grids[0]]
                pos_first = grids[0]
            else:
                q_first = grid_index[b] + 1
                pos_first = b - grid_phase[b] + step
            pos_last = b - grid_phase[b]
            # continual pilots on the Dx grid anchor no side, the next grid pilot takes
            # the place of an end one, and their pairs stay out of the phase steps
            excluded = [forced_cp[t] for t in grids]
            first = last = None
            if grids and not excluded[0]:
                first = (ls[grids[0]], grids[0])
            elif len(grids) >= 2:
                first = (ls[grids[1]], grids[1])
            if grids and not excluded[-1]:
                last = (ls[grids[-1]], grids[-1])
            elif len(grids) >= 2:
                last = (ls[grids[-2]], grids[-2])
            anchor_left = edge_left or first or edge_right or ((0, 0), pos_first)
            anchor_right = edge_right or last or edge_left or ((0, 0), pos_last)
            pilots = [ls[t] for t in grids]
            angle_left = cordic_angle(*pair_sum(pilots[:SLOPE_PAIRS + 1],
                                                excluded[:SLOPE_PAIRS + 1]))
            pair_re, pair_im = pair_sum(pilots[-(SLOPE_PAIRS + 1):],
                                        excluded[-(SLOPE_PAIRS + 1):])
            angle_right = cordic_angle(pair_re, -pair_im)
            reals = [centre(ls[t], t) for t in grids]
            short = len(grids) < 2
            if short:
                span_d = anchor_right[1] - anchor_left[1]
                slope_left = short_slope(anchor_left[0], anchor_right[0], span_d)
                slope_right = short_slope((anchor_left[0][0], -anchor_left[0][1]),
                                          (anchor_right[0][0], -anchor_right[0][1]), span_d)
            left_points = []
            for j in range(SIDE):
                pos = pos_first - (SIDE - j) * step
                if short:
                    extra = (slope_left * (anchor_left[1] - pos) + (1 << 21)) >> 22
                else:
                    extra = extend_phase(angle_left, anchor_left[1] - pos, step)
                left_points.append(centre(anchor_left[0], pos, extra))
            right_points = []
            for j in range(SIDE):
                pos = pos_last + (j + 1) * step
                if short:
                    extra = (slope_right * (pos - anchor_right[1]) + (1 << 21)) >> 22
                else:
                    extra = extend_phase(angle_right, pos - anchor_right[1], step)
                right_points.append(centre(anchor_right[0], pos, extra))
            seq = []
            if predictor and edge_left is None and len(grids) >= PRED_PILOTS:
                seq += [predict(SIDE - j, reals[:PRED_PILOTS]) for j in range(SIDE)]
            else:
                seq += left_points
            seq += reals
            if predictor and edge_right is None and len(grids) >= PRED_PILOTS:
                inward = list(reversed(reals[-PRED_PILOTS:]))
                seq += [predict(j + 1, inward) for j in range(SIDE)]
            else:
                seq += right_points

            # pilots that stand out, judged on the continued sequence, on the Dx·Dy grid, and
            # the outlier rule on the Dx grid with its continual pilots replaced
            levels = {}
            if not two_d:
                continued = left_points + reals + right_points
                bt_est.replace_outliers([v[0] for v in continued], [v[1] for v in continued],
                                        len(grids), fclass, (), levels)
            else:
                seq_i = [v[0] for v in seq]
                seq_q = [v[1] for v in seq]
                forced = {SIDE + n for n, t in enumerate(grids) if forced_cp[t]}
                bt_est.replace_outliers(seq_i, seq_q, len(grids), fclass, forced)
                seq = list(zip(seq_i, seq_q))
            segments.append((q_first, seq, levels))
            for n, t in enumerate(grids):
                if comb_phase[t] == 0:
                    export[(comb0 + t) // comb] = seq[SIDE + n]
            for t in range(a, b + 1):
                seg_of[t] = len(segments) - 1

        # a leave-one-out window past a span end inside its own segment gives no residual
        dead = [s for s in range(SPAN) if not live[s]]
        first_dead = dead[0] if dead else SPAN
        last_dead = dead[-1] if dead else -1

        estimates = []
        residuals = []
        spread = [0] * SPAN
        reference_held = [] if aligned(self.reference, exponent) is None else None
        for s in range(SPAN):
            if not live[s]:
                h = (0, 0)
            else:
                q_first, seq, levels = segments[seg_of[s]]
                start = grid_index[s] - q_first + 1
                window = seq[start:start + TAPS]
                marked = [t for t in range(TAPS) if start + t in levels]
                fine = grid_phase[s] * (96 // step)
                if fine > 48:
                    row = list(reversed(COEF[fclass][96 - fine]))
                else:
                    row = COEF[fclass][fine]
                acc_i = sum(c * w[0] for c, w in zip(row, window))
                acc_q = sum(c * w[1] for c, w in zip(row, window))
                hc = (sat(rnd_shift(acc_i, 14), 18), sat(rnd_shift(acc_q, 14), 18))
                if marked and grid_phase[s] != 0:
                    spread[s] = bt_est.spread_term(max(abs(row[t]) for t in marked),
                                                   max(levels[start + t] for t in marked))
                phase = -((tau * (s - CENTRE)) % 4096) * 16
                h = rotate(hc[0], hc[1], phase)
                past_end = ((s < 7 * step and s < first_dead)
                            or (s > SPAN - 1 - 8 * step and s > last_dead))
                own_marked = CENTRE_TAP in marked
                spread_in = [t for t in marked if t != CENTRE_TAP]
                if grid_phase[s] == 0 and not past_end and not spread_in and not grid_cp[s]:
                    best = None
                    j = comb_phase[s] // dx
                    if two_d:
                        rows_scales = ((LOO_FULL_ROW, [v[j] for v in LOO_FULL_SCALE_2D]),
                                       (LOO_NEAR_ROW, [v[j] for v in LOO_NEAR_SCALE_2D]))
                    else:
                        rows_scales = ((LOO_FULL_ROW, LOO_FULL_SCALE),
                                       (LOO_NEAR_ROW, LOO_NEAR_SCALE))
                    for row_index, scales in rows_scales:
                        row = COEF[fclass][row_index]
                        u_i = sat(rnd_shift(sum(c * w[0] for c, w in zip(row, window)), 14), 18)
                        u_q = sat(rnd_shift(sum(c * w[1] for c, w in zip(row, window)), 14), 18)
                        centre_tap = window[CENTRE_TAP]
                        e = noise_energy(centre_tap[0] - u_i, centre_tap[1] - u_q, scales[fclass])
                        best = e if best is None else min(best, e)
                    reference = None
                    if reference_held is None:
                        reference = aligned(self.reference, exponent)
                    replaced = (reference is not None and not two_d and not pre and
                                best > 4 * reference and not own_marked)
                    if replaced:
                        best = max(reference, 8 * reference - best)
                    residuals.append((s, best, replaced, False, own_marked))
                elif (grid_phase[s] != 0 and classes[s] == CLS_CP) or grid_cp[s]:
                    pilot = own_ls[s] if grid_cp[s] else ls[s]
                    if not marked:
                        e = noise_energy(pilot[0] - h[0], pilot[1] - h[1], CP_NOISE_SCALE)
                        reference = None
                        if reference_held is None:
                            reference = aligned(self.reference, exponent)
                        far = reference is not None and e > 16 * reference
                        residuals.append((s, e, False, far, True))
                        if not pre:
                            reference_held = self.refer(e, exponent, reference_held)
                    h = (rnd_shift(h[0] + pilot[0], 1), rnd_shift(h[1] + pilot[1], 1))
            estimates.append(h)

        # noise variance: the group at the symbol start, the global state after
        # the residuals of the groups before
        value = [0] * SPAN
        if not pre:
            start = [aligned(v, exponent) for v in self.group]
            global_start = aligned(self.glob, exponent)
            held = [] if global_start is None else None
            position = 0
            for group in range(75):
                while position < len(residuals) and residuals[position][0] < 48 * group:
                    span, residual, replaced, far, measures = residuals[position]
                    held = self.apply(residual, span // 48, exponent, replaced, held, far,
                                      measures)
                    position += 1
                own = start[group]
                current = aligned(self.glob, exponent) if held is None else None
                if own is not None and current is not None and global_start is not None:
                    fall = max(0, level(global_start) - level(max(current, 1)) - 16)
                    if fall:
                        own = (own * FALL_TABLE[fall % 16]) >> (15 + fall // 16)
                        self.group[group] = (own, exponent, self.group[group][2])
                candidates = [v for v in (own, current) if v is not None]
                for s in range(48 * group, 48 * group + 48):
                    if candidates:
                        value[s] = min(NOISE_MAX, max(1, max(candidates)) + spread[s])
            for span, residual, replaced, far, measures in residuals[position:]:
                held = self.apply(residual, span // 48, exponent, replaced, held, far,
                                  measures)

        out = []
        for s in range(SPAN):
            if pre:
                cls = CLS_MARGIN if (s < MARGIN or s >= MARGIN + KL1) else CLS_DATA
            else:
                cls = classes[s]
            shift = max(0, value[s].bit_length() - 16)
            h = estimates[s]
            out.append((y[s][0], y[s][1], h[0], h[1], value[s] >> shift, shift, cls))
        self.export = None if pre else export
        return out


def parse(path):
    """Returns the configuration and a list of (symbols, outputs, cut) segments,
    one per stretch between datapath resets; cut marks a stretch ended by a reset."""
    cfg = None
    segments = [([], [], False)]
    grids = [[]]
    drops = None
    for line in open(path):
        f = line.split()
        if not f:
            continue
        tag = f[0]
        symbols, outputs, _ = segments[-1]
        if tag == "CFG":
            v = [int(x) for x in f[1:]]
            notches = []
            for n in range(8):
                en, start, stop = v[5 + 3 * n:8 + 3 * n]
                if en:
                    notches.append((start, stop))
            cfg = Config({"window_start": v[0], "kmin": v[1], "kmax": v[2], "fclass_force": v[3],
                          "man_fclass": v[4], "notches": notches,
                          "est_2d": v[29] if len(v) > 29 else 0})
        elif tag == "RESET":
            segments[-1] = (symbols, outputs, True)
            segments.append(([], [], False))
            grids.append([])
        elif tag == "SYM":
            v = [int(x) for x in f[1:]]
            symbols.append({"desc": {"seq": v[0], "lidx": v[1], "preamble": v[2], "gi128": v[3],
                                     "cpe": v[4], "woff": v[5], "flush": v[6],
                                     "exponent": v[7]},
                            "two_d": v[8] if len(v) > 8 else 0,
                            "spread": (v[10] if v[9] else None) if len(v) > 10 else None,
                            "cells": [], "cls": [], "sign": [], "true": [], "noise": [],
                            "pilots": []})
        elif tag == "IN":
            sym = symbols[-1]
            sym["cells"].append((int(f[1]), int(f[2])))
            sym["cls"].append(int(f[3]))
            sym["sign"].append(int(f[4]))
            sym["true"].append(complex(float(f[5]), float(f[6])))
            sym["noise"].append(abs(complex(float(f[7]), float(f[8]))) ** 2)
            if len(f) > 11 and int(f[9]):
                sym["pilots"].append((int(f[10]), int(f[11])))
            else:
                sym["pilots"].append(None)
        elif tag == "OUT":
            outputs.append([int(x) for x in f[1:]])
        elif tag == "GRID":
            grids[-1].append(tuple(int(x) for x in f[1:]))
        elif tag == "DROPS":
            drops = int(f[1])
    return cfg, segments, grids, drops


def check_grids(expected, beats):
    """Grids received in one stretch against the model's grids of its data
    symbols, in order, some of which may have been dropped. Returns the errors
    and the numbers of grids received and skipped."""
    received = []
    current = []
    for value_i, value_q, last in beats:
        current.append((value_i, value_q))
        if last:
            received.append(current)
            current = []
    errors = 0
    position = 0
    for number, grid in enumerate(received):
        while position < len(expected) and expected[position] != grid:
            position += 1
        if position == len(expected):
            errors += 1
            print("FAIL est grid %d matches no remaining data symbol" % number)
            break
        position += 1
    if current and len(current) != 0:
        errors += 1
        print("FAIL est grid stream ends %d values into a grid" % len(current))
    return errors, len(received), len(expected) - len(received)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("dump")
    ap.add_argument("--target", type=float, default=None,
                    help="largest interpolation error over the window, dB")
    ap.add_argument("--noise", action="store_true",
                    help="check the reported noise variance against the applied noise")
    ap.add_argument("--disturbance", action="store_true",
                    help="check the reported noise variance against noise plus estimate error")
    ap.add_argument("--median-gap", type=float, default=None,
                    help="largest median over the groups of a symbol of the gap in dB between "
                         "reported variance and mean cell disturbance, from the third data "
                         "symbol on")
    ap.add_argument("--symbol-noise", type=float, default=None,
                    help="largest gap of a data symbol's mean reported variance to its applied noise, dB")
    ap.add_argument("--symbol-from", type=int, default=0,
                    help="first data symbol held to --symbol-noise")
    ap.add_argument("--edge-figure", action="store_true",
                    help="report the error over the outer 300 carriers each side")
    ap.add_argument("--edge-target", type=float, default=None,
                    help="largest error over the outer 300 carriers each side, dB")
    opts = ap.parse_args()
    cfg, segments, grid_beats, drops = parse(opts.dump)
    if cfg is None or not any(seg[0] for seg in segments):
        print("FAIL est model: empty dump")
        return 1
    expected = []
    outputs = []
    grid_errors = 0
    grids_received = 0
    grids_skipped = 0
    for (symbols, seg_outputs, cut), beats in zip(segments, grid_beats):
        model = Estimator(cfg)
        seg_expected = []
        seg_grids = []
        for sym in symbols:
            for cell in model.symbol(sym["desc"], sym["cells"], sym["cls"], sym["sign"],
                                     sym["two_d"], sym["pilots"], sym["spread"]):
                seg_expected.append((sym, cell))
            if model.export is not None:
                seg_grids.append(model.export)
        if not cut:
            found, count, skipped = check_grids(seg_grids, beats)
            grid_errors += found
            grids_received += count
            grids_skipped = skipped
        if len(seg_outputs) > len(seg_expected) or (not cut and len(seg_outputs) != len(seg_expected)):
            print("FAIL est model: %d cells expected, %d received" % (len(seg_expected), len(seg_outputs)))
            return 1
        expected += seg_expected[:len(seg_outputs)]
        outputs += seg_outputs
    symbols = [sym for seg in segments for sym in seg[0]]
    errors = 0
    err_all = sig_all = err_outer = sig_outer = 0.0
    noise_log = []
    disturbance = []
    per_symbol = {}
    unmeasured = {}
    for n, ((sym, cell), got) in enumerate(zip(expected, outputs)):
        span = got[0]
        want = list(cell)
        have = got[1:8]
        if have != want:
            errors += 1
            if errors <= 10:
                print("FAIL est cell %d (span %d): got %s, model %s" % (n, span, got, want))
        if sym["desc"]["preamble"]:
            continue
        if cell[6] == CLS_DATA and MARGIN <= span < MARGIN + KL1:
            true = sym["true"][span]
            e = abs(complex(got[3], got[4]) - true) ** 2
            err_all += e
            sig_all += abs(true) ** 2
            if span < MARGIN + 300 or span >= MARGIN + KL1 - 300:
                err_outer += e
                sig_outer += abs(true) ** 2
            scale = 4.0 ** sym["desc"]["exponent"]
            if got[5]:
                noise_log.append(got[5] * 2.0 ** got[6] * scale)
                per_symbol.setdefault(id(sym), [sym, [], [], []])
                per_symbol[id(sym)][1].append(got[5] * 2.0 ** got[6] * scale)
                per_symbol[id(sym)][2].append(sym["noise"][span] * scale)
                per_symbol[id(sym)][3].append((e + sym["noise"][span]) * scale)
                sym.setdefault("groups", {}).setdefault(span // 48, []).append(
                    (got[5] * 2.0 ** got[6], e + sym["noise"][span]))
                disturbance.append((e + sym["noise"][span]) * scale)
            key = id(sym)
            unmeasured[key] = unmeasured.get(key, True) and got[5] == 0
    print("model compared %d cells, %d mismatches" % (len(outputs), errors))
    status = 1 if errors else 0
    if sig_all > 0:
        total = 10 * math.log10(max(err_all, 1e-30) / sig_all)
        print("FIGURE est_interp_error_db %.1f" % total)
        if sig_outer > 0:
            print("FIGURE est_interp_error_outer300_db %.1f"
                  % (10 * math.log10(max(err_outer, 1e-30) / sig_outer)))
        if opts.target is not None and total > opts.target:
            print("FAIL est interpolation error %.1f dB above target %.1f dB" % (total, opts.target))
            status = 1
        if opts.edge_figure:
            edge = 10 * math.log10(max(err_outer, 1e-30) / max(sig_outer, 1e-30))
            print("FIGURE est_edge_echo_error_db %.1f" % edge)
            if opts.edge_target is not None and edge > opts.edge_target:
                print("FAIL est edge error %.1f dB above target %.1f dB" % (edge, opts.edge_target))
                status = 1
    print("FIGURE est_unmeasured_symbols %d" % sum(1 for v in unmeasured.values() if v))
    print("FIGURE est_grids_exported %d" % grids_received)
    print("FIGURE est_grids_dropped %d" % grids_skipped)
    if grid_errors:
        status = 1
    if drops is None or drops != grids_skipped:
        print("FAIL est grid drop count %s, %d grids missing" % (drops, grids_skipped))
        status = 1
    if opts.noise:
        applied = [e * 4.0 ** sym["desc"]["exponent"] for sym in symbols
                   if not sym["desc"]["preamble"] for e in sym["noise"]]
        if not noise_log or not applied:
            print("FAIL est no noise variance reported")
            status = 1
        else:
            mean = 10 * math.log10(sum(noise_log) / len(noise_log))
            truth = 10 * math.log10(sum(applied) / len(applied))
            print("FIGURE est_noise_var_error_db %.2f" % (mean - truth))
            if abs(mean - truth) > 1.5:
                print("FAIL est noise variance off by %.2f dB" % (mean - truth))
                status = 1
    if opts.symbol_noise is not None:
        worst = None
        data = [entry for entry in per_symbol.values()]
        for index, (sym, reported, applied, _) in enumerate(data):
            gap = 10 * math.log10(sum(reported) / max(sum(applied), 1e-30))
            print("symbol %d: reported variance %+.2f dB against the applied noise" % (index, gap))
            if index >= opts.symbol_from and (worst is None or abs(gap) > abs(worst)):
                worst = gap
        if worst is None:
            print("FAIL est no data symbol to check the noise per symbol on")
            status = 1
        else:
            print("FIGURE est_noise_symbol_worst_db %.2f" % worst)
            if abs(worst) > opts.symbol_noise:
                print("FAIL est noise variance of a symbol off by %.2f dB" % worst)
                status = 1
    if opts.median_gap is not None:
        worst = None
        for index, (sym, reported, applied, errors_h) in enumerate(per_symbol.values()):
            if index < 2:
                continue
            gaps = []
            for group in sorted(sym["groups"]):
                cells = sym["groups"][group]
                gaps.append(10 * math.log10(cells[0][0] / (sum(d for _, d in cells) / len(cells))))
            gap = sorted(gaps)[len(gaps) // 2]
            print("symbol %d: median group variance %+.2f dB against its cell disturbance" %
                  (index, gap))
            if worst is None or abs(gap) > abs(worst):
                worst = gap
        if worst is None:
            print("FAIL est no data symbol for the median variance")
            status = 1
        else:
            print("FIGURE est_noise_median_gap_db %.2f" % worst)
            if abs(worst) > opts.median_gap:
                print("FAIL est median noise variance off the cell disturbance by %.2f dB" % worst)
                status = 1
    if opts.disturbance:
        if not noise_log:
            print("FAIL est no noise variance reported")
            status = 1
        else:
            gap = 10 * math.log10(sum(noise_log) / sum(disturbance))
            print("FIGURE est_noise_var_vs_disturbance_db %.2f" % gap)
            if abs(gap) > 1.5:
                print("FAIL est noise variance off the cell disturbance by %.2f dB" % gap)
                status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
