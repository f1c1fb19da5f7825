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
