# =============================================================================
# bt_meas.py : bit-true CIR slot and measurement unit
# =============================================================================

import math

import numpy as np

from . import bt_fft
from . import c2

CIR_N = 1024
CIR_STAGES = 5
CIR_EXPONENT_OFFSET = 7   # inverse DFT = mantissa * 2^(E - 7)
MER_WINDOW_WORDS = 4096
ECHO_WINDOW_WORDS = 1024
INGRESS_WINDOW_WORDS = 128


# -----------------------------------------------------------------------------
# CIR slot of the FFT engine
# -----------------------------------------------------------------------------
def _digit_reverse5(r):
    r = np.asarray(r, dtype=np.int64)
    out = np.zeros_like(r)
    for _ in range(CIR_STAGES):
        out = out * 4 + (r & 3)
        r = r >> 2
    return out


_CIR_REV = _digit_reverse5(np.arange(CIR_N))


def cir(grid_i, grid_q):
    """Inverse transform of one 1024-value grid as the FFT engine streams it.

    Returns (cir_i, cir_q, E) in bin order m = 0..1023.
    """
    # parts exchanged at the input
    re = np.asarray(grid_q, dtype=np.int64).copy()
    im = np.asarray(grid_i, dtype=np.int64).copy()
    shifts = []
    left = 0
    for t in range(1, bt_fft.STAGES):
        peak = int(max(np.max(np.abs(re)), np.max(np.abs(im))))
        shift = bt_fft._right_shift(peak, t)
        shifts.append(shift)
        if t == 1 and shift == 0:
            left = bt_fft._left_shift(peak)
            re = re << left
            im = im << left
        quarter = 4 ** (bt_fft.STAGES - 1 - t)
        groups = CIR_N // (4 * quarter)
        br = re.reshape(groups, 4, quarter)
        bi = im.reshape(groups, 4, quarter)
        b0r, b1r, b2r, b3r = (br[:, p, :] for p in range(4))
        b0i, b1i, b2i, b3i = (bi[:, p, :] for p in range(4))

        yr = [b0r + b1r + b2r + b3r,
              b0r + b1i - b2r - b3i,
              b0r - b1r + b2r - b3r,
              b0r - b1i - b2r + b3i]
        yi = [b0i + b1i + b2i + b3i,
              b0i - b1r - b2i + b3r,
              b0i - b1i + b2i - b3i,
              b0i + b1r - b2i - b3r]

        jj = np.arange(quarter)
        out_r = np.empty_like(br)
        out_i = np.empty_like(bi)
        for q in range(4):
            e = (jj * q * 4 ** t) % c2.FFT_N
            wr = bt_fft._WR[e]
            wi = bt_fft._WI[e]
            zr = bt_fft.round_even(yr[q] * wr - yi[q] * wi, bt_fft.TWIDDLE_BITS + shift)
            zi = bt_fft.round_even(yr[q] * wi + yi[q] * wr, bt_fft.TWIDDLE_BITS + shift)
            skip = e == 0
            zr[:, skip] = bt_fft.round_even(yr[q][:, skip], shift)
            zi[:, skip] = bt_fft.round_even(yi[q][:, skip], shift)
            out_r[:, q, :] = zr
            out_i[:, q, :] = zi
        re = out_r.reshape(-1)
        im = out_i.reshape(-1)
        if max(np.max(np.abs(re)), np.max(np.abs(im))) > bt_fft.OUTPUT_LIMIT:
            raise ArithmeticError("CIR stage %d output beyond %d" % (t, bt_fft.OUTPUT_LIMIT))

    exponent = 7 - left + sum(shifts)

    # parts exchanged back, position r holds bin rho_5(r)
    cir_i = np.empty_like(im)
    cir_q = np.empty_like(re)
    cir_i[_CIR_REV] = im
    cir_q[_CIR_REV] = re
    return cir_i, cir_q, exponent


def cir_float(cir_i, cir_q, exponent):
    return (cir_i + 1j * cir_q) * 2.0 ** (exponent - CIR_EXPONENT_OFFSET)


