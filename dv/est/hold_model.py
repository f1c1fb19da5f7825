#!/usr/bin/env python3
# =============================================================================
# hold_model.py : symbol timeline reference and dump checker
# =============================================================================
"""Checks a tb_cpd_est_hold dump against the two-dimensional timeline rules.

The dump lists the configuration (C), every accepted input symbol (D header,
I cells), every emitted cell (O) and the final status (S). The expected output
is computed from the inputs alone, following the estimator datapath section
"Two-dimensional mode".
"""
import math
import sys

SPAN = 3600
MARGIN = 96
DY = 4
CLS_DATA = 6
LS_SCALE = 56174
ARRIVAL_CELLS = SPAN + 64
SINE = [round(65536 * math.sin(i * math.pi / 512)) for i in range(257)]


def rnd(value, shift):
    """Divide by 2^shift, rounding half away from zero."""
    magnitude = (abs(value) + (1 << (shift - 1))) >> shift
    return -magnitude if value < 0 else magnitude


def sat18(value):
    return max(-131072, min(131071, value))


def rotate(x_i, x_q, phase):
    phase %= 65536
    quadrant, index, residue = phase >> 14, (phase >> 6) & 255, phase & 63
    t = 25736 * residue
    c = SINE[256 - index] - ((t * SINE[index] + (1 << 27)) >> 28)
    d = SINE[index] + ((t * SINE[256 - index] + (1 << 27)) >> 28)
    c, d = [(c, d), (-d, c), (-c, -d), (d, -c)][quadrant]
    return sat18(rnd(x_i * c - x_q * d, 16)), sat18(rnd(x_i * d + x_q * c, 16))


def class_of(s, lmod):
    return (3 * s + lmod) % 8


def sign_of(s, lmod, gi128):
    return ((5 * s + 3 * lmod + gi128) >> 1) & 1


class Symbol:
    def __init__(self, fields):
        (self.seq, self.lidx, self.preamble, self.rc, self.gi128, self.cpe, self.woff,
         self.exponent, self.flush) = fields
        self.cells = []
        self.pos = 0
        self.pilots = {}
        self.line = None
        self.closed = False
        self.two_d = False
        self.last_pos = 0

    @property
    def lmod(self):
        return self.lidx % 4

    @property
    def dx(self):
        return 24 if self.gi128 else 12


