#!/usr/bin/env python3
# =============================================================================
# gen_est_filters.py : estimator filters, span-end predictors and sine table
# =============================================================================
"""Writes the constant tables of the channel estimator.

rtl/est/cpd_est_coef_rom.sv holds the frequency interpolation filters: four
bandwidth classes, 16 taps on the scattered-pilot grid and 49 phase rows in
steps of 1/96 of a grid interval. Row 0 passes the grid point itself, and
phases 49 to 95 use row 96 - d with the taps reversed. Rows 49 and 50 hold the
full-band and near-band leave-one-out predictors of the noise estimate.
rtl/est/cpd_est_pred_rom.sv holds the one-sided predictors of the virtual
points at a span end: row t - 1 gives the point t grid intervals beyond the
last of fourteen pilots, from those pilots nearest first.
rtl/est/cpd_est_sine_rom.sv holds the quarter-wave sine of the rotators.

Usage: python3 scripts/gen_est_filters.py [--check]
"""
import math
import os
import sys

import numpy as np

TAPS = 16
CENTRE_TAP = 7
PHASES = 96
ROWS = PHASES // 2 + 1
CLASSES = 4
COEF_FRAC = 14
COEF_W = 16
SINE_ENTRIES = 256
SINE_FRAC = 16
GRID_BAND = 0.75          # half guard over the grid's alias half-period
BAND_MARGIN = 1.0 / 32.0  # extra band, as a fraction of the half guard
RIDGE = 1e-7
POINTS = 801
PRED_PILOTS = 14
PRED_POINTS = 8
PRED_FRAC = 12
PRED_FLAT_TURN = 0.375    # class-0 centring of a flat channel, turns per grid interval
PRED_FLAT_WEIGHT = 1000.0

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def class_band(cls):
    """Band half-width of a class as a fraction of pi per grid interval."""
    return GRID_BAND * ((CLASSES - cls) / CLASSES + BAND_MARGIN)


def design(positions, targets, band):
    """Real taps minimizing the squared error over the band plus a small ridge, one row
    per target position."""
    omega = np.linspace(-band * np.pi, band * np.pi, POINTS)
    basis = np.exp(1j * np.outer(omega, positions))
    want = np.exp(1j * np.outer(omega, targets))
    gram = (basis.conj().T @ basis).real + RIDGE * POINTS * np.eye(len(positions))
    return np.linalg.solve(gram, (basis.conj().T @ want).real).T


def quantize(values):
    limit = (1 << (COEF_W - 1)) - 1
    return [max(-limit - 1, min(limit, int(math.floor(v * (1 << COEF_FRAC) + 0.5))))
            for v in values]


def filter_rows(cls):
    band = class_band(cls)
    positions = np.arange(TAPS) - CENTRE_TAP
    delta = [0] * TAPS
    delta[CENTRE_TAP] = 1 << COEF_FRAC
    rows = design(positions, np.arange(1, ROWS) / PHASES, band)
    return [delta] + [quantize(row) for row in rows] + [leave_one_out_row(cls, False),
                                                   leave_one_out_row(cls, True)]


def leave_one_out_row(cls, near):
    """Taps that predict the centre grid point from the other fifteen, tap 7 zero.
    The near row covers only the first delays of the class range, from its lower
    band edge over the width of the class-3 band, and its mirror image."""
    positions = np.array([t - CENTRE_TAP for t in range(TAPS) if t != CENTRE_TAP])
    band = class_band(cls)
    if near:
        low = np.linspace(-band * np.pi, (2 * class_band(CLASSES - 1) - band) * np.pi, POINTS)
        omega = np.concatenate([low, -low])
        basis = np.exp(1j * np.outer(omega, positions))
        gram = (basis.conj().T @ basis).real + RIDGE * POINTS * np.eye(len(positions))
        taps = np.linalg.solve(gram, (basis.conj().T @ np.ones(len(omega))).real)
    else:
        taps = design(positions, [0.0], band)[0]
    row = quantize(taps)
    return row[:CENTRE_TAP] + [0] + row[CENTRE_TAP:]


