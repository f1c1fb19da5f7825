# =============================================================================
# channel.py : channel impairments and tuner front-end model
# =============================================================================

import numpy as np
from scipy import signal as sps

from . import c2
from . import tx

# -----------------------------------------------------------------------------
# Tuner channel filter
# -----------------------------------------------------------------------------
PASS_EDGE = c2.SPAN_HALF                 # 1800 carriers, processing span
STOP_EDGE = c2.FFT_N - c2.SPAN_HALF - 200  # 2096 carriers, aliases land outside the span
STOP_ATTEN_DB = 75.0
FULL_SCALE = 2048
RMS_FRACTION = 1.0 / 8.0                 # RMS of I and of Q against full scale


def tuner_filter(bw6):
    """Linear-phase low-pass at the generation rate, odd length, centred.

    Content from 4096 - 1800 = 2296 carriers up folds into the span at the
    elementary rate. The stop band starts 200 carriers earlier to leave room
    for a 50-carrier offset and the resampler's own image band.
    """
    over = tx.OVERSAMPLE[bw6]
    nyq = c2.FFT_N * over / 2.0
    width = (STOP_EDGE - PASS_EDGE) / nyq
    taps, beta = sps.kaiserord(STOP_ATTEN_DB, width)
    taps |= 1
    cutoff = (PASS_EDGE + STOP_EDGE) / 2.0 / nyq
    return sps.firwin(taps, cutoff, window=("kaiser", beta))


def filter_centred(x, h):
    delay = (len(h) - 1) // 2
    y = sps.fftconvolve(x, h)
    return y[delay:delay + len(x)]


# -----------------------------------------------------------------------------
# Impairments at the generation rate
# -----------------------------------------------------------------------------
def fractional_delay(x, delay):
    """Band-limited delay by 'delay' samples (may be fractional), zero padded."""
    pad = int(np.ceil(abs(delay))) + 64
    n = len(x) + 2 * pad
    n_fft = 1 << int(np.ceil(np.log2(n)))
    spec = np.fft.fft(np.concatenate([np.zeros(pad), x, np.zeros(n_fft - len(x) - pad)]))
    freq = np.fft.fftfreq(n_fft)
    y = np.fft.ifft(spec * np.exp(-2j * np.pi * freq * delay))
    return y[pad:pad + len(x)]


def apply_echoes(x, echoes, over):
    """echoes: list of (delay in elementary samples, gain dB, phase degrees)."""
    y = x.copy()
    for delay, gain_db, phase_deg in echoes:
        g = 10.0 ** (gain_db / 20.0) * np.exp(1j * np.deg2rad(phase_deg))
        y += g * fractional_delay(x, delay * over)
    return y


def apply_cfo(x, carriers, over):
    n = np.arange(len(x))
    return x * np.exp(2j * np.pi * carriers * n / (c2.FFT_N * over))


def add_noise(x, snr_db, over, rng):
    """AWGN with snr_db as Es/N0 of a unit-power data cell in one FFT bin."""
    var = c2.FFT_N * over / (10.0 ** (snr_db / 10.0))
    noise = rng.standard_normal(len(x)) + 1j * rng.standard_normal(len(x))
    return x + noise * np.sqrt(var / 2.0)


def add_tones(x, tones, kc, over):
    """tones: list of (absolute carrier, level in dB against a data cell[, phase in turns[,
    first sample]]). The phase is that of sample 0 also for a tone that starts later."""
    n = np.arange(len(x))
    y = x.copy()
    for tone in tones:
        carrier, level_db = tone[:2]
        phase = tone[2] if len(tone) > 2 else 0.0
        first = int(tone[3]) if len(tone) > 3 else 0
        amp = 10.0 ** (level_db / 20.0) * np.exp(2j * np.pi * phase)
        wave = amp * np.exp(2j * np.pi * (carrier - kc) * n / (c2.FFT_N * over))
        y[first:] += wave[first:]
    return y