class Timeline:
    def __init__(self, cfg):
        self.est_2d, window_start, self.kmin, self.kmax, notches, start, stop = cfg
        self.k0 = window_start - MARGIN
        self.notches = [(start, stop)] if notches else []
        self.out = []
        self.held = []
        self.timeline = []
        self.flush_events = 0
        self.flushed = 0
        self.two_d_last = 0

    def live(self, k):
        return self.kmin <= k <= self.kmax and not any(a <= k <= b for a, b in self.notches)

    def record_pilots(self, sym):
        for s, (y_i, y_q) in enumerate(sym.cells):
            k = self.k0 + s
            if k % sym.dx or (k // sym.dx) % 4 != sym.lmod or not self.live(k):
                continue
            ramp = (sym.woff * (s - 1800)) % 4096
            d_i, d_q = rotate(y_i, y_q, -(sym.cpe + 16 * ramp))
            sgn = -1 if sign_of(s, sym.lmod, sym.gi128) else 1
            sym.pilots[k] = (sgn * rnd(LS_SCALE * d_i, 17), sgn * rnd(LS_SCALE * d_q, 17))

    def aligned(self, pos, k, sym):
        """Pilot of timeline position pos at carrier k in units of sym's exponent."""
        source = sym.line[pos]
        shift = source.exponent - sym.exponent
        if shift >= 0:
            return tuple(sat18(v * (1 << shift)) for v in source.pilots[k])
        return tuple(rnd(v, -shift) for v in source.pilots[k])

    def emit(self, sym, two_d, last_pos, flushed=False):
        for s, (y_i, y_q) in enumerate(sym.cells):
            k = self.k0 + s
            pilot = None
            if two_d and k % sym.dx == 0 and self.live(k):
                j = ((k // sym.dx) % 4 - sym.lmod) % 4
                later = sym.pos + j
                earlier = later - 4
                a = self.aligned(later, k, sym) if later <= last_pos else None
                e = self.aligned(earlier, k, sym) if earlier >= 0 else None
                if a is not None and e is not None:
                    pilot = tuple(rnd(j * e[c] + (4 - j) * a[c], 2) for c in range(2))
                else:
                    pilot = a if a is not None else e
                assert pilot is not None
            if sym.preamble:
                cls, sign = CLS_DATA, 0
            else:
                cls, sign = class_of(s, sym.lmod), sign_of(s, sym.lmod, sym.gi128)
            self.out.append((sym.seq, s, y_i, y_q, cls, sign, int(two_d),
                             int(pilot is not None), pilot[0] if pilot else 0,
                             pilot[1] if pilot else 0, int(s == 0), int(s == SPAN - 1),
                             int(flushed)))
        if not sym.preamble:
            self.two_d_last = int(two_d)

    def close(self):
        """A break ends the timeline; its held symbols keep their own pilots."""
        open_held = [sym for sym in self.held if not sym.closed]
        self.flush_events += 1 if open_held else 0
        for sym in open_held:
            sym.closed = True
            sym.two_d = len(self.timeline) >= DY
            sym.last_pos = len(self.timeline) - 1
        self.timeline = []

    def emit_flushed(self, sym):
        self.emit(sym, sym.two_d, sym.last_pos, True)
        self.flushed += 1

    def flush(self):
        self.close()
        for sym in self.held:
            self.emit_flushed(sym)
        self.held = []

    def arrive(self, sym):
        if not self.est_2d:
            self.flush_events += sym.flush
            self.emit(sym, False, 0)
            return
        previous = self.timeline[-1] if self.timeline else None
        breaks = sym.flush or (not sym.preamble and previous is not None and (
            sym.lmod != (previous.lmod + 1) % 4 or sym.gi128 != previous.gi128))
        if breaks:
            self.close()
        if sym.preamble:
            self.emit(sym, False, 0)
            return
        sym.pos = len(self.timeline)
        sym.line = self.timeline
        self.timeline.append(sym)
        self.record_pilots(sym)
        if len(self.held) == 3:
            old = self.held.pop(0)
            if old.closed:
                self.emit_flushed(old)
            else:
                self.emit(old, True, sym.pos)
        self.held.append(sym)

    def idle(self):
        """An input pause longer than the idle limit flushes the held symbols."""
        if self.held:
            self.flush()


def main():
    cfg = None
    events = []
    symbols = []
    seen = []
    ends = []
    status = None
    for line in open(sys.argv[1]):
        fields = line.split()
        tag, values = fields[0], [int(v) for v in fields[1:]]
        if tag == "C":
            cfg = values
        elif tag == "D":
            symbols.append(Symbol(values))
            events.append(symbols[-1])
        elif tag == "G":
            events.append(None)
            ends.append(None)
        elif tag == "I":
            symbols[-1].cells.append((values[1], values[2]))
        elif tag == "O":
            # Pilot fields are defined only with pilot_valid
            if not values[7]:
                values[8] = values[9] = 0
            seen.append(tuple(values))
        elif tag == "E":
            ends.append(values[0])
        elif tag == "S":
            status = values
    model = Timeline(cfg)
    for sym in symbols:
        assert len(sym.cells) == SPAN, "symbol %d has %d cells" % (sym.seq, len(sym.cells))
    for event in events:
        if event is None:
            model.idle()
        else:
            model.arrive(event)
    model.idle()

    names = ("seq", "span", "i", "q", "cls", "sign", "two_d", "pilot_valid", "pilot_i",
             "pilot_q", "first", "last", "flushed")
    errors = 0
    for index, (want, got) in enumerate(zip(model.out, seen)):
        if want != got:
            errors += 1
            if errors <= 10:
                diff = ", ".join("%s %s/%s" % (n, w, g) for n, w, g in zip(names, want, got)
                                 if w != g)
                print("FAIL cell %d (seq %d span %d): expected/seen %s" %
                      (index, want[0], want[1], diff))
    if len(model.out) != len(seen):
        errors += 1
        print("FAIL %d cells expected, %d seen" % (len(model.out), len(seen)))
    expected_status = [model.flushed % 256, model.two_d_last, model.flush_events]
    if status != expected_status:
        errors += 1
        print("FAIL status flushed, two_d, flush events: expected %s, seen %s" %
              (expected_status, status))
    # Cells emitted while one symbol is taken, between pauses
    most = max([b - a for a, b in zip(ends, ends[1:]) if a is not None and b is not None],
               default=0)
    if most > ARRIVAL_CELLS:
        errors += 1
        print("FAIL %d cells emitted while one symbol arrived, at most %d allowed" %
              (most, ARRIVAL_CELLS))
    print("FIGURE hold_most_cells_per_arrival %d" % most)
    order = []
    for cell in model.out:
        if cell[1] == 0:
            order.append(cell[0])
    print("FIGURE hold_symbols_out %d" % len(order))
    print("FIGURE hold_two_d_symbols %d" % sum(1 for c in model.out if c[1] == 0 and c[6]))
    print("FIGURE hold_pilot_values %d" % sum(c[7] for c in model.out))
    print("FIGURE hold_flushed %d" % model.flushed)
    print("FIGURE hold_flush_events %d" % model.flush_events)
    print("order", " ".join(str(s) for s in order))
    if errors:
        print("FAIL %d mismatches" % errors)
        return 1
    print("PASS %d cells bit-exact" % len(seen))
    return 0


if __name__ == "__main__":
    sys.exit(main())