def cir_sqnr_db(grid_i, grid_q):
    """SQNR of the bit-true CIR against NumPy's inverse FFT times 1024."""
    c_i, c_q, e = cir(grid_i, grid_q)
    got = cir_float(c_i, c_q, e)
    want = np.fft.ifft(np.asarray(grid_i) + 1j * np.asarray(grid_q)) * CIR_N
    return 10 * np.log10(np.sum(np.abs(want) ** 2) / np.sum(np.abs(got - want) ** 2))


# -----------------------------------------------------------------------------
# Logarithm and dB
# -----------------------------------------------------------------------------
LOG_TABLE = [int(math.floor(256 * math.log2(1.0 + (f + 0.5) / 256) + 0.5)) for f in range(256)]
DB_SCALE = 19266            # 1000*log10(2)/256 at 2^14
QUARTER_DB = 21771          # 0.25 dB in 1/256 octave at 2^10
UNIT_POWER = 26 * 256       # 2^26 in the units of E
MER_NONE = 32767
EXPONENT_DB = 602           # dB(512), one exponent step of the CIR power
MAX_GROUP = 64
PILOT_POINT = 1223339       # 7/3 at 2^19
PILOT_CLASSES = (c2.CLS_CP, c2.CLS_SP, c2.CLS_EDGE)


def lg(x):
    """Level of an integer x >= 1 in 1/256 octave."""
    top = x.bit_length() - 1
    frac = (x >> (top - 8)) if top >= 8 else (x << (8 - top))
    return 256 * top + LOG_TABLE[frac & 255]


def db(level):
    """Level difference in 1/256 octave to 0.01 dB."""
    return (level * DB_SCALE + (1 << 13)) >> 14


def _clamp(x, low, high):
    return low if x < low else high if x > high else x


# -----------------------------------------------------------------------------
# Cell error
# -----------------------------------------------------------------------------
def qam_constants(h):
    """(R_h, A_h) of the square 4^h-QAM."""
    order = 4 ** h
    a = math.sqrt(3.0 / (2.0 * (order - 1)))
    return int(math.floor((1 << 24) / ((1 << 12) * a) + 0.5)), int(math.floor((1 << 19) * a + 0.5))


