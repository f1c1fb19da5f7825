# =============================================================================
# tx.py : DVB-C2 data-symbol and preamble transmitter
# =============================================================================

import numpy as np

from . import c2

# -----------------------------------------------------------------------------
# Rates
# -----------------------------------------------------------------------------
# Oversampling of the generated signal over the elementary rate, and the
# decimation from there to the 128/7 MS/s tuner rate.
OVERSAMPLE = {False: 4, True: 8}      # keyed by bw6
DECIMATE = {False: 2, True: 3}


def input_per_elementary(bw6):
    """Input samples per elementary sample: 2 (8 MHz) or 8/3 (6 MHz)."""
    return OVERSAMPLE[bw6] / DECIMATE[bw6]


# -----------------------------------------------------------------------------
# Symbol plan
# -----------------------------------------------------------------------------
def plan_symbols(kinds, lmod_first):
    """Turn a string such as 'DDPDD' into symbols with their l mod Dy.

    The first data symbol gets lmod_first, each further data symbol counts up
    and l restarts at 0 after a preamble.
    """
    plan = []
    lmod = lmod_first
    for kind in kinds:
        if kind == "P":
            plan.append({"preamble": True, "lmod": None})
            lmod = 0
        elif kind == "D":
            plan.append({"preamble": False, "lmod": lmod})
            lmod = (lmod + 1) % c2.DY
        else:
            raise ValueError(kind)
    return plan


def build_cells(cfg, entry, rng):
    """Cells of one symbol over every carrier from Kmin to Kmax."""
    k = np.arange(cfg["kmin"], cfg["kmax"] + 1, dtype=np.int64)
    preamble = entry["preamble"]
    cls = c2.signal_classes(k, entry["lmod"] or 0, cfg, preamble=preamble)
    cells = np.zeros(k.shape, dtype=complex)
    if preamble:
        live = cls != c2.CLS_NULL
        qpsk = (rng.integers(0, 2, (2, live.sum())) * 2 - 1) / np.sqrt(2.0)
        cells[live] = qpsk[0] + 1j * qpsk[1]
    else:
        pil = c2.is_pilot(cls)
        cells[pil] = c2.pilot_value(k[pil])
        data = cls == c2.CLS_DATA
        cells[data] = c2.qam_random(rng, cfg["qam"], data.sum())
        res = cls == c2.CLS_RESERVED
        qpsk = (rng.integers(0, 2, (2, res.sum())) * 2 - 1) / np.sqrt(2.0)
        cells[res] = qpsk[0] + 1j * qpsk[1]
    return {"k": k, "cells": cells, "cls": cls, **entry}


# -----------------------------------------------------------------------------
# OFDM modulation
# -----------------------------------------------------------------------------
def modulate(cfg, symbols, wideband=True):
    """OFDM at OVERSAMPLE times the elementary rate, window centre at 0 Hz.

    Each carrier has phase 0 at the start of its symbol's useful part. In the
    wideband construction the whole signal is built and the centre carrier
    k_c = window_start + 1704 is mixed to 0 Hz, which leaves the mixer phase
    k_c*(Ng + j*Ts)/4096 turns on symbol j (exact, because k_c is an integer).
    The window-only construction keeps the window's own carriers and no
    mixer phase. A unit cell on a bin gives amplitude 1 per sample.
    """
    over = OVERSAMPLE[cfg["bw6"]]
    n_fft = c2.FFT_N * over
    ng = c2.guard_len(cfg["gi128"])
    ts = c2.FFT_N + ng
    kc = cfg["window_start"] + c2.KL1 // 2
    lo = -(n_fft // 2) + kc
    out = np.zeros(len(symbols) * ts * over, dtype=complex)
    for j, sym in enumerate(symbols):
        k = sym["k"]
        cells = sym["cells"].copy()
        if wideband:
            keep = (k - kc > -n_fft // 2) & (k - kc < n_fft // 2)
            turns = (kc * (ng + j * ts)) % c2.FFT_N
            cells = cells * np.exp(-2j * np.pi * turns / c2.FFT_N)
        else:
            keep = (k >= cfg["window_start"]) & (k < cfg["window_start"] + c2.KL1)
        # A signal several windows wide may be cut at the generation band,
        # which lies far beyond the tuner filter's stop band.
        if not np.all(keep) and wideband and k.min() < lo and not cfg.get("band_cut"):
            raise ValueError("signal wider than the generation band")
        spec = np.zeros(n_fft, dtype=complex)
        spec[(k[keep] - kc) % n_fft] = cells[keep]
        body = np.fft.ifft(spec) * n_fft
        sym_td = np.concatenate([body[-ng * over:], body])
        out[j * ts * over:(j + 1) * ts * over] = sym_td
    return out
