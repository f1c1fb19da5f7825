#!/usr/bin/env python3
# =============================================================================
# gen_est_outlier.py : pilot outlier predictors of the channel estimator
# =============================================================================
"""Writes rtl/est/cpd_est_outlier_rom.sv, the complex predictors of a grid
entry from the eight entries before it, one row per bandwidth class. Entry t
(1 to 8) multiplies the sequence entry t places earlier.

Also writes rtl/est/cpd_est_outlier_fill_rom.sv, the interpolators that replace
an outlier from the eight entries before it and the two after it. Taps 0 to 7
multiply the entries 1 to 8 places earlier, taps 8 and 9 those 1 and 2 places
later.

And rtl/est/cpd_est_outlier_cut_rom.sv, the class-0 interpolators that leave
out the entry two places later (row 0) or one place later (row 1). Taps 0 to 7
multiply the entries 1 to 8 places earlier, tap 8 the later entry kept. The
estimator rotates them to the other classes.

And rtl/est/cpd_est_screen_rom.sv, the segment-end screen's predictors of a
point f/96 of a grid interval below the first of three grid pilots, from those
pilots before centring, f = 0 to 96. Tap t multiplies the pilot t places up.

Usage: python3 scripts/gen_est_outlier.py [--check]
"""
import os
import sys

import numpy as np

CLASSES = 4
TAPS = 8
FRAC = 14
WIDTH = 18
GRID_BAND = 0.75
BAND_MARGIN = 1.0 / 32.0
UPPER_WIDTH = 0.421875    # of pi, below the band's upper edge
RIDGE = 1e-7
POINTS = 801

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TARGET = os.path.join(ROOT, "rtl", "est", "cpd_est_outlier_rom.sv")
FILL_TARGET = os.path.join(ROOT, "rtl", "est", "cpd_est_outlier_fill_rom.sv")
FILL_LAGS = [-1, -2, -3, -4, -5, -6, -7, -8, 1, 2]
FILL_TAP_W = 4
CUT_TARGET = os.path.join(ROOT, "rtl", "est", "cpd_est_outlier_cut_rom.sv")
CUT_LAGS = ([-1, -2, -3, -4, -5, -6, -7, -8, 1], [-1, -2, -3, -4, -5, -6, -7, -8, 2])
SCREEN_TARGET = os.path.join(ROOT, "rtl", "est", "cpd_est_screen_rom.sv")
SCREEN_TAPS = 3
SCREEN_PHASES = 96
SCREEN_BAND = (-0.3984375, 0.0234375)   # of pi, the outlier band before centring


def rows():
    """Rounded (real, imaginary) coefficient lists per class, index t - 1."""
    table = []
    t = np.arange(1, TAPS + 1)
    for fclass in range(CLASSES):
        band = GRID_BAND * ((4 - fclass) / 4 + BAND_MARGIN) * np.pi
        omega = np.linspace(max(-band, band - UPPER_WIDTH * np.pi), band, POINTS)
        basis = np.exp(-1j * np.outer(omega, t))
        gram = basis.conj().T @ basis + RIDGE * POINTS * np.eye(TAPS)
        coef = np.linalg.solve(gram, basis.conj().T @ np.ones(POINTS))
        re = [int(v) for v in np.round(coef.real * (1 << FRAC))]
        im = [int(v) for v in np.round(coef.imag * (1 << FRAC))]
        table.append((re, im))
    return table


def fill_rows():
    """Rounded (real, imaginary) interpolator lists per class, in FILL_LAGS order."""
    table = []
    lags = np.array(FILL_LAGS)
    for fclass in range(CLASSES):
        band = GRID_BAND * ((4 - fclass) / 4 + BAND_MARGIN) * np.pi
        omega = np.linspace(max(-band, band - UPPER_WIDTH * np.pi), band, POINTS)
        basis = np.exp(1j * np.outer(omega, lags))
        gram = basis.conj().T @ basis + RIDGE * POINTS * np.eye(len(lags))
        coef = np.linalg.solve(gram, basis.conj().T @ np.ones(POINTS))
        re = [int(v) for v in np.floor(coef.real * (1 << FRAC) + 0.5)]
        im = [int(v) for v in np.floor(coef.imag * (1 << FRAC) + 0.5)]
        table.append((re, im))
    return table