def qam_order_log4(qam_log2):
    return _clamp(qam_log2 // 2, 2, 6)


def axis_error(x, h):
    """e' of one axis value in quarter output LSBs, vectorized."""
    r_h, a_h = qam_constants(h)
    side = 1 << h
    x = np.asarray(x, dtype=np.int64)
    n = np.clip((x * r_h) >> 24, -side // 2, side // 2 - 1)
    e = 256 * x - (2 * n + 1) * a_h
    return np.clip((e + 32) >> 6, -4095, 4095)


def cell_energy(z_i, z_q, h):
    e_i = axis_error(z_i, h)
    e_q = axis_error(z_q, h)
    return e_i * e_i + e_q * e_q


def pilot_energy(z_i, z_q):
    """E of pilot cells against the boosted real pilot, its sign taken from I."""
    z_i = np.asarray(z_i, dtype=np.int64)
    z_q = np.asarray(z_q, dtype=np.int64)
    sign = np.where(z_i >= 0, 1, -1)
    e_i = np.clip((256 * z_i - sign * PILOT_POINT + 32) >> 6, -4095, 4095)
    e_q = np.clip((256 * z_q + 32) >> 6, -4095, 4095)
    return e_i * e_i + e_q * e_q


def mer(count, total):
    """mer(K, S) in 0.01 dB."""
    if total == 0:
        return MER_NONE
    return _clamp(db(lg(int(count)) - lg(int(total)) + UNIT_POWER), -32768, 32767)


# -----------------------------------------------------------------------------
# MER periods and ingress flags
# -----------------------------------------------------------------------------
def mer_periods(symbols, mer_avg, qam_log2):
    """(A, C, B, D, erased E, erased cells, seqs, erasures) of every completed period, in
    stream order, the sums over the span and erasures as [seq, window carrier] pairs.

    A data cell with the erased flag enters none of the four sums, while a cell of weight 0
    with the flag clear is measured. The E and the number of the erased cells, and the
    erased cells themselves, follow A to D for the checks (not a unit register)."""
    h = qam_order_log4(qam_log2)
    need = 1 << mer_avg
    periods = []
    count = 0
    skip = 0
    sums = None
    seqs = []
    erasures = []
    for sym in symbols:
        if skip:
            skip -= 1
            continue
        if sym["preamble"]:
            continue
        cls = np.asarray(sym["cls"])
        energy = cell_energy(sym["i"], sym["q"], h)
        erased = (cls == c2.CLS_DATA) & (np.asarray(sym["erased"]) != 0)
        data = (cls == c2.CLS_DATA) & ~erased
        pilot = np.isin(cls, PILOT_CLASSES)
        data_energy = np.where(data, energy, 0)
        pilot_part = np.where(pilot, pilot_energy(sym["i"], sym["q"]), 0)
        update = (data_energy.astype(np.int64), data.astype(np.int64),
                  (data_energy + pilot_part).astype(np.int64),
                  (data | pilot).astype(np.int64),
                  np.where(erased, energy, 0).astype(np.int64), erased.astype(np.int64))
        if count == 0:
            sums = update
            seqs = []
            erasures = []
        else:
            sums = tuple(a + b for a, b in zip(sums, update))
        seqs.append(int(sym["seq"]))
        erasures += [[int(sym["seq"]), int(s) - c2.SPAN_MARGIN] for s in np.flatnonzero(erased)]
        count += 1
        if count == need:
            periods.append(tuple(a.copy() for a in sums) + (list(seqs), list(erasures)))
            count = 0
            skip = 3
    return periods


def evaluate_mer(sums, counts, carrier_sums, carrier_counts, group, ing_thresh):
    """MER words, ingress words and the flag count of one period.

    sums, counts: A and C (data cells), carrier_sums, carrier_counts: B and D
    (data and pilot cells), each over the span."""
    if group == 0 or group > MAX_GROUP:
        group = MAX_GROUP
    window = slice(c2.SPAN_MARGIN, c2.SPAN_MARGIN + c2.KL1)
    a = [int(v) for v in sums[window]]
    c = [int(v) for v in counts[window]]
    b = [int(v) for v in carrier_sums[window]]
    d = [int(v) for v in carrier_counts[window]]
    groups = -(-c2.KL1 // group)
    words = [0] * MER_WINDOW_WORDS
    flags = [0] * INGRESS_WINDOW_WORDS
    flagged = 0
    for g in range(groups):
        lo = g * group
        hi = min(c2.KL1, lo + group)
        total = sum(a[lo:hi])
        cells = sum(c[lo:hi])
        if cells == 0:
            continue
        level = mer(cells, total)
        words[g] = (cells << 16) | (level & 0xFFFF)
        for carrier in range(lo, hi):
            if d[carrier] >= 1 and level - mer(d[carrier], b[carrier]) > 25 * ing_thresh:
                flags[carrier // 32] |= 1 << (carrier % 32)
                flagged += 1
    return words, flags, flagged


# -----------------------------------------------------------------------------
# Echo profile
# -----------------------------------------------------------------------------
def echo_periods(blocks, echo_avg):
    """(P_b, E0) of every completed echo period, the powers aligned to the first block."""
    need = 1 << echo_avg
    profiles = []
    count = 0
    skip = False
    total = None
    reference = 0
    for cir_i, cir_q, exponent in blocks:
        if skip:
            skip = False
            continue
        if count == 0:
            reference = exponent
        ci = np.asarray(cir_i, dtype=np.int64)
        cq = np.asarray(cir_q, dtype=np.int64)
        power = (ci * ci + cq * cq) >> 4
        shift = exponent - reference
        if shift >= 0:
            power = np.minimum((1 << 32) - 1, power << (2 * shift))
        else:
            power = power >> (-2 * shift)
        total = power if count == 0 else total + power
        count += 1
        if count == need:
            profiles.append(([int(v) for v in (total >> echo_avg)], reference))
            count = 0
            skip = True
    return profiles


def evaluate_echo(profile, reference, echo_thresh, bin_width, updates):
    """ECHO_MAIN, ECHO_0 to ECHO_2 and the delay spread of one averaged profile."""
    main = int(np.argmax(profile))
    top = profile[main]
    if top == 0:
        return {"ECHO_MAIN": (updates % 16) << 12, "ECHO_0": 0, "ECHO_1": 0, "ECHO_2": 0,
                "DELAY_SPREAD": 0}
    threshold = (echo_thresh * QUARTER_DB + 512) >> 10
    top_level = lg(top)
    delays = []
    for b, power in enumerate(profile):
        if power >= 1 and lg(power) + threshold >= top_level:
            delays.append(((b - main + 512) % CIR_N) - 512)
    spread = max(delays) - min(delays)
    delay_spread = min(4095, (spread * bin_width + 128) >> 8)

    padded = [0] + list(profile) + [0]
    peaks = [b for b in range(CIR_N)
             if b != main and padded[b + 1] > padded[b] and padded[b + 1] >= padded[b + 2]]
    peaks.sort(key=lambda b: (-profile[b], b))
    main_level = db(top_level) + EXPONENT_DB * reference
    result = {"ECHO_MAIN": main | ((updates % 16) << 12) | ((main_level & 0xFFFF) << 16),
              "DELAY_SPREAD": delay_spread}
    for n in range(3):
        word = 0
        if n < len(peaks):
            b = peaks[n]
            delay = ((b - main + 512) % CIR_N) - 512
            level = db(lg(profile[b])) - db(top_level)
            word = (delay & 0x3FF) | (1 << 15) | ((level & 0xFFFF) << 16)
        result["ECHO_%d" % n] = word
    return result


# -----------------------------------------------------------------------------
# Whole unit
# -----------------------------------------------------------------------------
SETTINGS = {"group": 48, "qam_log2": 12, "mer_avg": 4, "echo_avg": 2, "ing_thresh": 40,
            "echo_thresh": 80, "bin_width": 85}


def cir_blocks(symbols):
    """CIR and exponent of every exported grid, in stream order. Every grid is taken to
    end in a complete CIR, which holds while no export is dropped and no slot is skipped."""
    blocks = []
    for sym in symbols:
        if not sym["preamble"]:
            blocks.append(cir(sym["est"]["grid_i"], sym["est"]["grid_q"]))
    return blocks


def measure(symbols, settings):
    """Every window and register of the unit after each update, from bit-true symbols.

    symbols: the bit-true chain's symbols in stream order, each with the equalizer's
    i, q, the estimator's cls over the span and its exported grid.
    """
    opts = dict(SETTINGS, **settings)
    blocks = cir_blocks(symbols)

    # A two-dimensional preamble leaves ahead of the data symbols still held, and the
    # periods count symbols in the order of the cell stream
    stream = symbols
    if any("emit_index" in sym for sym in symbols):
        stream = sorted((sym for sym in symbols if "emit_index" in sym),
                        key=lambda sym: sym["emit_index"])
    mer_updates = []
    window = slice(c2.SPAN_MARGIN, c2.SPAN_MARGIN + c2.KL1)
    for number, (sums, counts, carrier_sums, carrier_counts, erased_sums, erased_counts,
                 seqs, erasures) in enumerate(mer_periods(stream, opts["mer_avg"],
                                                          opts["qam_log2"]), 1):
        words, flags, flagged = evaluate_mer(sums, counts, carrier_sums, carrier_counts,
                                             opts["group"], opts["ing_thresh"])
        mer_updates.append({
            "seqs": seqs, "mer": words, "ingress": flags,
            "MER_STAT": (number % (1 << 16)) | ((flagged & 0xFFF) << 16),
            "INGRESS_ANY": int(flagged > 0),
            "carrier_mer": [mer(int(count), int(total)) if count else None
                            for total, count in zip(carrier_sums[window],
                                                    carrier_counts[window])],
            "erased": [(c, int(count), mer(int(count), int(total)))
                       for c, (total, count) in enumerate(zip(erased_sums[window],
                                                              erased_counts[window]))
                       if count],
            "erased_cells": erasures,
        })

    echo_updates = []
    for number, (profile, reference) in enumerate(echo_periods(blocks, opts["echo_avg"]), 1):
        result = evaluate_echo(profile, reference, opts["echo_thresh"], opts["bin_width"],
                               number)
        result["profile"] = profile
        echo_updates.append(result)

    return {"settings": opts, "mer_updates": mer_updates, "echo_updates": echo_updates}


def registers(result, mer_done, echo_done):
    """Status words after the given numbers of MER and echo updates."""
    regs_now = {"MER_STAT": 0, "ECHO_MAIN": 0, "ECHO_0": 0, "ECHO_1": 0, "ECHO_2": 0}
    spread = 0
    ingress_any = 0
    if mer_done:
        update = result["mer_updates"][mer_done - 1]
        regs_now["MER_STAT"] = update["MER_STAT"]
        ingress_any = update["INGRESS_ANY"]
    if echo_done:
        update = result["echo_updates"][echo_done - 1]
        for name in ("ECHO_MAIN", "ECHO_0", "ECHO_1", "ECHO_2"):
            regs_now[name] = update[name]
        spread = update["DELAY_SPREAD"]
    regs_now["MEAS_STAT"] = spread | (ingress_any << 16)
    return regs_now


# -----------------------------------------------------------------------------
# Self-test
# -----------------------------------------------------------------------------
QAM_TABLE = {2: (12953, 165794), 3: (26545, 80899), 4: (53405, 40211), 5: (106968, 20076),
             6: (214014, 10034)}


def selftest():
    """Checks the tables and the CIR against their definitions, returns (failures, figures)."""
    failures = []
    figures = {}
    for h, constants in QAM_TABLE.items():
        if qam_constants(h) != constants:
            failures.append("R_h, A_h of h = %d are %s, table %s" % (h, qam_constants(h),
                                                                    constants))

    # lg against 256*log2 over every mantissa at several octaves
    worst = 0.0
    for top in (0, 3, 8, 9, 20, 31):
        for x in range(1 << top, min(1 << (top + 1), (1 << top) + 4096)):
            worst = max(worst, abs(lg(x) - 256 * math.log2(x)))
    figures["lg_error_256th_octave"] = worst
    if worst > 1.2:
        failures.append("lg error %.3f/256 octave above 1.2/256" % worst)

    # mer of a unit-power error is 0 dB, and a 100 times smaller error is 20 dB
    unit = 1 << 26
    if abs(mer(4, 4 * unit)) > 2 or abs(mer(4, 4 * unit // 100) - 2000) > 5:
        failures.append("mer() of 0 dB and 20 dB is %d and %d" % (mer(4, 4 * unit),
                                                                 mer(4, 4 * unit // 100)))

    # CIR against NumPy, and exact on a constant grid
    rng = np.random.default_rng(17)
    for sigma in (30000, 2000, 40):
        grid_i = np.clip(np.round(rng.standard_normal(CIR_N) * sigma), -(1 << 17), (1 << 17) - 1)
        grid_q = np.clip(np.round(rng.standard_normal(CIR_N) * sigma), -(1 << 17), (1 << 17) - 1)
        sqnr = cir_sqnr_db(grid_i.astype(np.int64), grid_q.astype(np.int64))
        figures["cir_sqnr_db_sigma_%d" % sigma] = sqnr
        if sqnr < 60:
            failures.append("CIR SQNR %.1f dB at sigma %d" % (sqnr, sigma))
    c_i, c_q, exponent = cir(np.full(CIR_N, 100000, dtype=np.int64),
                             np.zeros(CIR_N, dtype=np.int64))
    dc = cir_float(c_i, c_q, exponent)
    if dc[0] != 100000 * CIR_N or np.any(dc[1:] != 0):
        failures.append("CIR of a constant grid is not a single exact bin")
    return failures, figures
