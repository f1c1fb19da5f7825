# =============================================================================
# bt_est2d.py : bit-true two-dimensional estimation timeline
# =============================================================================

import numpy as np

from . import bt_eq
from . import bt_est
from . import bt_fft
from . import bt_fmt
from . import bt_pilot
from . import c2

HOLD = 3                         # data symbols held for the later pilots
HISTORY = 2 * c2.DY              # pilot history kept per run, in data symbols


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def live_cells(cfg):
    """Span cells inside Kmin to Kmax and outside every enabled notch."""
    k = cfg["window_start"] - c2.SPAN_MARGIN + np.arange(c2.SPAN_CELLS)
    live = (k >= cfg["kmin"]) & (k <= cfg["kmax"])
    for start, stop in cfg.get("notches", []):
        live &= ~((k >= start) & (k <= stop))
    return live


def aligned(value, exponent, target):
    """Pilot value of a symbol with this block exponent, at the target's exponent."""
    value = np.asarray(value, dtype=np.int64)
    shift = exponent - target
    if shift > 0:
        return value << shift
    if shift < 0:
        return bt_est.rnd(value, -shift)
    return value


def interpolate(j, earlier, later):
    """(j*L(n+j-4) + (4-j)*L(n+j)) / 4, rounded half away from zero."""
    return bt_est.rnd(j * np.asarray(earlier, dtype=np.int64)
                      + (c2.DY - j) * np.asarray(later, dtype=np.int64), 2)


