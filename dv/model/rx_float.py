# =============================================================================
# rx_float.py : floating-point receiver at known timing and offset
# =============================================================================

import numpy as np

from . import bt_pilot
from . import c2
from . import channel

PREAMBLE_RATIO = 2.5     # CP power over mean window power below this is a preamble
RIDGE = 1e-4             # least-squares regularization, relative to pilot count
OUTLIER = 30.0           # pilot residual over the median residual that is dropped
DELAY_MARGIN = 6         # elementary samples fitted either side of the channel


# -----------------------------------------------------------------------------
# Front end and FFT
# -----------------------------------------------------------------------------
def front_end(i, q, nco=0, step=2 << 28, phase=0.0, count=None):
    """Mix by the NCO word and resample to the elementary rate.

    Input sample n is multiplied by exp(-j*2*pi*nco*n/2^24). Elementary sample
    m is taken at input position phase + m*step/2^28.
    """
    x = np.asarray(i, dtype=float) + 1j * np.asarray(q, dtype=float)
    n = np.arange(len(x))
    if nco:
        x = x * np.exp(-2j * np.pi * (nco / float(1 << 24)) * n)
    step_f = step / float(1 << 28)
    if count is None:
        count = int((len(x) - 1 - phase - 32) / step_f)
    pos = phase + step_f * np.arange(count)
    whole = np.round(pos)
    if np.allclose(pos, whole, atol=1e-12, rtol=0):
        return x[whole.astype(np.int64)]
    return channel.interpolate(x, pos, half=48, beta=9.0)


def symbol_span(elem, start):
    """Span cells (3600) of the FFT taken at elementary sample 'start'."""
    spec = np.fft.fft(elem[start:start + c2.FFT_N])
    return spec[c2.span_bins()]


def is_preamble(span, cfg):
    k = c2.span_carriers(cfg["window_start"])
    cls = c2.signal_classes(k, 0, cfg)
    win = np.zeros(c2.SPAN_CELLS, dtype=bool)
    win[c2.SPAN_MARGIN:c2.SPAN_MARGIN + c2.KL1] = True
    cp = win & (cls == c2.CLS_CP)
    live = win & (cls != c2.CLS_NULL)
    if not cp.any():
        return False
    ratio = np.mean(np.abs(span[cp]) ** 2) / np.mean(np.abs(span[live]) ** 2)
    return ratio < PREAMBLE_RATIO


# -----------------------------------------------------------------------------
# Channel estimate
# -----------------------------------------------------------------------------
def segments(cls_signal):
    """Runs of non-NULL span carriers: [first, last] index pairs."""
    live = cls_signal != c2.CLS_NULL
    edges = np.diff(np.concatenate([[0], live.astype(int), [0]]))
    starts = np.where(edges == 1)[0]
    stops = np.where(edges == -1)[0] - 1
    return list(zip(starts, stops))


def delay_window(gi128, backoff, spread=0.0):
    """Delays fitted by the estimator: the channel's own spread plus the
    window back-off and a few samples for the tuner filter, capped below
    the alias limit of the Dx*Dy grid."""
    grid = c2.dx_of(gi128) * c2.DY
    lo = backoff - DELAY_MARGIN
    width = int(np.ceil(spread)) + 2 * DELAY_MARGIN + 1
    width = min(width, int(0.9 * c2.FFT_N / grid))
    return np.arange(lo, lo + width)


