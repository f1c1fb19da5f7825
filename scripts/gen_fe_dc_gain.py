#!/usr/bin/env python3
# =============================================================================
# gen_fe_dc_gain.py : held-pilot share tables of the DC report
# =============================================================================
"""Writes the two constant tables of the front-end DC report.

rtl/fe/cpd_fe_dc_offset_rom.sv: W(u), the gain of a tuner DC into the held
carrier times the share of the carrier's own mean in M, for a held carrier u/64
of a carrier above 0 Hz, relative to the carrier at 0 Hz.
rtl/fe/cpd_fe_dc_turn_rom.sv: G(v), the share of the held pilot in M at the
point where a ratio is applied, for a pilot at 0 Hz whose phase steps by v/128
turn per period (one symbol for a continual pilot, four for a scattered one).

Both come from the front-end datapath, section DC reports: M gains 2^-14 per
input sample, a symbol has (4096 + 64) r input samples with r = 2 (8 MHz) or
8/3 (6 MHz), and the ratio of symbol s is applied at sample J - 1 with
J = 16 + L (4096 + 64) r from the first guard sample of s. Values are Q1.14,
rounded to nearest.

Usage: python3 scripts/gen_fe_dc_gain.py                 write both tables
       python3 scripts/gen_fe_dc_gain.py --check DUMP    compare a simulation dump of every
                                                         index (lines "offset|turn index i q")
"""
import math
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

FFT_SIZE = 4096
GUARD = 64
MEAN_LOG2 = 14
NCO_LEAD = 16
TAIL = 32 << MEAN_LOG2
FRAC = 14
OFFSET_STEPS = 64
TURN_STEPS = 128
RATES = (2.0, 8.0 / 3.0)
LEADS = (4, 8)


# -----------------------------------------------------------------------------
# Pilot share of the mean
# -----------------------------------------------------------------------------
def symbol_sums(delta, rate, lead):
    """Weighted sums of a unit held pilot per symbol n, relative to symbol s (n = 0)."""
    useful = FFT_SIZE * rate
    guard = GUARD * rate
    period = useful + guard
    last = int(math.floor(lead * period)) + NCO_LEAD - 2
    index = np.arange(last - TAIL, last + 1, dtype=np.float64)
    weight = 2.0 ** -MEAN_LOG2 * (1.0 - 2.0 ** -MEAN_LOG2) ** (last - index)
    symbol = np.floor(index / period)
    inside = index - symbol * period - guard
    tone = weight * np.exp(2j * np.pi * delta * inside / useful)
    first = int(symbol[0])
    sums = np.zeros(int(symbol[-1]) - first + 1, dtype=np.complex128)
    np.add.at(sums, (symbol - first).astype(np.int64), tone)
    return first, sums


def share(delta, turn, continual, rate, lead):
    """Pilot content of M at the apply point, per unit pilot of symbol s."""
    first, sums = symbol_sums(delta, rate, lead)
    n = np.arange(first, first + len(sums))
    if continual:
        return complex(np.sum(sums * np.exp(2j * np.pi * turn * n)))
    present = (n % 4) == 0
    return complex(np.sum(sums[present] * np.exp(2j * np.pi * turn * n[present] / 4)))


def leak(delta):
    """Gain of a tuner DC into the held carrier per unit pilot."""
    t = np.arange(FFT_SIZE)
    return complex(np.mean(np.exp(-2j * np.pi * delta * t / FFT_SIZE)))


def offset_table(rate):
    base = share(0.0, 0.0, True, rate, LEADS[0])
    return [leak(u / OFFSET_STEPS) * share(u / OFFSET_STEPS, 0.0, True, rate, LEADS[0]) / base
            for u in range(OFFSET_STEPS + 1)]


def turn_table(rate, lead, continual):
    return [share(0.0, v / TURN_STEPS, continual, rate, lead) for v in range(TURN_STEPS)]


def quantize(value):
    top = (1 << 15) - 1
    return tuple(max(-top - 1, min(top, int(math.floor(part * (1 << FRAC) + 0.5))))
                 for part in (value.real, value.imag))


# -----------------------------------------------------------------------------
# Output
# -----------------------------------------------------------------------------
def literal(value):
    return "16'sd%d" % value if value >= 0 else "-16'sd%d" % -value


def emit(name, text, select, entries, path):
    rule = "// " + "=" * 77
    width = len(select)
    lines = [rule, "// %s : %s" % (name, text), rule, "",
             "module %s (" % name[:-3],
             "    input  logic        [%2d:0] index," % (width - 1),
             "    output logic signed [15:0] value_i,",
             "    output logic signed [15:0] value_q",
             ");",
             "",
             "  always_comb begin",
             "    case (index)"]
    for code, (value_i, value_q) in entries:
        lines.append("      %d'd%d: begin" % (width, code))
        lines.append("        value_i = %s;" % literal(value_i))
        lines.append("        value_q = %s;" % literal(value_q))
        lines.append("      end")
    lines += ["      default: begin", "        value_i = '0;", "        value_q = '0;",
              "      end", "    endcase", "  end", "", "endmodule"]
    with open(path, "w") as fh:
        fh.write("\n".join(lines) + "\n")


def offset_entries():
    """Index {bw6, u}, u = 0 to 64 in 7 bits."""
    entries = []
    for mode, rate in enumerate(RATES):
        for u, value in enumerate(offset_table(rate)):
            entries.append(((mode << 7) | u, quantize(value)))
    return entries


def turn_entries():
    """Index {bw6, two_d, continual, v}, v = 0 to 127."""
    entries = []
    for mode, rate in enumerate(RATES):
        for two_d, lead in enumerate(LEADS):
            for continual in (0, 1):
                for v, value in enumerate(turn_table(rate, lead, bool(continual))):
                    code = (((mode << 2) | (two_d << 1) | continual) << 7) | v
                    entries.append((code, quantize(value)))
    return entries


def check(path):
    """Every index of both tables against the computed entries, 0 where none is listed."""
    expected = {}
    for table, entries, width in (("offset", offset_entries(), 8), ("turn", turn_entries(), 10)):
        listed = dict(entries)
        for code in range(1 << width):
            expected[(table, code)] = listed.get(code, (0, 0))
    seen = {}
    with open(path) as fh:
        for line in fh:
            fields = line.split()
            if len(fields) != 4 or fields[0] not in ("offset", "turn"):
                print("FAIL unparsed line: %r" % line)
                return 1
            seen[(fields[0], int(fields[1]))] = (int(fields[2]), int(fields[3]))
    errors = 0
    for key, value in sorted(expected.items()):
        if seen.get(key) != value:
            errors += 1
            if errors <= 10:
                print("FAIL %s %d: read %s, computed %s" % (key[0], key[1], seen.get(key), value))
    print("%d entries compared, %d differ" % (len(expected), errors))
    return 1 if errors or len(seen) != len(expected) else 0


def main():
    if sys.argv[1:2] == ["--check"] and len(sys.argv) == 3:
        return check(sys.argv[2])
    emit("cpd_fe_dc_offset_rom.sv", "DC gain by offset, generated by scripts/gen_fe_dc_gain.py",
         "x" * 8, offset_entries(), os.path.join(ROOT, "rtl", "fe", "cpd_fe_dc_offset_rom.sv"))
    emit("cpd_fe_dc_turn_rom.sv", "pilot share by turn, generated by scripts/gen_fe_dc_gain.py",
         "x" * 10, turn_entries(), os.path.join(ROOT, "rtl", "fe", "cpd_fe_dc_turn_rom.sv"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