def leave_one_out_scale(cls, near):
    """2^16 * (49/9) / (1 + sum of squared taps): residual energy to cell noise."""
    gain = 1.0 + sum((c / (1 << COEF_FRAC)) ** 2 for c in leave_one_out_row(cls, near))
    return int(math.floor((1 << 16) * 49.0 / 9.0 / gain + 0.5))


def leave_one_out_scale_2d(cls, near, comb):
    """The same scale on time-interpolated pilots. A pilot at comb offset j mixes two
    least-squares values with weights j/4 and (4 - j)/4, so its noise is w_j times a
    single pilot's, and tap t sits at comb offset (j + t - 7) mod 4."""
    weight = [((4 - j) ** 2 + j ** 2) / 16.0 for j in range(4)]
    row = leave_one_out_row(cls, near)
    gain = weight[comb] + sum((c / (1 << COEF_FRAC)) ** 2 * weight[(comb + t - CENTRE_TAP) % 4]
                              for t, c in enumerate(row))
    return int(math.floor((1 << 16) * 49.0 / 9.0 / gain + 0.5))


def predictor_rows():
    """Row t - 1 predicts the centred channel t grid intervals beyond pilot 0 from
    the pilots counted away from the span end, over the band of class 0. The two
    frequencies of a channel without delay after class-0 centring carry a large
    weight, so a flat channel is continued almost exactly."""
    positions = np.arange(PRED_PILOTS)
    targets = -np.arange(1, PRED_POINTS + 1)
    band = class_band(0)
    flat = 2 * np.pi * PRED_FLAT_TURN
    omega = np.concatenate([np.linspace(-band * np.pi, band * np.pi, POINTS), [-flat, flat]])
    weight = np.concatenate([np.ones(POINTS), [PRED_FLAT_WEIGHT, PRED_FLAT_WEIGHT]])
    basis = np.exp(1j * np.outer(omega, positions)) * np.sqrt(weight)[:, None]
    want = np.exp(1j * np.outer(omega, targets)) * np.sqrt(weight)[:, None]
    gram = (basis.conj().T @ basis).real + RIDGE * POINTS * np.eye(len(positions))
    rows = np.linalg.solve(gram, (basis.conj().T @ want).real).T
    scale = 1 << PRED_FRAC
    limit = (1 << (COEF_W - 1)) - 1
    return [[max(-limit - 1, min(limit, int(math.floor(v * scale + 0.5)))) for v in row]
            for row in rows]


def sine_table():
    return [int(math.floor(math.sin(n * math.pi / (2 * SINE_ENTRIES)) * (1 << SINE_FRAC) + 0.5))
            for n in range(SINE_ENTRIES + 1)]


def banner(name, text):
    rule = "// " + "=" * 77
    return [rule, "// %s : %s" % (name, text), rule, ""]


def emit_coef(tables, path):
    lines = banner("cpd_est_coef_rom.sv",
                   "interpolation filters, generated by scripts/gen_est_filters.py")
    lines += [
        "module cpd_est_coef_rom",
        "  import cpd_est_pkg::*;",
        "(",
        "    input  logic  [FCLASS_SEL_W-1:0] fclass,",
        "    input  logic  [       ROW_W-1:0] row,",
        "    output coef_t                    coef  [FILTER_TAPS]",
        ");",
        "",
        "  logic [FCLASS_SEL_W+ROW_W-1:0] address;",
        "  logic [FILTER_TAPS*COEF_W-1:0] packed_row;",
        "",
        "  assign address = {fclass, row};",
        "",
        "  always_comb begin",
        "    case (address)",
    ]
    for cls in range(CLASSES):
        for row, coefs in enumerate(tables[cls]):
            word = "".join("%04x" % (c & 0xFFFF) for c in reversed(coefs))
            lines.append("      8'd%d: packed_row = %d'h%s;" % (cls * 64 + row, 16 * TAPS, word))
    lines += [
        "      default: packed_row = '0;",
        "    endcase",
        "  end",
        "",
        "  for (genvar t = 0; t < FILTER_TAPS; t++) begin : g_unpack",
        "    assign coef[t] = coef_t'(packed_row[t*COEF_W+:COEF_W]);",
        "  end",
        "",
        "endmodule",
    ]
    with open(path, "w") as fh:
        fh.write("\n".join(lines) + "\n")