def estimate(span, cls_signal, k, delays):
    """Least-squares fit of a delay-limited channel to the pilots, per segment.

    Returns (H over the span, pilot residual power in H units, pilot count,
    degrees of freedom used).
    """
    h_est = np.zeros(c2.SPAN_CELLS, dtype=complex)
    pil = c2.is_pilot(cls_signal)
    ref = np.zeros(c2.SPAN_CELLS)
    ref[pil] = c2.pilot_value(k[pil])
    m = np.arange(c2.SPAN_CELLS) - c2.SPAN_HALF
    resid = 0.0
    n_pil = 0
    dof = 0
    for first, last in segments(cls_signal):
        idx = np.arange(first, last + 1)
        p_idx = idx[pil[idx]]
        if len(p_idx) == 0:
            continue
        mid = 0.5 * (m[first] + m[last])
        basis = lambda mm: np.exp(-2j * np.pi * np.outer(mm - mid, delays) / c2.FFT_N)
        a = basis(m[p_idx])
        obs = span[p_idx] / ref[p_idx]
        keep = np.ones(len(p_idx), dtype=bool)
        for _ in range(2):
            ak = a[keep]
            lam = RIDGE * len(ak)
            coef = np.linalg.solve(ak.conj().T @ ak + lam * np.eye(len(delays)),
                                   ak.conj().T @ obs[keep])
            err = np.abs(a @ coef - obs) ** 2
            # drop pilots hit by ingress, then fit again
            keep = err < OUTLIER * max(np.median(err), 1e-30)
            if keep.sum() <= len(delays):
                break
        h_est[idx] = basis(m[idx]) @ coef
        resid += np.sum(err[keep])
        n_pil += int(keep.sum())
        dof += min(len(delays), int(keep.sum()))
    return h_est, resid, n_pil, dof


# -----------------------------------------------------------------------------
# Receiver
# -----------------------------------------------------------------------------
def receive(i, q, cfg, man_timing, n_symbols, nco=0, step=2 << 28, phase=0.0,
            backoff=0, spread=0.0, preambles=None):
    """Equalized cells of every framed symbol.

    preambles: list of known preamble flags, or None to detect them from the
    continual-pilot power. spread: delay of the latest echo in elementary
    samples. Returns a list of per-symbol dicts.
    """
    ng = c2.guard_len(cfg["gi128"])
    ts = c2.FFT_N + ng
    elem = front_end(i, q, nco=nco, step=step, phase=phase)
    k = c2.span_carriers(cfg["window_start"])
    delays = delay_window(cfg["gi128"], backoff, spread)
    lmod = cfg.get("man_lmod", 0)
    out = []
    for seq in range(n_symbols):
        start = man_timing + seq * ts
        span = symbol_span(elem, start)
        pre = is_preamble(span, cfg) if preambles is None else preambles[seq]
        sym = {"seq": seq, "preamble": pre, "span": span}
        if pre:
            sym["lmod"] = None
            lmod = 0
            out.append(sym)
            continue
        cls_sig = c2.signal_classes(k, lmod, cfg)
        cls_span = c2.span_classes(lmod, cfg)
        h_est, resid, n_pil, dof = estimate(span, cls_sig, k, delays)
        noise_h = resid / max(n_pil - dof, 1)
        sigma2 = noise_h * c2.PILOT_AMP ** 2
        data = cls_span == c2.CLS_DATA
        with np.errstate(divide="ignore", invalid="ignore"):
            eq = np.where(np.abs(h_est) > 0, span / h_est, 0.0)
            snr = np.abs(h_est) ** 2 / max(sigma2, 1e-30)
        weight = np.clip(np.round(4 * 10 * np.log10(np.maximum(snr, 1e-30))), 0, 255)
        sym.update({"lmod": lmod, "h": h_est, "sigma2": sigma2, "cls": cls_span,
                    "data_idx": np.where(data)[0], "k": k[data], "cells": eq[data],
                    "weight": weight[data].astype(int)})
        lmod = (lmod + 1) % c2.DY
        out.append(sym)
    return out


def mer_db(rx_symbols, tx_symbols):
    """MER over the data cells of the data symbols, against the sent cells."""
    err = 0.0
    ref = 0.0
    for rsym, tsym in zip(rx_symbols, tx_symbols):
        if rsym["preamble"]:
            continue
        sent = dict(zip(tsym["k"].tolist(), tsym["cells"].tolist()))
        tx_cells = np.array([sent[int(kk)] for kk in rsym["k"]])
        err += np.sum(np.abs(rsym["cells"] - tx_cells) ** 2)
        ref += np.sum(np.abs(tx_cells) ** 2)
    return 10 * np.log10(ref / err) if err > 0 else float("inf")


# -----------------------------------------------------------------------------
# The design's frequency-only estimator in floating point
# -----------------------------------------------------------------------------
SLOPE_PILOTS = 5


