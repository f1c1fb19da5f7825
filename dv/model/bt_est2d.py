# =============================================================================
# bt_est2d.py : bit-true two-dimensional estimation timeline
# =============================================================================

import numpy as np

from . import bt_eq
from . import bt_est
from . import bt_fft
from . import bt_fmt
from . import bt_meas
from . import bt_pilot
from . import c2
from . import tx

HOLD = 3                         # data symbols held for the later pilots

# The idle flush comes after 2^17 clocks without a cell, 32,768 input samples at
# 128/7 MS/s. A symbol ends about one symbol period of input after its start.
IDLE_INPUT_SAMPLES = 32768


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
        return bt_est.sat(value << shift, 18)
    if shift < 0:
        return bt_est.rnd(value, -shift)
    return value


def interpolate(j, earlier, later):
    """(j*L(n+j-4) + (4-j)*L(n+j)) / 4, rounded half away from zero."""
    return bt_est.rnd(j * np.asarray(earlier, dtype=np.int64)
                      + (c2.DY - j) * np.asarray(later, dtype=np.int64), 2)


# -----------------------------------------------------------------------------
# Filter class from the measured delay spread
# -----------------------------------------------------------------------------
CLASS_LIMITS = {12: (None, 180, 116, 52), 24: (None, 90, 58, 26),
                48: (None, 33, 17, 1), 96: (None, 16, 8, 0)}
ECHO_DEFAULTS = {"echo_avg": 2, "echo_thresh": 80, "bin_width": 21}


def class_of(spread, period):
    """Largest class whose limit is at least the spread, 0 above every limit."""
    for c in (3, 2, 1):
        if CLASS_LIMITS[period][c] >= spread:
            return c
    return 0


class EchoClock:
    """Delay spread of the echo periods that the exported grids complete.

    A period applies from the next unflushed data symbol that the core starts after the
    symbol of its last grid, whatever its sequence number, so it survives a restart.
    """

    def __init__(self, cfg):
        self.opts = {key: cfg.get(key, value) for key, value in ECHO_DEFAULTS.items()}
        self.blocks = []
        self.periods = []            # (seq of the last block, spread)
        self.pending = 0

    def grid(self, seq, grid_i, grid_q):
        self.blocks.append(bt_meas.cir(grid_i, grid_q))
        profiles = bt_meas.echo_periods(self.blocks, self.opts["echo_avg"])
        if len(profiles) > len(self.periods):
            profile, reference = profiles[-1]
            result = bt_meas.evaluate_echo(profile, reference, self.opts["echo_thresh"],
                                           self.opts["bin_width"], len(profiles))
            self.periods.append((seq, result["DELAY_SPREAD"]))

    def spread(self):
        """Spread that applies to the data symbol starting now, None before the first
        evaluation."""
        return self.periods[-1][1] if self.periods else None