# -----------------------------------------------------------------------------
# ADC sampling and quantization
# -----------------------------------------------------------------------------
def sample_times(bw6, count, ppm=0.0, slips=(), jumps=(), start=0.0):
    """Generation-rate time of every tuner sample.

    Sample n lies at start + n*D/(1+ppm*1e-6), with D = 2 (8 MHz) or 3 (6 MHz).
    A slip (input index, +1 or -1) moves every later sample by one whole input
    sample: +1 skips a sample, -1 repeats one. A jump (input index, elementary
    samples) moves every later sample by that many elementary samples.
    """
    dec = tx.DECIMATE[bw6]
    over = tx.OVERSAMPLE[bw6]
    n = np.arange(count, dtype=float)
    pos = start + n * dec / (1.0 + ppm * 1e-6)
    for index, step in slips:
        pos[index:] += step * dec
    for index, shift in jumps:
        pos[index:] += shift * over
    return pos


def sample(x, bw6, count, ppm=0.0, slips=(), start=0.0, jumps=(), pos=None):
    """Tuner-rate samples from the generation-rate signal at sample_times()."""
    if pos is None:
        pos = sample_times(bw6, count, ppm, slips, jumps, start)
    whole = np.round(pos)
    if np.allclose(pos, whole, atol=1e-9, rtol=0):
        return x[whole.astype(np.int64)]
    return interpolate(x, pos)


def interpolate(x, pos, half=24, beta=8.0):
    """Kaiser-windowed sinc interpolation; x is heavily oversampled here."""
    base = np.floor(pos).astype(np.int64)
    frac = pos - base
    out = np.zeros(len(pos), dtype=complex)
    xp = np.concatenate([np.zeros(half + 1), x, np.zeros(half + 1)])
    for tap in range(-half + 1, half + 1):
        t = tap - frac
        w = np.sinc(t) * _kaiser_at(t, half, beta)
        out += w * xp[base + tap + half + 1]
    return out


def _kaiser_at(t, half, beta):
    r = np.clip(t / half, -1.0, 1.0)
    return np.i0(beta * np.sqrt(1.0 - r * r)) / np.i0(beta)


def gate(x, pos, gaps):
    """Signal off over each gap (first input sample, input samples).

    The gate acts at the generation rate before the noise is added, so the
    tuner still delivers noise while the signal is away.
    """
    if not gaps:
        return x
    y = x.copy()
    for first, length in gaps:
        last = min(first + length, len(pos)) - 1
        if last < first:
            continue
        lo = max(int(np.floor(pos[first])), 0)
        hi = min(int(np.ceil(pos[last])) + 1, len(y))
        y[lo:hi] = 0.0
    return y


def gap_noise(x, pos, gaps, level_db, over, rng):
    """AWGN over each gap only, at level_db against a unit-power data cell in one FFT bin."""
    y = x.copy()
    var = c2.FFT_N * over * 10.0 ** (level_db / 10.0)
    for first, length in gaps:
        last = min(first + length, len(pos)) - 1
        if last < first:
            continue
        lo = max(int(np.floor(pos[first])), 0)
        hi = min(int(np.ceil(pos[last])) + 1, len(y))
        noise = rng.standard_normal(hi - lo) + 1j * rng.standard_normal(hi - lo)
        y[lo:hi] += noise * np.sqrt(var / 2.0)
    return y


def quantize(x, scale):
    """Scale, round to nearest and clip to 12 bits. Returns (i, q, clipped)."""
    i = np.round(x.real * scale)
    q = np.round(x.imag * scale)
    clipped = int(np.sum((i < -FULL_SCALE) | (i > FULL_SCALE - 1) |
                         (q < -FULL_SCALE) | (q > FULL_SCALE - 1)))
    i = np.clip(i, -FULL_SCALE, FULL_SCALE - 1).astype(np.int64)
    q = np.clip(q, -FULL_SCALE, FULL_SCALE - 1).astype(np.int64)
    return i, q, clipped


def rms_scale(x, live=None):
    """Scale that puts the RMS of I and of Q at FULL_SCALE * RMS_FRACTION.

    live: mask of the samples that carry the signal, all by default.
    """
    if live is not None and np.any(live):
        x = x[live]
    rms = np.sqrt(np.mean(np.abs(x) ** 2) / 2.0)
    return FULL_SCALE * RMS_FRACTION / rms