class DesignEstimator:
    """Grid interpolation, virtual points and CP noise of the datapath section,
    with exact arithmetic in place of the fixed-point steps."""

    def __init__(self, cfg, fclass=0):
        from . import bt_est
        self.cfg = cfg
        self.fclass = fclass
        self.rows = bt_est.rows()[fclass] / 16384.0
        self.pred = bt_est.predictor() / 4096.0
        self.held = None
        self.group = [None] * 75
        self.glob = None

    def _sigma2(self):
        out = np.zeros(c2.SPAN_CELLS)
        for s in range(c2.SPAN_CELLS):
            g = self.group[s // 48]
            out[s] = g if g is not None else (self.glob if self.glob is not None else 0.0)
        return out

    def symbol(self, span, lidx, gi128, flush=False):
        cfg = self.cfg
        if flush:
            self.held = None
        sigma2 = self._sigma2()
        period = 96 if gi128 else 48
        dx = c2.dx_of(gi128)
        tau = (c2.guard_len(gi128) // 8) * (4 - self.fclass)
        k0 = cfg["window_start"] - c2.SPAN_MARGIN
        g0 = (k0 - dx * (lidx % 4)) % period
        cls = c2.span_classes(lidx % 4, cfg)
        s = np.arange(c2.SPAN_CELLS)
        k = k0 + s
        sig = c2.signal_classes(k, lidx % 4, cfg)
        pil = c2.is_pilot(sig)
        ls = np.zeros(c2.SPAN_CELLS, dtype=complex)
        ls[pil] = span[pil] / c2.pilot_value(k[pil])
        live = (k >= cfg["kmin"]) & (k <= cfg["kmax"])
        for start, stop in cfg.get("notches", []):
            live &= ~((k >= start) & (k <= stop))
        h_est = np.zeros(c2.SPAN_CELLS, dtype=complex)

        def centre(x):
            return np.exp(2j * np.pi * tau * (np.asarray(x) - c2.SPAN_HALF) / c2.FFT_N)

        for a, b in segments(np.where(live, c2.CLS_DATA, c2.CLS_NULL)):
            q_f = -(-(a + g0) // period)
            q_l = (b + g0) // period
            inner = np.arange(q_f, q_l + 1) * period - g0
            pilots = ls[inner]
            ends = []
            for side in (0, 1):
                own, far = (a, b) if side == 0 else (b, a)
                if sig[own] == c2.CLS_EDGE:
                    ends.append((ls[own], own))
                elif len(inner):
                    ends.append((pilots[0] if side == 0 else pilots[-1],
                                 inner[0] if side == 0 else inner[-1]))
                elif sig[far] == c2.CLS_EDGE:
                    ends.append((ls[far], far))
                else:
                    ends.append((0.0, own))
            n = min(len(pilots), SLOPE_PILOTS)
            if n >= 2:
                left_sum = np.sum(pilots[:n - 1] * np.conj(pilots[1:n]))
                right_sum = np.conj(np.sum(pilots[-n:-1] * np.conj(pilots[-n + 1:])))
                theta = (np.angle(left_sum) / (2 * np.pi), np.angle(right_sum) / (2 * np.pi))
            else:
                theta = (0.0, 0.0)
            grid = np.arange(q_f - 8, q_l + 9)
            x = grid * period - g0
            seq = np.empty(len(grid), dtype=complex)
            for idx, gidx in enumerate(grid):
                if gidx < q_f or gidx > q_l:
                    side = 0 if gidx < q_f else 1
                    value, where = ends[side]
                    turns = theta[side] * abs(x[idx] - where) / period
                    seq[idx] = value * np.exp(2j * np.pi * turns)
                else:
                    seq[idx] = ls[x[idx]]
            seq *= centre(x)

            # span-end prediction at GI 1/64, class 0
            if period == 48 and self.fclass == 0 and len(inner) >= 14:
                pred = self.pred
                if a == 0 and sig[a] != c2.CLS_EDGE:
                    seq[7::-1] = pred @ seq[8:22]
                if b == c2.SPAN_CELLS - 1 and sig[b] != c2.CLS_EDGE:
                    last = len(grid) - 9
                    seq[last + 1:last + 9] = pred @ seq[last:last - 14:-1]
            cells = np.arange(a, b + 1)
            q = (cells + g0) // period
            f = ((cells + g0) % period) * 96 // period
            taps = seq[(q - 7 - (q_f - 8))[:, None] + np.arange(16)[None, :]]
            flip = f > 48
            coef = self.rows[np.where(flip, 96 - f, f)]
            coef = np.where(flip[:, None], coef[:, ::-1], coef)
            h_est[cells] = np.sum(coef * taps, axis=1) / centre(cells)

        cp = np.where(cls == c2.CLS_CP)[0]
        values = span[cp]
        if self.held is not None and len(self.held) == len(values):
            for n, sp in enumerate(cp):
                e = abs(values[n] - self.held[n]) ** 2 / 2.0
                g = sp // 48
                old = self.group[g]
                self.group[g] = e if old is None else old + (e - old) / 4.0
                old = self.glob
                self.glob = e if old is None else old + (e - old) / 16.0
        self.held = values
        return h_est, sigma2, cls


def common_phase(span, cp_spans, cp_signs):
    """CPE in radians: phase of the sign-corrected continual pilots, outliers left out."""
    if len(cp_spans) == 0:
        return 0.0
    values = span[cp_spans] * np.where(np.asarray(cp_signs) == 1, -1.0, 1.0)
    power = np.abs(values) ** 2
    keep = (len(values) + 3) * power <= 4 * np.sum(power)
    return float(np.angle(np.sum(values[keep])))


def receive_design(i, q, cfg, man_timing, n_symbols, nco=0, step=2 << 28, preambles=None):
    """The design's algorithms in floating point; returns per-symbol dicts as receive()."""
    ng = c2.guard_len(cfg["gi128"])
    ts = c2.FFT_N + ng
    elem = front_end(i, q, nco=nco, step=step)
    k = c2.span_carriers(cfg["window_start"])
    est = DesignEstimator(cfg)
    cp_spans, cp_signs = bt_pilot.cp_list(cfg)
    lidx = cfg.get("man_lmod", 0)
    out = []
    for seq in range(n_symbols):
        span = symbol_span(elem, man_timing + seq * ts)
        pre = is_preamble(span, cfg) if preambles is None else preambles[seq]
        sym = {"seq": seq, "preamble": pre, "span": span}
        if pre:
            sym["lmod"] = None
            lidx = 0
            out.append(sym)
            continue
        span = span * np.exp(-1j * common_phase(span, cp_spans, cp_signs))
        h_est, sigma2, cls = est.symbol(span, lidx, cfg["gi128"], flush=(seq == 0))
        data = cls == c2.CLS_DATA
        with np.errstate(divide="ignore", invalid="ignore"):
            eq = np.where(np.abs(h_est) > 0, span / h_est, 0.0)
            snr = np.where(sigma2 > 0, np.abs(h_est) ** 2 / np.maximum(sigma2, 1e-30), 0.0)
        weight = np.clip(np.round(40 * np.log10(np.maximum(snr, 1e-30))), 0, 255)
        sym.update({"lmod": lidx % c2.DY, "h": h_est, "cls": cls, "data_idx": np.where(data)[0],
                    "k": k[data], "cells": eq[data], "weight": weight[data].astype(int)})
        lidx = (lidx + 1) % 512
        out.append(sym)
    return out


# -----------------------------------------------------------------------------
# Automatic acquisition and tracking
# -----------------------------------------------------------------------------
GUARD_RATIO = 0.6        # separates Ng 64 from Ng 32 on a clean or 35 dB signal
INT_SEARCH = 50          # integer offsets tried either side of 0, in carriers
AUTO_MARGIN = 6          # delays fitted either side of the channel
CARRIER_GAIN = 0.5       # share of the measured residual offset taken per symbol
CLOCK_GAIN = 0.5         # share of the measured drift taken into the step
DRIFT_SPAN = 4.0         # largest drift searched between two symbols, samples
LOCK_PHASE = 1.0 / 64    # CPE error bound for carrier lock, turns
LOCK_DRIFT = 0.1         # drift bound for lock, samples per symbol
SLIP_DRIFT = 0.25        # a larger drift after the first is a slip, not a clock error
TIMING_RATIO = 0.4       # guard correlation of a framed symbol below this is bad
RELEASE_RATIO = GUARD_RATIO  # a locked symbol below this is kept from the output
LOCK_SYMBOLS = 2         # consecutive measurements within the bounds for lock
LOSS_SYMBOLS = 3         # consecutive measurements outside them, or preamble-like
                         # symbols, for loss of lock


def guard_windows(elem, ng):
    """Per-window peak of the guard correlation metric for one guard length.

    Returns a list of (window, position, ratio, angle in turns) for windows of
    Ns = 4096 + ng samples counted from the first elementary sample.
    """
    ns = c2.FFT_N + ng
    if len(elem) <= c2.FFT_N + ng:
        return []
    a = elem[c2.FFT_N:]
    b = elem[:-c2.FFT_N]
    prod = np.concatenate([[0.0], np.cumsum(a * np.conj(b))])
    energy = np.concatenate([[0.0], np.cumsum(np.abs(a) ** 2 + np.abs(b) ** 2)])
    last = np.arange(ng - 1, len(a))
    corr = prod[last + 1] - prod[last + 1 - ng]
    power = energy[last + 1] - energy[last + 1 - ng]
    metric = np.abs(corr) - power / 2.0
    sample_index = last + c2.FFT_N
    out = []
    for window in range(int(sample_index[-1] // ns) + 1):
        sel = (sample_index >= window * ns) & (sample_index < (window + 1) * ns)
        if not sel.any() or sample_index[sel][-1] != (window + 1) * ns - 1:
            continue
        idx = np.where(sel)[0]
        peak = idx[np.argmax(metric[idx])]
        ratio = 2.0 * abs(corr[peak]) / power[peak] if power[peak] > 0 else 0.0
        out.append((window, int(sample_index[peak] % ns), float(ratio),
                    float(np.angle(corr[peak]) / (2 * np.pi))))
    return out


def find_guard(elem, threshold=GUARD_RATIO, first_window=0):
    """Guard acquisition as the time synchronizer decides it.

    Two consecutive windows of one guard above the threshold with peaks
    within 4 samples acquire that guard, unless the other guard qualified
    with a larger ratio. Returns None or a dict with gi128, timing (first
    useful sample modulo Ns), the fractional offset in carriers and the
    elementary sample at which the decision is known.
    """
    results = []
    for ng in (64, 32):
        for window, pos, ratio, angle in guard_windows(elem, ng):
            if window >= first_window:
                ns = c2.FFT_N + ng
                results.append(((window + 1) * ns - 1, ng, pos, ratio, angle))
    results.sort(key=lambda r: (r[0], -r[1]))
    last = {64: None, 32: None}
    qualified = {64: None, 32: None}
    for end, ng, pos, ratio, angle in results:
        ns = c2.FFT_N + ng
        other = 32 if ng == 64 else 64
        above = ratio >= threshold
        prev = last[ng]
        close = prev is not None and abs((pos - prev[0] + ns // 2) % ns - ns // 2) <= 4
        qualify = above and close and prev[1]
        outranked = qualified[other] is not None and qualified[other] > ratio
        last[ng] = (pos, above)
        qualified[ng] = ratio if qualify else None
        if qualify and not outranked:
            return {"gi128": ng == 32, "ng": ng, "ns": ns, "timing": (pos + ng + 1) % ns,
                    "frac_cfo": angle, "ratio": ratio, "known_at": end}
    return None


def window_drift(span, prev, cp_spans):
    """Timing drift between two symbols from the continual-pilot phases.

    A window later by tau samples turns bin m by 2*pi*m*tau/4096. Returns
    the drift in elementary samples and the common phase change in turns
    once that drift is taken out.
    """
    d = span[cp_spans] * np.conj(prev[cp_spans])
    m = cp_spans - c2.SPAN_HALF
    grid = np.arange(-DRIFT_SPAN, DRIFT_SPAN, 0.01)
    score = np.abs(np.exp(-2j * np.pi * np.outer(grid, m) / c2.FFT_N) @ d)
    tau = grid[np.argmax(score)]
    for width in (0.01, 0.001):
        fine = tau + np.arange(-width, width, width / 20.0)
        score = np.abs(np.exp(-2j * np.pi * np.outer(fine, m) / c2.FFT_N) @ d)
        tau = fine[np.argmax(score)]
    turn = np.exp(-2j * np.pi * m * tau / c2.FFT_N) @ d
    return float(tau), float(np.angle(turn) / (2 * np.pi))


def integer_offset(span, cp_spans, search=INT_SEARCH):
    """Shift in carriers that puts the most power on the continual pilots."""
    shifts = np.arange(-search, search + 1)
    power = np.abs(span) ** 2
    score = np.array([power[cp_spans + d].sum() for d in shifts])
    return int(shifts[np.argmax(score)])


def frame_phase(span, cfg):
    """l mod Dy whose scattered-pilot comb carries the most power."""
    k = c2.span_carriers(cfg["window_start"])
    s = np.arange(c2.SPAN_CELLS)
    win = (s >= c2.SPAN_MARGIN) & (s < c2.SPAN_MARGIN + c2.KL1)
    dx = c2.dx_of(cfg["gi128"])
    power = np.abs(span) ** 2
    cp = np.isin(k % c2.KL1, c2.CP_INDEX)
    score = [power[win & ~cp & ((k % (dx * c2.DY)) == dx * lmod)].mean()
             for lmod in range(c2.DY)]
    return int(np.argmax(score))


KERNEL_HALF = 48
ACQ_BLOCK = 6            # symbols added to the acquisition search at a time
KERNEL_PHASES = 1024


def _kernel_table():
    """Kaiser-windowed sinc on KERNEL_PHASES + 1 fractional phases."""
    frac = np.arange(KERNEL_PHASES + 1) / float(KERNEL_PHASES)
    taps = np.arange(-KERNEL_HALF + 1, KERNEL_HALF + 1)
    t = taps[None, :] - frac[:, None]
    r = np.clip(t / KERNEL_HALF, -1.0, 1.0)
    return np.sinc(t) * np.i0(9.0 * np.sqrt(1.0 - r * r)) / np.i0(9.0)


_KERNEL = _kernel_table()


def interpolate_table(x, pos):
    """Windowed-sinc interpolation with the kernel tabulated over the phase.

    Linear interpolation between neighbouring phases keeps the kernel error
    far below the quantization noise of the input.
    """
    base = np.floor(pos).astype(np.int64)
    frac = (pos - base) * KERNEL_PHASES
    if np.all(np.abs(pos - np.round(pos)) < 1e-9):
        return x[np.round(pos).astype(np.int64)]
    phase = np.minimum(np.floor(frac).astype(np.int64), KERNEL_PHASES - 1)
    taps = np.arange(-KERNEL_HALF + 1, KERNEL_HALF + 1)[None, :]
    out = np.empty(len(pos), dtype=complex)
    for first in range(0, len(pos), 8192):
        part = slice(first, first + 8192)
        mix = (frac[part] - phase[part])[:, None]
        kernel = (1.0 - mix) * _KERNEL[phase[part]] + mix * _KERNEL[phase[part] + 1]
        out[part] = np.sum(kernel * x[base[part, None] + taps], axis=1)
    return out


def path_fraction(span, cls_signal, k, delays):
    """Fractional part of the strongest path's delay, from the pilots.

    The delay fit then runs on delays offset by this fraction, because a
    path between two integer delays spreads over many of them.
    """
    pil = np.where(c2.is_pilot(cls_signal))[0]
    ls = span[pil] / c2.pilot_value(k[pil])
    m = pil - c2.SPAN_HALF
    grid = np.arange(delays[0], delays[-1] + 1, 0.25)
    score = np.abs(np.exp(2j * np.pi * np.outer(grid, m) / c2.FFT_N) @ ls)
    tau = grid[np.argmax(score)]
    for width in (0.25, 0.02):
        fine = tau + np.arange(-width, width, width / 12.0)
        score = np.abs(np.exp(2j * np.pi * np.outer(fine, m) / c2.FFT_N) @ ls)
        tau = fine[np.argmax(score)]
    return float(tau - np.round(tau))


def auto_delays(gi128, backoff, spread, margin):
    """Delays fitted by the automatic receiver, centred on the expected channel.

    The window sits at a fractional position after clock tracking, so every
    path is a sinc over the delays and the margin must hold its tails.
    """
    grid = c2.dx_of(gi128) * c2.DY
    limit = int(0.9 * c2.FFT_N / grid)
    width = min(int(np.ceil(spread)) + 2 * margin + 1, limit)
    centre = backoff + spread / 2.0
    return np.arange(width) + int(round(centre - (width - 1) / 2.0))


class AutoReceiver:
    """Floating-point receiver that acquires and tracks on its own.

    Corrections measured on symbol s take effect at the boundary of s + 1.
    The window position follows the measured drift at once (fractional
    moves, no whole-sample slips) and the step follows it through CLOCK_GAIN.
    The first measurement takes the whole drift into the step and the whole
    residual offset into the word, as the design's fast update and carrier
    start do, and a later drift above SLIP_DRIFT moves the window only, as a
    jump update does.
    """

    def __init__(self, i, q, cfg, spread=0.0, backoff=None, margin=None):
        self.margin = AUTO_MARGIN if margin is None else margin
        self.x = np.asarray(i, dtype=float) + 1j * np.asarray(q, dtype=float)
        self.cfg = cfg
        self.bw6 = cfg["bw6"]
        self.nominal = 8.0 / 3.0 if self.bw6 else 2.0
        self.backoff = backoff
        self.spread = spread
        self.cp_spans, self.cp_signs = bt_pilot.cp_list(cfg)
        kc = cfg["window_start"] + c2.KL1 // 2
        self.kc = kc

    def elementary(self, start, count, step):
        pos = start + step * np.arange(count)
        if pos[-1] + KERNEL_HALF + 2 >= len(self.x) or pos[0] < 0:
            return None
        return interpolate_table(self.x, pos)

    def acquire(self, from_input=0.0):
        """Guard, timing and fractional offset from the input on from_input.

        The search runs over a growing stretch of input, ACQ_BLOCK symbols at
        a time, so a signal found early costs little.
        """
        available = int((len(self.x) - from_input - KERNEL_HALF - 2) / self.nominal)
        count = 0
        while count < available:
            count = min(count + ACQ_BLOCK * (c2.FFT_N + 64), available)
            elem = self.elementary(from_input, count, self.nominal)
            if elem is None:
                return None
            guard = find_guard(elem)
            if guard is not None:
                return guard
        return None

    def run(self, from_input=0.0, max_symbols=None):
        """Symbols from one acquisition on. Returns (guard dict, symbols)."""
        cfg = self.cfg
        guard = self.acquire(from_input)
        if guard is None:
            return None, []
        ng, ns = guard["ng"], guard["ns"]
        backoff = ng // 16 if self.backoff is None else self.backoff
        cfg = dict(cfg, gi128=guard["gi128"])
        self.cfg = cfg
        self.cp_spans, self.cp_signs = bt_pilot.cp_list(cfg)
        phase_step = -(self.kc * ng % c2.FFT_N) / float(c2.FFT_N)
        delays = auto_delays(guard["gi128"], backoff, self.spread, self.margin)

        # first guard sample after the decision
        first = guard["known_at"] + 8
        first += (guard["timing"] - ng - first) % ns
        step = self.nominal
        boundary = from_input + first * step
        nco = 0.0                          # cycles per input sample
        nco_phase = 0.0                    # turns at the current boundary
        pending = {}
        lmod = None
        locked = False
        inside = outside = silent = mismatch = 0
        prev = None
        shift_since = 0.0
        clock_updates = 0
        symbols = []
        seq = 0
        while max_symbols is None or seq < max_symbols:
            for key, value in pending.pop(seq, {}).items():
                if key == "nco":
                    nco = value
                elif key == "step":
                    step = value
                elif key == "shift":
                    boundary += value * step
                    nco_phase += nco * value * step
                    shift_since += value
            useful = boundary + (ng - backoff) * step
            whole = self.elementary(boundary, ns, step)
            if whole is None:
                break
            start_phase = nco_phase + nco * (useful - boundary)
            elem = whole[ng - backoff:ng - backoff + c2.FFT_N]
            elem = elem * np.exp(-2j * np.pi * (start_phase + nco * step *
                                                np.arange(c2.FFT_N)))
            span = symbol_span(elem, 0)
            guard_part = whole[:ng]
            copy = whole[c2.FFT_N:c2.FFT_N + ng]
            energy = np.sum(np.abs(guard_part) ** 2 + np.abs(copy) ** 2)
            ratio = 2 * abs(np.sum(copy * np.conj(guard_part))) / energy if energy > 0 else 0.0
            sym = {"seq": seq, "boundary_input": boundary, "useful_input": useful,
                   "nco_carriers": nco * c2.FFT_N * step, "step": step, "ng": ng,
                   "span": span, "locked": locked}

            # fractional offset on symbol 1, integer offset on symbol 2
            if seq == 0:
                pending.setdefault(1, {})["nco"] = guard["frac_cfo"] / (c2.FFT_N * step)
            elif seq == 1:
                shift = integer_offset(span, self.cp_spans)
                sym["int_cfo"] = shift
                pending.setdefault(2, {})["nco"] = nco + shift / (c2.FFT_N * step)

            pre = seq >= 2 and is_preamble(span, cfg)
            sym["preamble"] = bool(pre)
            silent = silent + 1 if pre or ratio < TIMING_RATIO else 0
            sym["timing_ratio"] = ratio

            # Release as the design does: from lock on, except a symbol whose own guard
            # correlation is below the guard threshold, which is a window on a lost signal
            sym["released"] = bool(locked and ratio >= RELEASE_RATIO)
            if locked and silent >= LOSS_SYMBOLS:
                sym["lock_lost"] = True
                symbols.append(sym)
                return guard, symbols
            if seq >= 2 and not pre:
                # frame phase, corrected after two agreeing mismatches
                comb = frame_phase(span, cfg)
                if lmod is None:
                    lmod = comb
                elif comb != lmod:
                    mismatch += 1
                    if mismatch >= 2:
                        lmod = comb
                        mismatch = 0
                else:
                    mismatch = 0
                sym["lmod"] = lmod
                sym["cpe"] = common_phase(span, self.cp_spans, self.cp_signs) / (2 * np.pi)
                steady = prev is not None and seq - prev["seq"] == 1 and \
                    prev["step"] == step and shift_since == 0.0
                if steady:
                    elapsed = useful - prev["useful_input"]
                    drift, turn = window_drift(span, prev["span"], self.cp_spans)
                    advance = turn + start_phase - prev["start_phase"]
                    residual = (advance - phase_step - nco * elapsed + 0.5) % 1.0 - 0.5
                    sym["residual_cfo"] = residual / elapsed * c2.FFT_N * step
                    sym["drift"] = drift
                    gain = 1.0 if clock_updates == 0 else CLOCK_GAIN
                    carrier_gain = 1.0 if clock_updates == 0 else CARRIER_GAIN
                    clock_updates += 1
                    update = pending.setdefault(seq + 1, {})
                    update["nco"] = nco + carrier_gain * residual / elapsed
                    update["shift"] = -drift
                    if clock_updates == 1 or abs(drift) < SLIP_DRIFT:
                        update["step"] = step * (1.0 - gain * drift / ns)
                    good = abs(residual) < LOCK_PHASE and abs(drift) < LOCK_DRIFT
                    inside = inside + 1 if good else 0
                    outside = outside + 1 if not good else 0
                    if not locked and inside >= LOCK_SYMBOLS:
                        locked = True
                        sym["lock"] = True
                    elif locked and outside >= LOSS_SYMBOLS:
                        sym["lock_lost"] = True
                        symbols.append(sym)
                        return guard, symbols
                shift_since = 0.0
                sym["start_phase"] = start_phase
                prev = sym
                k = c2.span_carriers(cfg["window_start"])
                sig = c2.signal_classes(k, lmod, cfg)
                frac = path_fraction(span, sig, k, delays)
                sym["path_fraction"] = frac
                h_est, _, _, _ = estimate(span, sig, k, delays + frac)
                data = c2.span_classes(lmod, cfg) == c2.CLS_DATA
                with np.errstate(divide="ignore", invalid="ignore"):
                    eq = np.where(np.abs(h_est) > 0, span / h_est, 0.0)
                sym.update({"k": k[data], "cells": eq[data], "h": h_est})
                lmod = (lmod + 1) % c2.DY
            elif pre:
                lmod = 0
                prev = None
            symbols.append(sym)

            nco_phase += nco * step * ns
            boundary += step * ns
            seq += 1
        return guard, symbols