# -----------------------------------------------------------------------------
# Timeline
# -----------------------------------------------------------------------------
class Timeline:
    """Symbol buffer, pilot history and output order in two-dimensional mode.

    arrive() takes released symbols in release order and returns the symbols
    that leave on that arrival, in output order. end() is the idle flush
    after the last symbol.
    """

    def __init__(self, cfg):
        self.cfg = cfg
        self.estimator = bt_est.Estimator(cfg)
        self.echo = EchoClock(cfg)
        self.live = live_cells(cfg)
        self.k0 = cfg["window_start"] - c2.SPAN_MARGIN
        self.timeline = []           # data symbols of the current timeline by position
        self.held = []               # held data symbols of every timeline, oldest first
        self.previous = None         # previous data symbol of the current timeline
        self.flush_events = 0
        self.flushed_symbols = 0
        self.emitted = 0
        self.last_input = None
        self.last_run = None
        self.kept_spread = None      # spread of the last unflushed data symbol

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
        w = bt_est.derotation_offset(self.cfg, desc)
        p_in = -(desc.get("cpe", 0) + 16 * ((w * m) % 4096))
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

    @staticmethod
    def _pilot(entry, cells, exponent):
        pilots = entry["pilots"]
        own = entry["desc"]["exponent"]
        return (aligned(pilots["l_i"][cells], own, exponent),
                aligned(pilots["l_q"][cells], own, exponent))

    # Pilot values V of an emitted symbol on every live Dx carrier, from the
    # pilots its own timeline has received so far
    def _grid(self, entry):
        line = entry["line"]
        n = entry["position"]
        desc = entry["desc"]
        dx = c2.dx_of(desc["gi128"])
        lmod = desc["lidx"] % c2.DY
        k = self.k0 + np.arange(c2.SPAN_CELLS)
        comb = (k // dx) % c2.DY
        at = self.live & (k % dx == 0)
        l_i = entry["pilots"]["l_i"].copy()
        l_q = entry["pilots"]["l_q"].copy()
        last = len(line) - 1
        for j in range(1, c2.DY):
            cells = at & (comb == (lmod + j) % c2.DY)
            if not np.any(cells):
                continue
            later = n + j
            earlier = n + j - c2.DY
            have_later = later <= last
            have_earlier = earlier >= 0
            if have_earlier and have_later:
                e_i, e_q = self._pilot(line[earlier], cells, desc["exponent"])
                a_i, a_q = self._pilot(line[later], cells, desc["exponent"])
                l_i[cells] = interpolate(j, e_i, a_i)
                l_q[cells] = interpolate(j, e_q, a_q)
            elif have_later or have_earlier:
                l_i[cells], l_q[cells] = self._pilot(line[later if have_later else earlier],
                                                     cells, desc["exponent"])
            else:
                raise RuntimeError("symbol %d emitted in two dimensions without pilots on "
                                   "comb %d" % (entry["seq"], (lmod + j) % c2.DY))
        g0_own = (self.k0 - dx * lmod) % (dx * c2.DY)
        return {"period": dx, "g0": self.k0 % dx, "g0_own": g0_own, "at": at,
                "l_i": l_i, "l_q": l_q}

    def _class(self, entry, period, flushed):
        cfg = self.cfg
        if cfg.get("fclass_force", 0):
            return min(cfg.get("man_fclass", 0), 3)
        if flushed:
            spread = self.kept_spread
        else:
            spread = self.echo.spread()
            self.kept_spread = spread
        return 0 if spread is None else class_of(spread, period)

    def _finish(self, entry, two_d, flushed=False):
        desc = entry["desc"]
        cls, sign = entry["class_stream"]
        y_i, y_q = entry["span"]
        if desc["preamble"]:
            est = self.estimator.symbol(desc, y_i, y_q, cls, sign)
            mode = "preamble"
        else:
            dx = c2.dx_of(desc["gi128"])
            grid = self._grid(entry) if two_d else None
            fclass = self._class(entry, dx if two_d else dx * c2.DY, flushed)
            est = self.estimator.symbol(desc, y_i, y_q, cls, sign, pilot_grid=grid, fclass=fclass,
                                        held=entry.get("held_cell"),
                                        held_distance=bt_est.held_distance(entry),
                                        held_turn=bt_est.held_turn(entry),
                                        zone=entry.get("zone"))
            if not flushed:
                self.echo.grid(entry["seq"], est["grid_i"], est["grid_q"])
            mode = "two-dimensional" if two_d else "frequency-only"
            entry["fclass"] = fclass
        entry["est"] = est
        entry["cls"] = est["cls"]
        entry["i"], entry["q"], entry["weight"] = bt_eq.symbol(est, desc)
        entry["erased"] = bt_eq.erased(est, desc)
        entry["est_mode"] = mode
        entry["emit_index"] = self.emitted
        self.emitted += 1
        return entry

    # A closed timeline takes no further pilots. Its held symbols stay in the
    # buffer as flushed symbols and leave on later arrivals or at a flush.
    def _close(self):
        own = [entry for entry in self.held if entry["line"] is self.timeline]
        if own:
            self.flush_events += 1
            own[0]["flush_event"] = True
        for entry in own:
            entry["flushed"] = True
            entry["two_d"] = len(self.timeline) >= c2.DY
        self.timeline = []
        self.previous = None

    def _release(self, entry):
        """A flushed symbol exports no grid and keeps the spread of the last
        unflushed data symbol."""
        if entry.get("flushed"):
            self.flushed_symbols += 1
            return self._finish(entry, entry["two_d"], flushed=True)
        return self._finish(entry, True)

    def _flush(self):
        """Restart or idle flush: every held symbol leaves at once."""
        self._close()
        out = [self._release(entry) for entry in self.held]
        self.held = []
        return out

    def _idle_gap(self, entry):
        """True when no cell reaches the estimator for 2^17 clocks before this symbol."""
        start = entry.get("input_start")
        if start is None or self.last_input is None:
            return False
        return start - self.last_input > IDLE_INPUT_SAMPLES

    def arrive(self, entry):
        """Every symbol keeps the held cell and hold terms of its own window."""
        self._prepare(entry)
        desc = entry["desc"]
        out = []
        restarted = self.last_run is not None and entry.get("run", self.last_run) != self.last_run
        if self.held and (restarted or self._idle_gap(entry)):
            out.extend(self._flush())
        self.last_run = entry.get("run", self.last_run)
        if entry.get("input_start") is not None:
            self.last_input = entry["input_start"] + (
                (c2.FFT_N + c2.guard_len(desc["gi128"])) * tx.input_per_elementary(self.cfg["bw6"]))
        previous = self.previous
        brk = bool(desc.get("flush"))
        if not desc["preamble"] and previous is not None:
            brk = brk or (desc["lidx"] - previous["desc"]["lidx"]) % c2.DY != 1
            brk = brk or bool(desc["gi128"]) != bool(previous["desc"]["gi128"])
        if brk:
            self._close()
        if desc["preamble"]:
            out.append(self._finish(entry, False))
            return out

        entry["position"] = len(self.timeline)
        entry["line"] = self.timeline
        self.timeline.append(entry)
        if len(self.held) == HOLD:
            out.append(self._release(self.held.pop(0)))
        self.held.append(entry)
        self.previous = entry
        return out

    def end(self):
        return self._flush() if self.held else []


# -----------------------------------------------------------------------------
# Back end of the chain in two-dimensional mode
# -----------------------------------------------------------------------------
def back_end(released, cfg, equalize=True):
    """Fill est, cls, i, q and weight of the symbols that leave; return the beats.

    The symbols still held after the last one leave by the idle flush.
    A symbol that never leaves gets held = True and no data cell.
    """
    timeline = Timeline(cfg)
    order = []
    for entry in released:
        order.extend(timeline.arrive(entry))
    return close(released, order, timeline, cfg)


def close(released, order, timeline, cfg):
    """Idle flush after the last symbol and the beats of the symbols in output order."""
    order.extend(timeline.end())
    for entry in released:
        entry.pop("class_stream", None)
        entry.pop("span", None)
        entry.pop("pilots", None)
        entry.pop("line", None)
        if "i" not in entry:
            zero = np.zeros(c2.SPAN_CELLS, dtype=np.int64)
            entry["held"] = True
            entry["cls"] = np.full(c2.SPAN_CELLS, c2.CLS_MARGIN, dtype=np.int64)
            entry["i"] = entry["q"] = entry["weight"] = entry["erased"] = zero
    return bt_fmt.beats(order, cfg["window_start"])