def cut_rows():
    """Rounded (real, imaginary) class-0 interpolator lists, one per entry of CUT_LAGS."""
    table = []
    band = GRID_BAND * (1 + BAND_MARGIN) * np.pi
    omega = np.linspace(band - UPPER_WIDTH * np.pi, band, POINTS)
    for lags in CUT_LAGS:
        basis = np.exp(1j * np.outer(omega, np.array(lags)))
        gram = basis.conj().T @ basis + RIDGE * POINTS * np.eye(len(lags))
        coef = np.linalg.solve(gram, basis.conj().T @ np.ones(POINTS))
        re = [int(v) for v in np.floor(coef.real * (1 << FRAC) + 0.5)]
        im = [int(v) for v in np.floor(coef.imag * (1 << FRAC) + 0.5)]
        table.append((re, im))
    return table


def screen_rows():
    """Rounded (real, imaginary) predictor lists per fine phase f = 0 to 96."""
    table = []
    omega = np.linspace(SCREEN_BAND[0] * np.pi, SCREEN_BAND[1] * np.pi, POINTS)
    basis = np.exp(1j * np.outer(omega, np.arange(SCREEN_TAPS)))
    gram = basis.conj().T @ basis + RIDGE * POINTS * np.eye(SCREEN_TAPS)
    for phase in range(SCREEN_PHASES + 1):
        target = np.exp(-1j * omega * phase / SCREEN_PHASES)
        coef = np.linalg.solve(gram, basis.conj().T @ target)
        re = [int(v) for v in np.floor(coef.real * (1 << FRAC) + 0.5)]
        im = [int(v) for v in np.floor(coef.imag * (1 << FRAC) + 0.5)]
        table.append((re, im))
    return table


def literal(value):
    return ("-%d'sd%d" % (WIDTH, -value)) if value < 0 else ("%d'sd%d" % (WIDTH, value))


