#!/usr/bin/env python3
# =============================================================================
# check_classes.py : output carriers against the cell-class rule
# =============================================================================

import argparse
import json
import math
import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))),
                                "model"))

import regs  # noqa: E402

KL1 = 3408
S0_BITS = 8 * KL1
SPAN_MARGIN = 96
DY = 4
NUM_NOTCH = 8
OUT_SCALE = 2048.0
NEAR_INTERVALS = 8

# Table 21.63
CP_INDEX = frozenset((
    96, 216, 306, 390, 450, 486, 780, 804, 924, 1026, 1224, 1422, 1554, 1620, 1680,
    1902, 1956, 2016, 2142, 2220, 2310, 2424, 2466, 2736, 3048, 3126, 3156, 3228, 3294,
    3366))

CLASS_NAMES = ("MARGIN", "NULL", "EDGE", "CP", "SP", "RESERVED", "DATA")
MARGIN, NULL, EDGE, CP, SP, RESERVED, DATA = range(len(CLASS_NAMES))


# -----------------------------------------------------------------------------
# Configuration from the register script
# -----------------------------------------------------------------------------
def field(rmap, word, reg, name):
    mask = rmap.get("CPD_%s_%s_MASK" % (reg, name))
    shift = rmap.get("CPD_%s_%s_SHIFT" % (reg, name))
    return (word & mask) >> shift


def macro_address(rmap, name, index):
    params, body = rmap.macros[name]
    body = re.sub(r"(?<=[0-9a-fA-F])[uU]\b", "", body)
    body = re.sub(r"\b%s\b" % params[0], str(index), body)
    return int(eval(body, {"__builtins__": {}}, {}))


