#!/usr/bin/env python3
# =============================================================================
# ts_model.py : guard correlator stimulus and bit-true model
# =============================================================================
"""Writes an OFDM-like elementary-rate stimulus and the time synchronizer's
expected status, computed from the correlator definition of the datapath
document (doc/datapath/ts.rst), not from the RTL.

Files written in the current folder:
  stimulus_i.hex, stimulus_q.hex  one 16-bit sample a line
  expected.txt                    samples, guard_found, gi128, timing,
                                  frac_cfo, corr_metric, true timing,
                                  true CFO (carriers), CFO bound (carriers)
"""
import argparse

import numpy as np

FFT_N = 4096
OCCUPIED = 3600
SMALL_SHIFT = 8
INVERSE_GAIN = 39797
ANGLE_W = 20
ATAN = [131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
        652, 326, 163, 81, 41, 20, 10, 5]
TOLERANCE = 4


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def ofdm_stream(rng, guard, symbols, skip, cfo, snr_db, rms, noise_only=False, drop=None,
                repeat=None):
    """Random 64-QAM carriers over the span, 4096-point IFFT, cyclic prefix."""
    levels = np.arange(-7, 8, 2)
    out = []
    for _ in range(symbols):
        cells = np.zeros(FFT_N, complex)
        bins = (np.arange(OCCUPIED) - OCCUPIED // 2) % FFT_N
        cells[bins] = rng.choice(levels, OCCUPIED) + 1j * rng.choice(levels, OCCUPIED)
        body = np.fft.ifft(cells)
        out.append(np.concatenate([body[-guard:], body]))
    signal = np.concatenate(out)
    if noise_only:
        signal = rng.normal(size=signal.size) + 1j * rng.normal(size=signal.size)
    signal *= rms / np.sqrt(np.mean(np.abs(signal) ** 2))
    n = np.arange(signal.size)
    signal = signal * np.exp(2j * np.pi * cfo * n / FFT_N)
    if snr_db is not None:
        noise_power = rms ** 2 / 10 ** (snr_db / 10)
        noise = rng.normal(size=signal.size) + 1j * rng.normal(size=signal.size)
        signal = signal + noise * np.sqrt(noise_power / 2)
    signal = signal[skip:]
    # a sample lost or doubled by the channel moves the rest of the stream
    if drop is not None:
        signal = np.delete(signal, drop)
    if repeat is not None:
        signal = np.insert(signal, repeat, signal[repeat])
    i = np.clip(np.round(signal.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(signal.imag), -32768, 32767).astype(np.int64)
    # first useful sample of the first whole symbol in the stream, modulo Ns
    ns = FFT_N + guard
    timing = (guard - skip) % ns
    return i, q, timing


# -----------------------------------------------------------------------------
# Correlator, bit-true
# -----------------------------------------------------------------------------
def shorten(x):
    return np.clip((x + (1 << (SMALL_SHIFT - 1))) >> SMALL_SHIFT, -128, 127)


def running_sum(term, length):
    total = np.cumsum(term)
    out = total.copy()
    out[length:] -= total[:-length]
    return out


def cordic(x, y):
    x = x.astype(np.int64).copy()
    y = y.astype(np.int64).copy()
    z = np.zeros_like(x)
    fold = x < 0
    x[fold] = -x[fold]
    y[fold] = -y[fold]
    z[fold] = 1 << (ANGLE_W - 1)
    for step, angle in enumerate(ATAN):
        up = y >= 0
        xs = x >> step
        ys = y >> step
        x, y, z = (np.where(up, x + ys, x - ys), np.where(up, y - xs, y + xs),
                   np.where(up, z + angle, z - angle))
    return x, z & ((1 << ANGLE_W) - 1)


def ratio(magnitude, energy):
    numerator = 2 * magnitude
    if energy == 0:
        return 0
    if numerator >= 2 * energy:
        return 0xFFFF
    return min((numerator << 16) // energy, 0xFFFF)


def window_peaks(i, q):
    """Strongest point of every finished window, in completion order."""
    a_i, a_q = shorten(i), shorten(q)
    count = a_i.size
    b_i = np.zeros(count, np.int64)
    b_q = np.zeros(count, np.int64)
    b_i[FFT_N:] = a_i[:-FFT_N]
    b_q[FFT_N:] = a_q[:-FFT_N]
    valid = np.arange(count) >= FFT_N
    re = np.where(valid, a_i * b_i + a_q * b_q, 0)
    im = np.where(valid, a_q * b_i - a_i * b_q, 0)
    en = np.where(valid, a_i ** 2 + a_q ** 2 + b_i ** 2 + b_q ** 2, 0)
    events = []
    for gi128, guard in ((0, 64), (1, 32)):
        ns = FFT_N + guard
        p_re, p_im, energy = (running_sum(t, guard) for t in (re, im, en))
        x, z = cordic(p_re, p_im)
        magnitude = (x * INVERSE_GAIN) >> 16
        metric = magnitude - (energy >> 1)
        angle = (((z + 8) & ((1 << ANGLE_W) - 1)) >> 4)
        angle = np.where(angle >= 1 << 15, angle - (1 << 16), angle)
        # window 0 holds only partial sums and gives no result
        for start in range(ns, count - ns + 1, ns):
            stop = start + ns
            best = start + int(np.argmax(metric[start:stop]))
            events.append((stop - 1, gi128, best % ns, int(magnitude[best]),
                           int(energy[best]), int(angle[best])))
    events.sort(key=lambda e: (e[0], e[1]))
    return events


# -----------------------------------------------------------------------------
# Guard decision and timing average
# -----------------------------------------------------------------------------
def detect(events, threshold, guard_auto=True, guard_gi128=0, acquired=None):
    last_above = [False, False]
    last_position = [0, 0]
    last_qualify = [False, False]
    last_ratio = [0, 0]
    paired = False
    found, found_gi128 = False, 0
    frac_cfo, metric_out, average = 0, 0, 0
    for end, g, position, magnitude, energy, angle in events:
        ns = FFT_N + (32 if g else 64)
        guard = 32 if g else 64
        r = ratio(magnitude, energy)
        above = r >= threshold
        step = position - last_position[g]
        if step > ns // 2:
            step -= ns
        elif step < -(ns // 2):
            step += ns
        consistent = last_above[g] and -TOLERANCE <= step <= TOLERANCE
        qualify = above and consistent
        allowed = guard_auto or g == guard_gi128
        outranked = guard_auto and last_qualify[1 - g] and last_ratio[1 - g] > r
        shadowed = guard_auto and g == 1 and (not paired or 4 * last_ratio[0] >= 3 * r)
        first = (position + guard + 1) % ns
        acquire = (not found) and qualify and allowed and not outranked and not shadowed
        track = found and g == found_gi128 and above
        if acquire:
            found, found_gi128 = True, g
            average = 4 * first
            if acquired is not None:
                acquired.append((end, g, first, (-angle) & 0xFFFF))
        elif track:
            span = 4 * ns
            error = 4 * first - average
            if error >= 2 * ns:
                error -= span
            elif error < -2 * ns:
                error += span
            average = (average + (error >> 2)) % span
        if acquire or track:
            frac_cfo = (-angle) & 0xFFFF
            metric_out = r
        elif not found:
            metric_out = r
        last_above[g] = above
        last_qualify[g] = qualify
        last_position[g] = position
        last_ratio[g] = r
        paired = g == 0
    timing = 0
    if found:
        span = 4 * (FFT_N + (32 if found_gi128 else 64))
        rounded = average + 2
        timing = 0 if rounded >= span else rounded >> 2
    if frac_cfo >= 1 << 15:
        frac_cfo -= 1 << 16
    return int(found), found_gi128, timing, frac_cfo, metric_out


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--guard", type=int, choices=(32, 64), required=True)
    ap.add_argument("--symbols", type=int, default=8)
    ap.add_argument("--skip", type=int, default=1234)
    ap.add_argument("--cfo", type=float, default=0.0, help="carriers")
    ap.add_argument("--snr", type=float, default=None, help="dB, none for clean")
    ap.add_argument("--rms", type=float, default=4096.0)
    ap.add_argument("--threshold", type=float, default=0.6)
    ap.add_argument("--cfo-bound", type=float, default=0.01, help="carriers")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--noise-only", action="store_true")
    ap.add_argument("--drop", type=int, default=None, help="sample left out")
    ap.add_argument("--repeat", type=int, default=None, help="sample doubled")
    ap.add_argument("--fixed-gi128", type=int, choices=(0, 1), default=None,
                    help="guard detection off, this guard only")
    opts = ap.parse_args()

    rng = np.random.default_rng(opts.seed)
    i, q, true_timing = ofdm_stream(rng, opts.guard, opts.symbols, opts.skip, opts.cfo,
                                    opts.snr, opts.rms, opts.noise_only, opts.drop,
                                    opts.repeat)
    threshold = int(opts.threshold * 65536)
    guard_auto = opts.fixed_gi128 is None
    found, gi128, timing, frac_cfo, metric = detect(window_peaks(i, q), threshold, guard_auto,
                                                    opts.fixed_gi128 or 0)

    with open("stimulus_i.hex", "w") as fh:
        fh.writelines("%04x\n" % (v & 0xFFFF) for v in i)
    with open("stimulus_q.hex", "w") as fh:
        fh.writelines("%04x\n" % (v & 0xFFFF) for v in q)
    with open("expected.txt", "w") as fh:
        fh.write("%d %d %d %d %d %d %d %.6f %.6f\n" % (
            i.size, found, gi128, timing, frac_cfo, metric, true_timing, opts.cfo,
            opts.cfo_bound))
    print("model: guard_found %d gi128 %d timing %d (truth %d) frac_cfo %d (%.5f, truth %.5f) "
          "metric %.4f" % (found, gi128, timing, true_timing, frac_cfo, frac_cfo / 65536,
                           -opts.cfo, metric / 65536))
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