def emit_sine(values, path):
    lines = banner("cpd_est_sine_rom.sv",
                   "rotator quarter-wave sine, generated by scripts/gen_est_filters.py")
    lines += [
        "module cpd_est_sine_rom",
        "  import cpd_est_pkg::*;",
        "(",
        "    input  logic [SINE_INDEX_W-1:0] index,",
        "    output logic [      SINE_W-1:0] value",
        ");",
        "",
        "  always_comb begin",
        "    case (index)",
    ]
    for n, v in enumerate(values):
        lines.append("      9'd%d: value = 18'd%d;" % (n, v))
    lines += [
        "      default: value = '0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
    ]
    with open(path, "w") as fh:
        fh.write("\n".join(lines) + "\n")


def emit_pred(rows, path):
    lines = banner("cpd_est_pred_rom.sv",
                   "span-end predictors, generated by scripts/gen_est_filters.py")
    lines += [
        "module cpd_est_pred_rom",
        "  import cpd_est_pkg::*;",
        "(",
        "    input  logic  [PRED_POINT_W-1:0] point,",
        "    input  logic  [PRED_PILOT_W-1:0] pilot,",
        "    output coef_t                    coef",
        ");",
        "",
        "  logic [PRED_POINT_W+PRED_PILOT_W-1:0] address;",
        "",
        "  assign address = {point, pilot};",
        "",
        "  always_comb begin",
        "    case (address)",
    ]
    for t, row in enumerate(rows):
        for i, c in enumerate(row):
            lines.append("      7'd%d: coef = %s16'sd%d;" % (t * 16 + i, "-" if c < 0 else "", abs(c)))
    lines += [
        "      default: coef = '0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
    ]
    with open(path, "w") as fh:
        fh.write("\n".join(lines) + "\n")


def tables():
    return [filter_rows(cls) for cls in range(CLASSES)], sine_table()


def report(coefs):
    for cls in range(CLASSES):
        band = class_band(cls)
        worst = -999.0
        for row in range(1, ROWS):
            c = np.array(coefs[cls][row]) / (1 << COEF_FRAC)
            x = row / PHASES
            omega = np.linspace(-band * np.pi, band * np.pi, 2001)
            err = np.exp(1j * np.outer(omega, np.arange(TAPS) - CENTRE_TAP)) @ c - np.exp(1j * omega * x)
            worst = max(worst, 20 * math.log10(np.max(np.abs(err))))
        print("class %d band %.3f worst interpolation error %.1f dB, noise scales %d %d" % (
            cls, band, worst, leave_one_out_scale(cls, False), leave_one_out_scale(cls, True)))
        for near in (False, True):
            print("class %d %s row, two-dimensional noise scales by j %s" % (
                cls, "near" if near else "full",
                " ".join("%d" % leave_one_out_scale_2d(cls, near, j) for j in range(4))))


def main():
    coefs, sine = tables()
    if "--check" in sys.argv:
        report(coefs)
        return 0
    emit_coef(coefs, os.path.join(ROOT, "rtl", "est", "cpd_est_coef_rom.sv"))
    emit_sine(sine, os.path.join(ROOT, "rtl", "est", "cpd_est_sine_rom.sv"))
    emit_pred(predictor_rows(), os.path.join(ROOT, "rtl", "est", "cpd_est_pred_rom.sv"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