class Config:
    """The values that the register script leaves in the block at enable."""

    def __init__(self, path, rmap, automatic=False):
        written = {}
        for line in open(path):
            fields = line.split()
            if fields and fields[0] == "W":
                written[int(fields[1], 16)] = int(fields[2], 16)

        def reg(name):
            return written.get(rmap.get("CPD_%s_OFFSET" % name), rmap.get("CPD_%s_RESET" % name))

        ctrl = reg("CTRL")
        manual = field(rmap, ctrl, "CTRL", "MANUAL")
        if not field(rmap, ctrl, "CTRL", "ENABLE") or manual == automatic:
            raise ValueError("register script does not end enabled in %s mode" % (
                "automatic" if automatic else "manual"))
        self.gi128 = field(rmap, ctrl, "CTRL", "GI128")
        self.bw6 = field(rmap, ctrl, "CTRL", "BW6")
        self.rc_enable = field(rmap, ctrl, "CTRL", "RC_ENABLE")
        self.window_start = field(rmap, reg("WINDOW_START"), "WINDOW_START", "WINDOW_START")
        self.kmin = field(rmap, reg("KMIN"), "KMIN", "KMIN")
        self.kmax = field(rmap, reg("KMAX"), "KMAX", "KMAX")
        self.man_lmod = field(rmap, reg("MAN_CTRL"), "MAN_CTRL", "MAN_LMOD")
        self.dx = 24 if self.gi128 else 12

        enable = field(rmap, reg("NOTCH_ENABLE"), "NOTCH_ENABLE", "ENABLE")
        self.notches = []
        for n in range(NUM_NOTCH):
            if not enable >> n & 1:
                continue
            start = written.get(macro_address(rmap, "CPD_NOTCH_START_OFFSET", n), 0)
            stop = written.get(macro_address(rmap, "CPD_NOTCH_STOP_OFFSET", n), 0)
            start = field(rmap, start, "NOTCH_START", "START")
            stop = field(rmap, stop, "NOTCH_STOP", "STOP")
            # START above STOP counts as a disabled notch
            if start <= stop:
                self.notches.append((start, stop))

        # S0 words that were never written stay undefined, so a reserved
        # carrier that reads one is reported instead of guessed.
        self.s0 = {}
        for w in range(S0_BITS // 32):
            address = macro_address(rmap, "CPD_S0_OFFSET", w)
            if address in written:
                self.s0[w] = written[address]

    def s0_bit(self, entry):
        word = self.s0.get(entry // 32)
        if word is None:
            return None
        return word >> (entry % 32) & 1

    # First matching rule of the class table
    def cell_class(self, k, lmod):
        s = k - (self.window_start - SPAN_MARGIN)
        if s < SPAN_MARGIN or s > SPAN_MARGIN + KL1 - 1:
            return MARGIN
        if k < self.kmin or k > self.kmax:
            return NULL
        if any(start <= k <= stop for start, stop in self.notches):
            return NULL
        if k in (self.kmin, self.kmax):
            return EDGE
        if any(k in (start - 1, stop + 1) for start, stop in self.notches):
            return EDGE
        if k % KL1 in CP_INDEX:
            return CP
        if k % (self.dx * DY) == self.dx * lmod:
            return SP
        entry = (k % S0_BITS) - self.dx * lmod
        if self.rc_enable and entry >= 0:
            bit = self.s0_bit(entry)
            if bit is None:
                raise ValueError("carrier %d reads an S0 word the script never wrote" % k)
            if bit:
                return RESERVED
        return DATA

    def window(self):
        return range(self.window_start, self.window_start + KL1)

    def data_carriers(self, lmod):
        return [k for k in self.window() if self.cell_class(k, lmod) == DATA]

    def near_notch(self, k, reach):
        return any(start - reach <= k <= stop + reach for start, stop in self.notches)


def symbol_lmods(kinds, man_lmod):
    """l mod 4 of every data symbol in manual mode, None for a preamble."""
    lmods = []
    next_l = man_lmod
    for kind in kinds:
        if kind == "P":
            lmods.append(None)
            next_l = 0
            continue
        lmods.append(next_l % DY)
        next_l += 1
    return lmods


# In automatic mode l mod 4 of an output symbol is that of the sent symbol
# it was framed on, which the transmitter gives independently of the design.
def sent_lmods(meta):
    lmods = []
    for seq, kind in enumerate(meta["symbols"]):
        sent = meta.get("tx_of_seq", {}).get(str(seq))
        if kind != "D" or sent is None:
            lmods.append(None)
        else:
            lmods.append(meta["tx_lmod"][sent])
    return lmods


# -----------------------------------------------------------------------------
# Output log
# -----------------------------------------------------------------------------
class Beat:
    def __init__(self, tdata, tuser, tlast):
        self.i = self.signed16(tdata & 0xFFFF)
        self.q = self.signed16(tdata >> 16)
        self.k = (tuser >> 8) & 0xFFFFF
        self.seq = (tuser >> 28) & 0xFFFF
        self.preamble = (tuser >> 44) & 1
        self.weight = tuser & 0xFF
        self.tlast = tlast

    @staticmethod
    def signed16(value):
        return value - 0x10000 if value & 0x8000 else value


def read_runs(path):
    runs = [[]]
    for line in open(path):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "R":
            runs.append([])
            continue
        runs[-1].append(Beat(int(fields[0], 16), int(fields[1], 16), int(fields[2])))
    return runs


def split_symbols(run):
    symbols = []
    current = []
    for beat in run:
        current.append(beat)
        if beat.tlast:
            symbols.append((current, True))
            current = []
    if current:
        symbols.append((current, False))
    return symbols


def read_tx(path):
    cells = {}
    for line in open(path):
        fields = line.split()
        if len(fields) == 4:
            cells[(int(fields[0]), int(fields[1]))] = complex(float(fields[2]), float(fields[3]))
    return cells


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
class Checker:
    def __init__(self, config, meta):
        self.config = config
        self.meta = meta
        self.valid_cells = False
        self.kinds = meta["symbols"]
        if meta.get("auto"):
            self.lmods = sent_lmods(meta)
        else:
            self.lmods = symbol_lmods(self.kinds, config.man_lmod)
        self.data = [None if lmod is None else set(config.data_carriers(lmod))
                     for lmod in self.lmods]
        # data symbols that two-dimensional estimation still holds at the end
        self.held = set(meta.get("est2d_held", []))
        # manual symbols that the acquisition unit drops after their probe pass
        self.skipped = set(meta.get("agc_dropped", []))
        self.dropped = False
        self.errors = 0

    def fail(self, text):
        self.errors += 1
        if self.errors <= 40:
            print("FAIL " + text)

    def geometry(self):
        config = self.config
        print("window %d..%d, KMIN %d, KMAX %d, Dx %d, %s" % (
            config.window_start, config.window_start + KL1 - 1, config.kmin, config.kmax,
            config.dx, "6 MHz" if config.bw6 else "8 MHz"))
        for start, stop in config.notches:
            borders = []
            for k in (start - 1, stop + 1):
                where = "margin" if self.config.cell_class(k, 0) == MARGIN else "window"
                grid = "on Dx" if k % config.dx == 0 else "off Dx"
                borders.append("%d %s %s %s" % (k, CLASS_NAMES[config.cell_class(k, 0)],
                                                where, grid))
            nulled = sum(1 for k in range(start, stop + 1) if k % KL1 in CP_INDEX)
            print("notch %d..%d: borders %s, %d continual pilots nulled" % (
                start, stop, "; ".join(borders), nulled))

    # The model's count must agree with the class rule applied here
    def counts(self):
        expected = self.meta["cells_per_symbol"]
        for seq, carriers in enumerate(self.data):
            count = KL1 if carriers is None else len(carriers)
            if seq in self.held or seq in self.skipped or self.kinds[seq] == "-":
                count = 0
            if seq >= len(expected) or expected[seq] != count:
                self.fail("symbol %d: class rule gives %d cells, model %s" % (
                    seq, count, expected[seq] if seq < len(expected) else "none"))
        tally = {}
        for k in self.config.window():
            cls = self.config.cell_class(k, self.lmods[0] if self.lmods[0] is not None else 0)
            tally[CLASS_NAMES[cls]] = tally.get(CLASS_NAMES[cls], 0) + 1
        print("classes of symbol 0 in the window: " + ", ".join(
            "%s %d" % (name, tally.get(name, 0)) for name in CLASS_NAMES[1:]))

    def run(self, run, complete, name):
        for cells, closed in split_symbols(run):
            head = cells[0]
            where = "%s symbol %d" % (name, head.seq)
            if head.seq >= len(self.kinds):
                self.fail("%s: beyond the case's %d symbols" % (where, len(self.kinds)))
                continue
            if head.seq in self.held:
                self.fail("%s: left, the model holds it to the end" % where)
            carriers = self.data[head.seq]
            if carriers is None:
                wanted = set(self.config.window())
            else:
                wanted = carriers
            bad = 0
            for beat in cells:
                if beat.k in wanted:
                    continue
                bad += 1
                if bad <= 5:
                    lmod = self.lmods[head.seq] or 0
                    self.fail("%s: carrier %d of class %s left" % (
                        where, beat.k, CLASS_NAMES[self.config.cell_class(beat.k, lmod)]))
            if bad:
                self.fail("%s: %d cells on carriers that are not data" % (where, bad))
            if closed:
                missing = len(wanted - {beat.k for beat in cells})
                if missing:
                    self.fail("%s: %d data carriers never left" % (where, missing))
        if complete:
            seen = {cells[0].seq for cells, closed in split_symbols(run) if closed}
            missing = [(seq, kind) for seq, kind in enumerate(self.kinds)
                       if seq not in seen and seq not in self.held and seq not in self.skipped
                       and kind != "-" and (
                           self.data[seq] is None or self.data[seq])]
            # an overrun test loses one data symbol, which check_cells identifies
            if self.dropped and len(missing) == 1 and missing[0][1] == "D":
                print("%s: symbol %d lost to the overrun" % (name, missing[0][0]))
                missing = []
            for seq, kind in missing:
                self.fail("%s: symbol %d (%s) never left" % (name, seq, kind))

    def outer_mer(self, run, tx, width):
        """MER over the data cells within width carriers of either window edge."""
        low = self.config.window_start + width
        high = self.config.window_start + KL1 - width
        signal = error = 0.0
        used = 0
        for beat in run:
            sent = tx.get((beat.seq, beat.k))
            if beat.preamble or sent is None or low <= beat.k < high:
                continue
            if self.valid_cells and not beat.weight:
                continue
            signal += abs(sent) ** 2
            error += abs(complex(beat.i, beat.q) / OUT_SCALE - sent) ** 2
            used += 1
        if used == 0:
            return None, 0
        return (math.inf if error == 0.0 else 10.0 * math.log10(signal / error)), used

    def mer(self, run, tx, reach):
        sums = {"outside": [0.0, 0.0, 0], "near": [0.0, 0.0, 0]}
        for beat in run:
            sent = tx.get((beat.seq, beat.k))
            if beat.preamble or sent is None:
                continue
            if self.valid_cells and not beat.weight:
                continue
            group = sums["near" if self.config.near_notch(beat.k, reach) else "outside"]
            group[0] += abs(sent) ** 2
            group[1] += abs(complex(beat.i, beat.q) / OUT_SCALE - sent) ** 2
            group[2] += 1
        result = {}
        for key, (signal, error, used) in sums.items():
            if used == 0:
                result[key] = (None, 0)
            elif error == 0.0:
                result[key] = (math.inf, used)
            else:
                result[key] = (10.0 * math.log10(signal / error), used)
        return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True, help="case folder, absolute or from CPD_ROOT")
    parser.add_argument("--label", help="figure label, the case name by default")
    parser.add_argument("--mer-min", type=float,
                        help="MER threshold in dB over the cells outside the notch neighbourhood")
    parser.add_argument("--near", type=int,
                        help="neighbourhood of a notch in carriers (default 8 grid intervals)")
    parser.add_argument("--dropped", action="store_true",
                        help="one data symbol may be missing, lost to a forced overrun")
    parser.add_argument("--outer", type=int,
                        help="also give the MER over this many carriers at each window edge")
    parser.add_argument("--log", default="out_cells.txt")
    parser.add_argument("--valid-cells", action="store_true",
                        help="take the MER over the cells of nonzero weight")
    opts = parser.parse_args()

    root = os.environ.get("CPD_ROOT", ".")
    case_dir = opts.case if os.path.isabs(opts.case) else os.path.join(root, opts.case)
    label = opts.label or os.path.basename(os.path.normpath(case_dir))
    meta = json.load(open(os.path.join(case_dir, "meta.json")))
    config = Config(os.path.join(case_dir, "regs.txt"), regs.RegisterMap(),
                    automatic=bool(meta.get("auto")))
    checker = Checker(config, meta)
    checker.dropped = opts.dropped
    checker.valid_cells = opts.valid_cells
    reach = opts.near if opts.near is not None else NEAR_INTERVALS * config.dx * DY

    checker.geometry()
    checker.counts()
    runs = read_runs(opts.log)
    for index, run in enumerate(runs):
        checker.run(run, index == len(runs) - 1, "run %d" % index)

    if meta.get("auto"):
        # tx_cells.txt of an automatic case is indexed by sent symbol, not by
        # symbol count, so the MER is left to check_cells
        return finish(checker)
    tx = read_tx(os.path.join(case_dir, "tx_cells.txt"))
    result = checker.mer(runs[-1], tx, reach)
    print("notch neighbourhood: %d carriers beyond each notch" % reach)
    for key in ("outside", "near"):
        value, used = result[key]
        print("%s: %d data cells" % (key, used))
        if value is not None:
            print("FIGURE top_%s_mer_%s_db %.2f" % (label, key, value))
    if opts.outer:
        value, used = checker.outer_mer(runs[-1], tx, opts.outer)
        print("outer %d carriers each side: %d data cells" % (opts.outer, used))
        if value is None:
            checker.fail("no data cell in the outer %d carriers" % opts.outer)
        else:
            print("FIGURE top_%s_mer_outer%d_db %.2f" % (label, opts.outer, value))
    outside = result["outside"][0]
    if opts.mer_min is not None:
        if outside is None:
            checker.fail("no data cell outside the notch neighbourhood to measure MER on")
        elif outside < opts.mer_min:
            checker.fail("MER outside the notch neighbourhood %.2f dB below %.1f dB" % (
                outside, opts.mer_min))

    return finish(checker)


def finish(checker):
    if checker.errors:
        print("FAIL check_classes: %d errors" % checker.errors)
        return 1
    print("check_classes: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