# -----------------------------------------------------------------------------
# Timeline
# -----------------------------------------------------------------------------
class Timeline:
    """Symbol buffer, pilot history and output order in two-dimensional mode.

    arrive() takes released symbols in release order and returns the symbols
    that leave on that arrival, in output order. A data symbol leaves when
    the third data symbol after it arrives, or at a flush. A preamble leaves
    at once, ahead of the held data symbols.
    """

    def __init__(self, cfg, equalize=True):
        self.cfg = cfg
        self.equalize = equalize
        self.estimator = bt_est.Estimator(cfg)
        self.live = live_cells(cfg)
        self.k0 = cfg["window_start"] - c2.SPAN_MARGIN
        self.run = []                # data symbols since the last break, oldest first
        self.base = 0                # run index of self.run[0]
        self.held = []               # run indices waiting for later pilots
        self.last_l = None
        self.broken = True           # the first data symbol starts a run
        self.flushes = 0
        self.flushed_symbols = 0
        self.fallback_symbols = 0
        self.emitted = 0

    # Arriving symbol: classes, derotation and its own pilots
    def _prepare(self, entry):
        desc = entry["desc"]
        if desc["preamble"]:
            zero = np.zeros(c2.SPAN_CELLS, dtype=np.int64)
            entry["class_stream"] = (zero, zero)
            entry["span"] = bt_fft.span(*entry["mant"])
            return
        lmod = desc["lidx"] % c2.DY
        cls, sign = bt_pilot.class_stream(self.cfg, lmod, desc["gi128"], desc["rc_enable"])
        entry["class_stream"] = (cls, sign)
        y_i, y_q = bt_fft.span(*entry["mant"])
        entry["span"] = (y_i, y_q)

        s = np.arange(c2.SPAN_CELLS)
        m = s - c2.SPAN_HALF
        p_in = -(desc.get("cpe", 0) + 16 * ((desc.get("woff", 0) * m) % 4096))
        if np.any(p_in % (1 << 16)):
            yd_i, yd_q = bt_est.rotate(y_i, y_q, p_in)
        else:
            yd_i = np.asarray(y_i, dtype=np.int64)
            yd_q = np.asarray(y_q, dtype=np.int64)
        sgn = np.where(np.asarray(sign) == 1, -1, 1)
        dx = c2.dx_of(desc["gi128"])
        own = self.live & ((self.k0 + s) % (dx * c2.DY) == dx * lmod)
        entry["pilots"] = {
            "at": own,
            "l_i": sgn * bt_est.rnd(bt_est.LS_SCALE * yd_i, 17),
            "l_q": sgn * bt_est.rnd(bt_est.LS_SCALE * yd_q, 17),
        }

    def _symbol(self, index):
        return self.run[index - self.base]

    def _has(self, index, last):
        return self.base <= index <= last

    def _pilot(self, index, cells, exponent):
        entry = self._symbol(index)
        pilots = entry["pilots"]
        own = entry["desc"]["exponent"]
        return (aligned(pilots["l_i"][cells], own, exponent),
                aligned(pilots["l_q"][cells], own, exponent))

    # Grid values of held symbol n on every live Dx carrier
    def _grid(self, n, last):
        entry = self._symbol(n)
        desc = entry["desc"]
        dx = c2.dx_of(desc["gi128"])
        s = np.arange(c2.SPAN_CELLS)
        k = self.k0 + s
        cls = entry["class_stream"][0]
        carrier_lmod = (k % (dx * c2.DY)) // dx
        on_dx = self.live & (k % dx == 0)
        own_pilot = (cls == c2.CLS_CP) | (cls == c2.CLS_EDGE) | entry["pilots"]["at"]
        l_i = entry["pilots"]["l_i"].copy()
        l_q = entry["pilots"]["l_q"].copy()
        at = on_dx & ~own_pilot
        lmod = desc["lidx"] % c2.DY
        for j in range(1, c2.DY):
            cells = at & (carrier_lmod == (lmod + j) % c2.DY)
            if not np.any(cells):
                continue
            earlier = n + j - c2.DY
            later = n + j
            have_earlier = self._has(earlier, last)
            have_later = self._has(later, last)
            if have_earlier and have_later:
                a_i, a_q = self._pilot(earlier, cells, desc["exponent"])
                b_i, b_q = self._pilot(later, cells, desc["exponent"])
                l_i[cells] = interpolate(j, a_i, b_i)
                l_q[cells] = interpolate(j, a_q, b_q)
            else:
                l_i[cells], l_q[cells] = self._pilot(later if have_later else earlier, cells,
                                                     desc["exponent"])
        g0 = self.k0 % dx
        return {"period": dx, "g0": g0, "at": at, "l_i": l_i, "l_q": l_q}

    def _finish(self, entry, grid, mode):
        desc = entry["desc"]
        cls, sign = entry["class_stream"]
        y_i, y_q = entry["span"]
        est = self.estimator.symbol(desc, y_i, y_q, cls, sign, grid=grid)
        entry["est"] = est
        entry["cls"] = est["cls"]
        entry["i"], entry["q"], entry["weight"] = bt_eq.symbol(est, desc)
        entry["est_mode"] = mode
        entry["emit_index"] = self.emitted
        self.emitted += 1
        return entry

    def _emit(self, n, last, fallback):
        entry = self._symbol(n)
        if fallback:
            self.fallback_symbols += 1
            return self._finish(entry, None, "frequency-only")
        return self._finish(entry, self._grid(n, last), "two-dimensional")

    def _flush(self):
        """Held symbols leave with the pilots already received."""
        out = []
        if not self.held:
            return out
        last = self.base + len(self.run) - 1
        fallback = len(self.run) + self.base < c2.DY
        self.flushes += 1
        self.flushed_symbols += len(self.held)
        for n in self.held:
            entry = self._emit(n, last, fallback)
            entry["flushed"] = True
            out.append(entry)
        out[0]["flush_event"] = True
        self.held = []
        return out

    def arrive(self, entry):
        self._prepare(entry)
        desc = entry["desc"]
        if desc["preamble"]:
            if desc.get("flush"):
                self.broken = True
            return [self._finish(entry, None, "preamble")]

        out = []
        lidx = desc["lidx"]
        jump = self.last_l is not None and (lidx - self.last_l) % c2.DY != 1
        if desc.get("flush") or self.broken or jump:
            out.extend(self._flush())
            self.run = []
            self.base = 0
            self.broken = False
        self.last_l = lidx

        index = self.base + len(self.run)
        self.run.append(entry)
        self.held.append(index)
        if index >= HOLD:
            n = self.held.pop(0)
            out.append(self._emit(n, index, False))
        while len(self.run) > HISTORY:
            self.run.pop(0)
            self.base += 1
        return out


# -----------------------------------------------------------------------------
# Back end of the chain in two-dimensional mode
# -----------------------------------------------------------------------------
def back_end(released, cfg, equalize=True):
    """Fill est, cls, i, q and weight of the symbols that leave; return the beats.

    Symbols still held when the stimulus ends never leave. They get
    held = True and no data cell, so a case counts 0 cells for them.
    """
    timeline = Timeline(cfg, equalize)
    order = []
    for entry in released:
        order.extend(timeline.arrive(entry))
    for entry in released:
        entry.pop("class_stream", None)
        entry.pop("span", None)
        entry.pop("pilots", None)
        if "i" not in entry:
            zero = np.zeros(c2.SPAN_CELLS, dtype=np.int64)
            entry["held"] = True
            entry["cls"] = np.full(c2.SPAN_CELLS, c2.CLS_MARGIN, dtype=np.int64)
            entry["i"] = entry["q"] = entry["weight"] = zero
    return bt_fmt.beats(order, cfg["window_start"])