def render():
    lines = [
        "// " + "=" * 77,
        "// cpd_est_outlier_rom.sv : pilot outlier predictors, generated by scripts/gen_est_outlier.py",
        "// " + "=" * 77,
        "",
        "module cpd_est_outlier_rom",
        "  import cpd_est_pkg::*;",
        "(",
        "    input  logic        [FCLASS_SEL_W-1:0] fclass,",
        "    input  logic        [             2:0] tap,",
        "    output logic signed [            17:0] coef_re,",
        "    output logic signed [            17:0] coef_im",
        ");",
        "",
        "  logic [FCLASS_SEL_W+2:0] address;",
        "",
        "  assign address = {fclass, tap};",
        "",
        "  always_comb begin",
        "    case (address)",
    ]
    for fclass, (re, im) in enumerate(rows()):
        for t in range(TAPS):
            address = fclass * TAPS + t
            lines.append("      5'd%d: begin" % address)
            lines.append("        coef_re = %s;" % literal(re[t]))
            lines.append("        coef_im = %s;" % literal(im[t]))
            lines.append("      end")
    lines += [
        "      default: begin",
        "        coef_re = '0;",
        "        coef_im = '0;",
        "      end",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def render_fill():
    address_w = 2 + FILL_TAP_W
    lines = [
        "// " + "=" * 77,
        "// cpd_est_outlier_fill_rom.sv : outlier interpolators, generated by scripts/gen_est_outlier.py",
        "// " + "=" * 77,
        "",
        "module cpd_est_outlier_fill_rom",
        "  import cpd_est_pkg::*;",
        "(",
        "    input  logic        [FCLASS_SEL_W-1:0] fclass,",
        "    input  logic        [             %d:0] tap," % (FILL_TAP_W - 1),
        "    output logic signed [            17:0] coef_re,",
        "    output logic signed [            17:0] coef_im",
        ");",
        "",
        "  logic [FCLASS_SEL_W+%d:0] address;" % (FILL_TAP_W - 1),
        "",
        "  assign address = {fclass, tap};",
        "",
        "  always_comb begin",
        "    case (address)",
    ]
    for fclass, (re, im) in enumerate(fill_rows()):
        for t in range(len(FILL_LAGS)):
            address = (fclass << FILL_TAP_W) + t
            lines.append("      %d'd%d: begin" % (address_w, address))
            lines.append("        coef_re = %s;" % literal(re[t]))
            lines.append("        coef_im = %s;" % literal(im[t]))
            lines.append("      end")
    lines += [
        "      default: begin",
        "        coef_re = '0;",
        "        coef_im = '0;",
        "      end",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def render_cut():
    lines = [
        "// " + "=" * 77,
        "// cpd_est_outlier_cut_rom.sv : shortened outlier interpolators, generated by scripts/gen_est_outlier.py",
        "// " + "=" * 77,
        "",
        "module cpd_est_outlier_cut_rom (",
        "    input  logic               row,",
        "    input  logic        [ 3:0] tap,",
        "    output logic signed [17:0] coef_re,",
        "    output logic signed [17:0] coef_im",
        ");",
        "",
        "  logic [4:0] address;",
        "",
        "  assign address = {row, tap};",
        "",
        "  always_comb begin",
        "    case (address)",
    ]
    for row, (re, im) in enumerate(cut_rows()):
        for t in range(len(CUT_LAGS[row])):
            lines.append("      5'd%d: begin" % ((row << 4) + t))
            lines.append("        coef_re = %s;" % literal(re[t]))
            lines.append("        coef_im = %s;" % literal(im[t]))
            lines.append("      end")
    lines += [
        "      default: begin",
        "        coef_re = '0;",
        "        coef_im = '0;",
        "      end",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def render_screen():
    lines = [
        "// " + "=" * 77,
        "// cpd_est_screen_rom.sv : segment-end screen predictors, generated by scripts/gen_est_outlier.py",
        "// " + "=" * 77,
        "",
        "module cpd_est_screen_rom",
        "  import cpd_est_pkg::*;",
        "(",
        "    input  logic        [SCREEN_PHASE_W-1:0] phase,",
        "    input  logic        [               1:0] tap,",
        "    output logic signed [              17:0] coef_re,",
        "    output logic signed [              17:0] coef_im",
        ");",
        "",
        "  logic [SCREEN_PHASE_W+1:0] address;",
        "",
        "  assign address = {phase, tap};",
        "",
        "  always_comb begin",
        "    case (address)",
    ]
    for phase, (re, im) in enumerate(screen_rows()):
        for t in range(SCREEN_TAPS):
            lines.append("      9'd%d: begin" % ((phase << 2) + t))
            lines.append("        coef_re = %s;" % literal(re[t]))
            lines.append("        coef_im = %s;" % literal(im[t]))
            lines.append("      end")
    lines += [
        "      default: begin",
        "        coef_re = '0;",
        "        coef_im = '0;",
        "      end",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def main():
    outputs = ((TARGET, render()), (FILL_TARGET, render_fill()),
               (CUT_TARGET, render_cut()), (SCREEN_TARGET, render_screen()))
    limit = 1 << (WIDTH - 1)
    for re, im in rows() + fill_rows() + cut_rows() + screen_rows():
        if max(abs(v) for v in re + im) >= limit:
            print("coefficient beyond %d bits" % WIDTH)
            return 1
    if "--check" in sys.argv[1:]:
        for target, text in outputs:
            if not os.path.exists(target) or open(target).read() != text:
                print("%s differs from its generator" % os.path.relpath(target, ROOT))
                return 1
        return 0
    for target, text in outputs:
        with open(target, "w") as fh:
            fh.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
