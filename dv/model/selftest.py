#!/usr/bin/env python3
# =============================================================================
# selftest.py : reference model self-check
# =============================================================================

import math
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import bt_acq        # noqa: E402
from model import bt_chain      # noqa: E402
from model import bt_eq         # noqa: E402
from model import bt_est        # noqa: E402
from model import bt_fe         # noqa: E402
from model import bt_fft        # noqa: E402
from model import bt_loop       # noqa: E402
from model import bt_pilot      # noqa: E402
from model import bt_seq        # noqa: E402
from model import bt_ts         # noqa: E402
from model import c2            # noqa: E402
from model import channel       # noqa: E402
from model import tx            # noqa: E402
from model import rx_float      # noqa: E402
from model import stimulus      # noqa: E402

MER_FLOOR_DB = 50.0
failures = []


def check(name, ok, detail=""):
    print("%s %s%s" % ("PASS" if ok else "FAIL", name, (" : " + detail) if detail else ""))
    if not ok:
        failures.append(name)


# -----------------------------------------------------------------------------
# Scalar references, written straight from (21.47) to (21.49)
# -----------------------------------------------------------------------------
def lfsr_bits(taps, length, count):
    """Fibonacci register loaded with ones, output w_n = xor of w_(n-t)."""
    seq = [1] * length
    while len(seq) < count:
        n = len(seq)
        bit = 0
        for tap in taps:
            bit ^= seq[n - tap]
        seq.append(bit)
    return seq[:count]


W_REF = lfsr_bits((7, 10), 10, 1023)
WP_REF = lfsr_bits((9, 11), 11, 2047)


def r_scalar(k):
    k6 = k - k % 6
    r = None
    start = k6 - k6 % c2.KL1
    for kk in range(start, k6 + 1, 6):
        wp = WP_REF[kk % 2047] ^ W_REF[(kk % c2.KL1) // 6]
        r = wp if kk % c2.KL1 == 0 else r ^ wp
    return r


def class_scalar(k, lmod, cfg):
    dx = 24 if cfg["gi128"] else 12
    notches = cfg["notches"]
    if k < cfg["kmin"] or k > cfg["kmax"] or any(a <= k <= b for a, b in notches):
        return c2.CLS_NULL
    if k in (cfg["kmin"], cfg["kmax"]) or any(k in (a - 1, b + 1) for a, b in notches):
        return c2.CLS_EDGE
    if (k % c2.KL1) in c2.CP_INDEX:
        return c2.CLS_CP
    if k % (dx * 4) == dx * lmod:
        return c2.CLS_SP
    entry = (k % 27264) - dx * lmod
    if cfg["rc_enable"] and entry >= 0 and cfg["s0"][entry]:
        return c2.CLS_RESERVED
    return c2.CLS_DATA


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def check_prbs():
    w = c2.prbs_w(2100)
    wp = c2.prbs_w_prime(4200)
    start_w = [int(b) for b in w[:12]]
    start_wp = [int(b) for b in wp[:13]]
    check("prbs_w_start", start_w == [1] * 10 + [0, 0], str(start_w))
    check("prbs_w_prime_start", start_wp == [1] * 11 + [0, 0], str(start_wp))
    check("prbs_w_period_1023", np.array_equal(w[:1023], w[1023:2046]) and w[:1023].sum() == 512)
    check("prbs_w_prime_period_2047",
          np.array_equal(wp[:2047], wp[2047:4094]) and wp[:2047].sum() == 1024)
    check("prbs_w_scalar", list(w[:1023]) == W_REF)
    check("prbs_w_prime_scalar", list(wp[:2047]) == WP_REF)


def check_pilot_ref():
    rng = np.random.default_rng(7)
    ks = np.concatenate([np.arange(0, 90), np.arange(3400, 3420), rng.integers(0, 400000, 200)])
    model = c2.pilot_ref(ks)
    ref = np.array([r_scalar(int(k)) for k in ks])
    check("pilot_ref_scalar", np.array_equal(model, ref), "%d carriers" % len(ks))
    blocks = c2.pilot_ref(np.array([0, c2.KL1, 2 * c2.KL1, 7 * c2.KL1]))
    first = [WP_REF[(b * c2.KL1) % 2047] ^ W_REF[0] for b in (0, 1, 2, 7)]
    check("pilot_ref_restart_kl1", list(blocks) == first)
    vals = c2.pilot_value(np.array([0, 6]))
    check("pilot_amplitude", np.allclose(np.abs(vals), 7.0 / 3.0))


def check_classes():
    rng = np.random.default_rng(11)
    ws = 3 * c2.KL1 + 515
    for gi128 in (False, True):
        cfg = {"gi128": gi128, "window_start": ws, "kmin": ws - 30, "kmax": ws + 3000,
               "notches": [(ws + 700, ws + 745), (ws + 740, ws + 761)], "rc_enable": True,
               "s0": c2.s0_random(rng, 0.03)}
        k = c2.span_carriers(ws)
        for lmod in range(4):
            model = c2.span_classes(lmod, cfg)
            ref = np.array([class_scalar(int(kk), lmod, cfg) for kk in k])
            ref[:c2.SPAN_MARGIN] = c2.CLS_MARGIN
            ref[c2.SPAN_MARGIN + c2.KL1:] = c2.CLS_MARGIN
            tag = "classes_gi%s_l%d" % ("128" if gi128 else "64", lmod)
            counts = tuple(int(np.sum(model == c)) for c in
                           (c2.CLS_DATA, c2.CLS_SP, c2.CLS_CP, c2.CLS_RESERVED))
            check(tag, np.array_equal(model, ref), "DATA %d SP %d CP %d RES %d" % counts)
    cfg = {"gi128": False, "kmin": 0, "kmax": 10 * c2.KL1, "notches": [], "rc_enable": False}
    k = np.arange(c2.KL1, 2 * c2.KL1)
    cls = c2.signal_classes(k, 0, cfg)
    cps = list((k[cls == c2.CLS_CP] - c2.KL1))
    check("cp_table_21_63", cps == list(c2.CP_INDEX))
    for lmod in range(4):
        cls = c2.signal_classes(k, lmod, cfg)
        sp = k[cls == c2.CLS_SP]
        comb = k[k % 48 == 12 * lmod]
        free = comb[~np.isin(comb % c2.KL1, c2.CP_INDEX)]
        check("sp_21_48_l%d" % lmod, np.array_equal(sp, free), "%d pilots" % len(sp))
    ws = 7 * c2.KL1 - 40
    table = bt_pilot.reference_table(ws)
    base = (ws - c2.SPAN_MARGIN) // 6
    ref = np.array([r_scalar(6 * (base + j)) for j in range(601)])
    check("pilot_reference_table", np.array_equal(table, ref), "601 entries across a KL1 border")

    bits = np.zeros(c2.S0_BITS, dtype=np.uint8)
    bits[[0, 31, 32, 27263]] = 1
    words = c2.s0_words(bits)
    check("s0_packing", words[0] == 0x80000001 and words[1] == 1 and words[851] == 0x80000000)


def check_tuner_filter():
    for bw6 in (False, True):
        h = channel.tuner_filter(bw6)
        n_fft = c2.FFT_N * tx.OVERSAMPLE[bw6]
        resp = np.abs(np.fft.fft(h, 8 * n_fft))
        carriers = np.abs(np.fft.fftfreq(8 * n_fft) * n_fft)
        ripple = 20 * np.log10(resp[carriers <= channel.PASS_EDGE])
        stop = 20 * np.log10(np.max(resp[carriers >= c2.FFT_N - c2.SPAN_HALF - 50]))
        tag = "6mhz" if bw6 else "8mhz"
        print("FIGURE model_tuner_stopband_%s_db %.1f" % (tag, -stop))
        check("tuner_filter_stopband_" + tag, stop < -60.0, "%.1f dB, %d taps" % (stop, len(h)))
        check("tuner_filter_ripple_" + tag, np.max(np.abs(ripple)) < 0.01,
              "%.4f dB" % np.max(np.abs(ripple)))


def check_bt_fft():
    rng = np.random.default_rng(21)
    for sd in (7500.0, 125.0, 5.0):
        i = np.clip(np.round(rng.normal(0, sd, c2.FFT_N)), -32768, 32767).astype(np.int64)
        q = np.clip(np.round(rng.normal(0, sd, c2.FFT_N)), -32768, 32767).astype(np.int64)
        mr, mi, exponent, _ = bt_fft.transform(i, q)
        ref = np.fft.fft(i + 1j * q)
        got = bt_fft.to_float(mr, mi, exponent)
        sqnr = 10 * np.log10(np.sum(np.abs(ref) ** 2) / np.sum(np.abs(got - ref) ** 2))
        peak = int(max(np.max(np.abs(mr)), np.max(np.abs(mi))))
        print("FIGURE model_bt_fft_sqnr_sd%d_db %.1f" % (sd, sqnr))
        check("bt_fft_sqnr_sd%d" % sd, sqnr > 60.0 and peak < (1 << 17) and 0 <= exponent <= 25,
              "%.1f dB, E %d, peak %d" % (sqnr, exponent, peak))
    mr, mi, exponent, _ = bt_fft.transform(np.zeros(c2.FFT_N, int), np.zeros(c2.FFT_N, int))
    check("bt_fft_zero", exponent == 0 and not mr.any() and not mi.any())

    # full-scale DC is exact, and the quarter-turn input stays inside the stage limit
    full = np.full(c2.FFT_N, -32768, dtype=np.int64)
    mr, mi, exponent, _ = bt_fft.transform(full, full)
    got = bt_fft.to_float(mr, mi, exponent)
    check("bt_fft_dc_exact", np.array_equal(got, np.fft.fft(full + 1j * full)))
    turn = (1 + 1j) * 23170 * 1j ** (np.arange(c2.FFT_N) // 1024)
    try:
        bt_fft.transform(np.round(turn.real).astype(np.int64), np.round(turn.imag).astype(np.int64))
        check("bt_fft_stage_limit", True)
    except ArithmeticError as error:
        check("bt_fft_stage_limit", False, str(error))


def check_bt_arith():
    rng = np.random.default_rng(33)
    theta = rng.integers(0, 1 << 24, 4000)
    cos, sin = bt_fe.nco_cos_sin(theta)
    ang = 2 * np.pi * theta / float(1 << 24)
    err = np.max(np.abs(cos / 65536.0 - np.cos(ang)) + np.abs(sin / 65536.0 - np.sin(ang)))
    check("bt_fe_nco", err < 1e-4, "max error %.2e" % err)

    x_i = rng.integers(-90000, 90000, 4000)
    x_q = rng.integers(-90000, 90000, 4000)
    phase = rng.integers(0, 1 << 16, 4000)
    y_i, y_q = bt_est.rotate(x_i, x_q, phase)
    ref = (x_i + 1j * x_q) * np.exp(2j * np.pi * phase / 65536.0)
    err = np.abs(y_i + 1j * y_q - ref)
    worst = np.max(err / np.abs(ref))
    same = bt_est.rotate(x_i, x_q, np.zeros(4000, dtype=int))
    check("bt_est_rotator", np.all(err < 2.0 + 5e-5 * np.abs(ref)) and np.array_equal(same[0], x_i),
          "worst relative error %.2e" % worst)

    h = np.exp(rng.uniform(0, np.log(2.0 ** 17), 2000)) * np.exp(2j * np.pi * rng.random(2000))
    h = np.round(h.real) + 1j * np.round(h.imag)
    z = (rng.integers(-2048, 2048, 2000) + 1j * rng.integers(-2048, 2048, 2000)) / 2048.0
    y = np.round(h * z * 0.999)
    keep = np.abs(h) > 0
    got = np.array([bt_eq.cell(int(a.real), int(a.imag), int(b.real), int(b.imag), 1, 0)[:2]
                    for a, b in zip(y[keep], h[keep])])
    exact = 2048.0 * y[keep] / h[keep]
    err_db = 10 * np.log10(np.sum(np.abs(got[:, 0] + 1j * got[:, 1] - exact) ** 2) /
                           np.sum(np.abs(exact) ** 2))
    print("FIGURE model_bt_eq_error_db %.1f" % err_db)
    rebuilt = bt_est.predictor_design()
    check("bt_est_predictor_table", np.array_equal(rebuilt, bt_est.predictor_table()),
          "largest coefficient %.2f" % (np.max(np.abs(rebuilt)) / 4096.0))
    check("bt_eq_quotient", err_db < -60.0, "%.1f dB" % err_db)
    check("bt_eq_weight_limits", bt_eq.cell(5, 5, 0, 0, 3, 0)[2] == 0 and
          bt_eq.cell(5, 5, 100, 0, 0, 0)[2] == 0 and
          bt_eq.cell(5, 5, 100, 0, 100 * 100, 0)[2] == 0 and
          bt_eq.cell(5, 5, 1 << 17, 0, 1, 0)[2] == 255)

    # erased only where no noise value was sent, never on a preamble
    est = {"i": np.zeros(3, dtype=np.int64), "nvar": np.array([0, 5, 0])}
    check("bt_eq_erased", bt_eq.erased(est, {"preamble": 0}).tolist() == [1, 0, 1] and
          not bt_eq.erased(est, {"preamble": 1}).any())


def check_bt_span_end_outlier():
    ws = c2.KL1 * 3
    cfg = {"window_start": ws, "kmin": ws - 400, "kmax": ws + c2.KL1 + 400, "notches": []}
    desc = {"exponent": 12, "gi128": False, "lidx": 0, "preamble": False}
    g0 = (ws - c2.SPAN_MARGIN) % 48
    span = np.arange(c2.SPAN_CELLS)
    channel = 30000 * np.exp(-2j * np.pi * 8 * span / 4096.0)
    grid = np.where((span + g0) % 48 == 0)[0]
    zeros = np.zeros(c2.SPAN_CELLS, dtype=np.int64)
    cls = np.full(c2.SPAN_CELLS, c2.CLS_DATA)

    def estimate(tone_at, phase=0.7, layout=None):
        pilots = channel.copy()
        if tone_at is not None:
            pilots[tone_at] += 42000 * np.exp(1j * phase)
        l_i = np.round(pilots.real).astype(np.int64)
        l_q = np.round(pilots.imag).astype(np.int64)
        out = bt_est.Estimator(layout or cfg).interpolate(desc, zeros, zeros, l_i, l_q, cls, 48,
                                                          g0, 0)
        return out["h_i"] + 1j * out["h_q"]

    # A tone among the predictor pilots must be replaced before the prediction reads it
    clean = estimate(None)
    worst = 0.0
    for tone_at in (grid[9], grid[-10]):
        worst = max(worst, np.max(np.abs(estimate(tone_at) - clean)))
    check("bt_est_span_end_outlier", worst < 300, "largest change %.0f LSB" % worst)

    # and so must a tone on one of the five pilots that feed a side's anchor and step
    worst = 0.0
    for tone_at in np.concatenate([grid[:bt_est.SCREEN_PILOTS], grid[-bt_est.SCREEN_PILOTS:]]):
        for phase in (0.7, 2.3, 3.9, 5.5):
            worst = max(worst, np.max(np.abs(estimate(tone_at, phase) - clean)))
    check("bt_est_segment_end_screen", worst < 300, "largest change %.0f LSB" % worst)
    check("bt_est_screen_table", bt_est.screen_row(96) == [(36657, 24493), (-16568, -39999),
                                                           (-3017, 15166)])

    # and so must a tone on an edge pilot that anchors a side, off and on the grid
    notch = (ws + 1203, ws + 1330)
    layouts = ((dict(cfg, kmin=ws + 150), ws + 150), (dict(cfg, kmin=ws), ws),
               (dict(cfg, kmax=ws + 3300), ws + 3300),
               (dict(cfg, notches=[notch]), notch[0] - 1),
               (dict(cfg, notches=[notch]), notch[1] + 1))
    worst = 0.0
    for layout, carrier in layouts:
        clean = estimate(None, layout=layout)
        tone_at = carrier - (ws - c2.SPAN_MARGIN)
        for phase in (0.7, 2.3, 3.9, 5.5):
            change = np.abs(estimate(tone_at, phase, layout) - clean)
            worst = max(worst, np.max(np.delete(change, tone_at)))
    check("bt_est_edge_pilot_screen", worst < 300, "largest change %.0f LSB" % worst)


def check_bt_noise_rules():
    values = list(range(1, 4096)) + [int(1.37 ** n) for n in range(30, 70)]
    worst = max(abs(bt_est.level(x) - 16 * math.log2(x)) for x in values)
    check("bt_est_noise_level", bt_est.level(0) == 0 and bt_est.level(1) == 0 and
          bt_est.level(24) == 72 and worst < 2.5,
          "largest error %.3f sixteenths" % worst)

    # the fall follows G/B while zero residuals carry B across 2^17
    reads = []
    for count in (17, 18):
        estimator = bt_est.Estimator({})
        estimator.glob = (403377, 12)
        estimator.group = [None, (2000000, 12, False)] + [None] * (bt_est.GROUPS - 2)
        before, group_read = estimator._update([(s, 0) for s in range(count)], 12)
        reads.append((before[1], group_read[1]))
    step = 10 * math.log10(reads[1][1] / reads[0][1])
    fall = 10 * math.log10(reads[1][0] / reads[0][0])
    check("bt_est_noise_fall_smooth", reads[0][0] >= 1 << 17 > reads[1][0] and
          abs(step - fall) < 0.4, "group read moves %.2f dB for a %.2f dB move of B" % (
              step, fall))
    ratio = max(abs(bt_est.fall_scale(1 << 30, f) / (1 << 30) / 2.0 ** (-f / 16.0) - 1)
                for f in range(64))
    check("bt_est_noise_fall_table", ratio < 1e-4, "largest error %.1e" % ratio)

    # an empty global state and R start from the median of three residuals, the groups of
    # those three move a quarter of the way from 0, and an empty group starts from the
    # global state
    estimator = bt_est.Estimator({})
    before, _ = estimator._update([(116, 1300000000), (236, 120050), (326, 30761),
                                   (400, 50000)], 12)
    want = 120050 + ((50000 - 120050) >> 2)
    check("bt_est_noise_global_start", before[5] is None and before[7] == 120050 and
          estimator.glob == (want, 12) and estimator.group[8] == (want, 12, False) and
          estimator.group[2] == (1300000000 >> 2, 12, False) and
          estimator.group[6] == (30761 >> 2, 12, False) and
          estimator.settling == bt_est.GLOBAL_SETTLE - 1,
          "global %s, groups 2, 6, 8 %s, read %s" % (
              estimator.glob, [estimator.group[g] for g in (2, 6, 8)], before[5:9]))
    estimator = bt_est.Estimator({})
    out = estimator._limit([(500, 900000)], [(116, 1300000000), (236, 120050), (326, 30761)],
                           12, True)
    check("bt_est_cp_reference_start", estimator.cp_reference == (120050, 12) and
          out[0] == (500, 120050, 120050), "R %s, grid %s" % (estimator.cp_reference, out[0]))

    # the CP limit falls from 4R to R as a grid residual rises from 4R to 7R
    estimator = bt_est.Estimator({})
    estimator.cp_reference = (1000, 12)
    out = estimator._limit([(100, 4000), (200, 5000), (300, 7500)], [], 12, True)
    check("bt_est_cp_limit_continuous", out == [(100, 4000), (200, 3000, 3000),
                                                (300, 1000, 1000)], "%s" % out)

    # a CP residual above 16 R moves its group and R but not the global state
    estimator = bt_est.Estimator({})
    estimator.cp_reference = (1000, 12)
    estimator.glob = (1500, 12)
    residuals = estimator._limit([], [(100, 20000), (200, 1200)], 12, True)
    estimator._update(residuals, 12)
    check("bt_est_cp_far_above", residuals[0][3] and not residuals[1][3] and
          estimator.glob == (1500 + ((1200 - 1500) >> 4), 12) and
          estimator.group[2] == (1500 + ((20000 - 1500) >> 2), 12, True),
          "global %s, group 2 %s" % (estimator.glob, estimator.group[2]))

    # a measuring residual above a group marks it, a marked group falls by a quarter on a
    # replaced residual, another grid residual above it clears the mark, and an unmarked
    # group is cut to the replacement
    estimator = bt_est.Estimator({})
    estimator.cp_reference = (1000, 12)
    standing = estimator._limit([(100, 9000)], [], 12, True, {100})
    estimator.glob = (1000, 12)
    estimator.group[2] = (1000, 12, False)
    states = []
    for residual in (standing[0], (110, 1000, 1000), (120, 4000), (130, 1000, 1000)):
        estimator._update([residual], 12)
        states.append(estimator.group[2])
    want = [(3000, 12, True), (2500, 12, True), (2875, 12, False), (1000, 12, False)]
    check("bt_est_noise_group_mark", standing == [(100, 9000, None, False, True)] and
          states == want, "standing %s, group 2 %s" % (standing, states))

    # the spread term of a unit tap reads the pilot's error energy
    worst = max(abs(bt_est.spread_term(16384, bt_est.level(e)) / float(e) - 1)
                for e in (10 ** 5, 3 * 10 ** 6, 7 * 10 ** 8))
    check("bt_est_spread_term", worst < 1 / 16.0, "largest error %.3f" % worst)


def check_bt_chain():
    ws = 128 * 150 - c2.KL1 // 2
    cfg = {"bw6": False, "gi128": False, "window_start": ws, "kmin": ws, "kmax": ws + c2.KL1 - 1,
           "notches": [], "rc_enable": False, "qam": 4096, "man_lmod": 1}
    st = stimulus.make(cfg, "DPD", seed=12)
    regs = dict(cfg, man_timing=st["lead_in"] + st["ng"], man_nco=0, man_step=2 << 28,
                preamble_threshold=0x300, dc_override=1, iq_override=1, agc_override=1,
                agc_gain_value=1 << 12)
    symbols, beats, _ = bt_chain.run(st["i"], st["q"], regs, 3)
    err = 0.0
    ref = 0.0
    for sym, tsym in zip(symbols, st["symbols"]):
        if sym["preamble"]:
            continue
        sent = dict(zip(tsym["k"].tolist(), tsym["cells"].tolist()))
        data = np.where((sym["cls"] == c2.CLS_DATA) & (sym["weight"] > 0))[0]
        cells = np.array([sent[int(k)] for k in ws - c2.SPAN_MARGIN + data])
        err += np.sum(np.abs((sym["i"][data] + 1j * sym["q"][data]) / 2048.0 - cells) ** 2)
        ref += np.sum(np.abs(cells) ** 2)
    mer = 10 * np.log10(ref / err)
    print("FIGURE model_bt_clean_mer_gi64_backoff0_db %.2f" % mer)
    check("bt_chain_clean_mer", mer > 45.0, "%.2f dB" % mer)
    check("bt_chain_preamble", [s["preamble"] for s in symbols] == [False, True, False])
    n_pre = sum(1 for b in beats if (b[1] >> 44) & 1)
    check("bt_chain_preamble_cells", n_pre == c2.KL1, "%d cells" % n_pre)


def check_bt_comb():
    ws = 2 * c2.KL1 + 517
    cfg = {"bw6": False, "gi128": False, "window_start": ws, "kmin": ws - 50, "kmax": ws + 3000,
           "notches": [], "rc_enable": False, "qam": 1024, "man_lmod": 1}
    st = stimulus.make(cfg, "DDDD", seed=15)
    regs = dict(cfg, man_timing=st["lead_in"] + st["ng"] - 4, man_nco=0, man_step=2 << 28,
                preamble_threshold=0x300, dc_override=1, iq_override=1, agc_override=1,
                agc_gain_value=1 << 12)
    symbols, _, _ = bt_chain.run(st["i"], st["q"], regs, 4, equalize=False)
    combs = [sym["comb"] for sym in symbols]
    check("bt_acq_comb_clean", combs == [1, 2, 3, 0], "combs %s" % combs)
    votes = bt_acq.comb_check(*symbols[0]["mant"], regs, False)[1]
    check("bt_acq_comb_votes", votes[1] >= 8 and votes[1] > 2 * max(votes[0], votes[2], votes[3]),
          "votes %s" % votes)

    # manual mode keeps a wrong MAN_LMOD
    regs["man_lmod"] = 2
    symbols, _, _ = bt_chain.run(st["i"], st["q"], regs, 4, equalize=False)
    lidx = [sym["desc"]["lidx"] for sym in symbols]
    flush = [sym["desc"]["flush"] for sym in symbols]
    check("bt_acq_comb_manual", lidx == [2, 3, 4, 5] and flush == [True, False, False, False],
          "lidx %s, flush %s" % (lidx, flush))

    # automatic mode takes the first decided comb, then needs two mismatches in a row
    descs = bt_acq.Descriptors(False, 0)
    out = [descs.release(seq, False, False, False, 12, comb=comb)
           for seq, comb in enumerate([None, 2, 3, 1, 2, 3])]
    lidx = [d["lidx"] for d in out]
    flush = [d["flush"] for d in out]
    check("bt_acq_comb_correction", lidx == [0, 2, 3, 4, 6, 7] and
          flush == [True, True, False, False, True, False], "lidx %s, flush %s" % (lidx, flush))

    # a drop or a gap sets the remeasure flag, and l counts over the gap
    descs = bt_acq.Descriptors(False, 0)
    plan = [(0, 0, False), (1, 1, True), (2, 3, False), (5, 2, False), (6, None, False),
            (7, 0, False)]
    out = [descs.release(seq, False, False, False, 12, comb=comb, drop=drop)
           for seq, comb, drop in plan]
    lidx = [d["lidx"] for d in out]
    flush = [d["flush"] for d in out]
    check("bt_acq_remeasure", lidx == [0, 1, 3, 6, 7, 8] and
          flush == [True, False, True, True, False, False], "lidx %s, flush %s" % (lidx, flush))

    # a tone on one grid carrier moves one vote only
    mant_r, mant_i = (np.zeros(c2.FFT_N, dtype=np.int64) for _ in range(2))
    rng = np.random.default_rng(16)
    mant_r[:] = rng.integers(-1000, 1000, c2.FFT_N)
    mant_i[:] = rng.integers(-1000, 1000, c2.FFT_N)
    tone = (ws + 11) // 12 * 12 - ws + c2.SPAN_MARGIN + 2296
    mant_r[tone % c2.FFT_N] = 100000
    comb, votes = bt_acq.comb_check(mant_r, mant_i, regs, False)
    check("bt_acq_comb_tone", comb is None, "votes %s" % votes)


def check_bt_loop():
    table = (524288, 309505, 163534, 83012, 41667, 20854, 10430, 5215, 2608, 1304, 652, 326,
             163, 81, 41, 20, 10, 5)
    check("bt_loop_angle_table", bt_loop.ANGLES == table)
    rng = np.random.default_rng(17)
    worst = 0.0
    for mag, ang in zip(2.0 ** rng.uniform(0, 22.5, 5000), rng.uniform(-np.pi, np.pi, 5000)):
        x = int(round(mag * np.cos(ang)))
        y = int(round(mag * np.sin(ang)))
        if x or y:
            exact = np.arctan2(y, x) / (2 * np.pi) * 65536
            worst = max(worst, abs((bt_loop.atan_turns(x, y) - exact + 32768) % 65536 - 32768))
    check("bt_loop_atan", worst < 0.62, "worst %.2f LSB" % worst)

    # 30 pilots at 0.1 turn, one tone 15 dB up at the opposite phase
    phase = np.exp(2j * np.pi * 0.1)
    signs = rng.integers(0, 2, 30)
    cells = 20000 * phase * np.where(signs == 1, -1, 1)
    spans = list(range(100, 3100, 100))
    beats = [(int(round(c.real)), int(round(c.imag)), int(b)) for c, b in zip(cells, signs)]
    clean = bt_loop.cpe(beats, spans)
    beats[0] = (-int(20000 * 6 * phase.real), -int(20000 * 6 * phase.imag), 0)
    tone = bt_loop.cpe(beats, spans)
    check("bt_loop_cpe", clean == round(0.1 * 65536) and abs(tone - clean) <= 1 and
          bt_loop.cpe([], []) is None and bt_loop.cpe([(0, 0, 1)], [100]) == 0,
          "clean %d, with tone %d" % (clean, tone))

    # a pilot that turns a quarter turn against the others between two passes is left out
    # of the CPE sum, and four such pilots of 30 are too many for the test
    first = [(int(round(c.real)), int(round(c.imag)), int(b)) for c, b in zip(cells, signs)]
    turned = 20000 * phase * np.exp(2j * np.pi * 0.05) * np.where(signs == 1, -1, 1)
    second = [(int(round(c.real)), int(round(c.imag)), int(b)) for c, b in zip(turned, signs)]
    previous = bt_loop.manual_pass(first, spans)["state"]
    odd = list(second)
    odd[7] = (int(round((1j * turned[7]).real)), int(round((1j * turned[7]).imag)), odd[7][2])
    many = list(odd)
    for slot in (12, 17, 22):
        many[slot] = (int(round((1j * turned[slot]).real)), int(round((1j * turned[slot]).imag)),
                      many[slot][2])
    out_one = bt_loop.inconsistent(bt_loop.pass_state(odd, spans)[1], spans, previous)
    out_many = bt_loop.inconsistent(bt_loop.pass_state(many, spans)[1], spans, previous)
    steady = bt_loop.cpe(second, spans, previous)

    # a beat held out of the previous pass leaves the changes above it paired by span
    short = bt_loop.pass_state(first[:3] + first[4:], spans[:3] + spans[4:])
    out_short = bt_loop.inconsistent(bt_loop.pass_state(odd, spans)[1], spans, short)
    check("bt_loop_cpe_consistency_pairing", out_short == {7}, "left out %s" % sorted(out_short))
    check("bt_loop_cpe_consistency", out_one == {7} and out_many == set() and
          bt_loop.cpe(odd, spans, previous) == steady and steady == round(0.15 * 65536),
          "one %s, four %s, CPE %d" % (sorted(out_one), sorted(out_many), steady))

    # the screen leaves out the turned pilot, both of whose pairs are bad, with no previous pass
    odd_phases = [bt_loop.short_atan(*v) for v in bt_loop.pass_state(odd, spans)[1]]
    screened, bad = bt_loop.screen(odd_phases, spans, [True] * 30)
    check("bt_loop_cpe_screen", screened == {7} and bad == {7, 8} and
          bt_loop.cpe(odd, spans, None) == steady,
          "left out %s, bad pairs %s" % (sorted(screened), sorted(bad)))

    # the ramp of a window 4.3 samples early is taken off before the sum
    early = np.exp(2j * np.pi * (0.15 - 4.3 * (np.array(spans) - 1800) / 4096))
    ramped = 20000 * early * np.where(signs == 1, -1, 1)
    ramp_beats = [(int(round(c.real)), int(round(c.imag)), int(b)) for c, b in zip(ramped, signs)]
    ramp_phases = [bt_loop.short_atan(*v) for v in bt_loop.pass_state(ramp_beats, spans)[1]]
    timing = bt_loop.manual_timing(ramp_phases, spans, [True] * 30)
    ramp_cpe = bt_loop.cpe(ramp_beats, spans, None)
    check("bt_loop_cpe_manual_ramp", timing == round(-4.3 * 64) and
          abs(ramp_cpe - round(0.15 * 65536)) <= 64,
          "timing %d, CPE %d" % (timing, ramp_cpe))


def check_bt_slope_turn():
    """Starting delay of the clock loop: the slope is turned towards the coarse timing."""
    b = 294588
    unit = bt_loop.SAMPLE_SLOPE
    near_edge = bt_loop.slope_delay(-32444, (int(0.83 * b / 4), b))
    other_edge = bt_loop.slope_delay(32444, (int(-0.83 * b / 4), b))
    inside = bt_loop.slope_delay(10000, (int(0.4 * b / 4), b))
    no_pairs = bt_loop.slope_delay(-32444, (0, 0))

    # the reference update takes the turned slope as its starting delay
    loops = bt_loop.Loops(dict(bt_seq.DEFAULTS, bw6=False, window_start=14632))
    loops.update(20, 0, -32444, 0, 64, (int(0.83 * b / 4), b))
    check("bt_loop_slope_turn", (near_edge, other_edge, inside, no_pairs) ==
          (-(65536 - 32444), 65536 - 32444, -10000, 32444) and loops.tau == near_edge,
          "starting delay %.2f samples for a slope of %.2f against coarse +0.83" % (
              near_edge / unit, -32444 / unit))


def check_bt_frame():
    """Pilots of a window one sample late, framed, and of a window held 0.99 sample off."""
    def pilot_list(ws):
        cfg = {"bw6": False, "gi128": False, "window_start": ws, "kmin": ws,
               "kmax": ws + c2.KL1 - 1, "notches": [], "rc_enable": False}
        return bt_pilot.cp_list(cfg)

    def pilots(spans, signs, late):
        mant = np.zeros(c2.FFT_N, dtype=complex)
        for span, sign in zip(spans, signs):
            ramp = late * (int(span) - bt_loop.HALF_SPAN) / c2.FFT_N
            mant[(int(span) + 2296) % c2.FFT_N] = (-1 if sign else 1) * 30000 * np.exp(
                2j * np.pi * (0.1 + ramp))
        return np.round(mant.real).astype(int), np.round(mant.imag).astype(int)

    unit = bt_loop.SAMPLE_SLOPE
    spans, signs = pilot_list(3 * c2.KL1 + 1000)
    on_time = bt_loop.measure(*pilots(spans, signs, 0), spans, signs)
    late = bt_loop.measure(*pilots(spans, signs, 1), spans, signs, woff=1, frame_woff=0)
    near = abs(late["slope_framed"] - on_time["slope"]) <= 2 and \
        abs(late["cpe"] - on_time["cpe"]) <= 2
    check("bt_loop_frame", near and abs(late["slope"] - unit) < unit // 8,
          "framed slope %d and CPE %d against %d and %d on time, raw slope %.3f samples" % (
              late["slope_framed"], late["cpe"], on_time["slope"], on_time["cpe"],
              late["slope"] / unit))

    # every seventh window start, and 187077 with its centroid 277 bins off the centre
    worst = (0, None)
    for start in range(5 * c2.KL1, 6 * c2.KL1, 7):
        spans, signs = pilot_list(start)
        for late in (0.99, -0.99):
            held = bt_loop.measure(*pilots(spans, signs, late), spans, signs)
            error = abs(held["cpe"] - round(0.1 * (1 << 16)))
            worst = max(worst, (error, start))
    spans, signs = pilot_list(187077)
    held = bt_loop.measure(*pilots(spans, signs, 0.99), spans, signs)
    error = held["cpe"] - round(0.1 * (1 << 16))
    check("bt_loop_held_cpe", abs(error) <= 54 and worst[0] <= 92,
          "CPE of a window 0.99 sample off %d units from the phase of bin 0 at 187077 "
          "(bound 54), %d at worst at %d (bound 92)" % (error, worst[0], worst[1]))


def check_bt_drift_pairing():
    """A beat held out of the pass or of its frame leaves the other drift pairs intact."""
    ws = 312
    cfg = {"bw6": False, "gi128": False, "window_start": ws, "kmin": ws,
           "kmax": ws + c2.KL1 - 1, "notches": [], "rc_enable": False}
    spans, signs = bt_pilot.cp_list(cfg)
    spans = [int(s) for s in spans]
    rng = np.random.default_rng(23)
    channel_phase = rng.uniform(0, 1, len(spans))

    def mant(late):
        out = np.zeros(c2.FFT_N, dtype=complex)
        for span, sign, turn in zip(spans, signs, channel_phase):
            ramp = late * (span - bt_loop.HALF_SPAN) / c2.FFT_N
            out[(span + 2296) % c2.FFT_N] = (-1 if sign else 1) * 30000 * np.exp(
                2j * np.pi * (turn + ramp))
        return np.round(out.real).astype(int), np.round(out.imag).astype(int)

    def drift(frame_out, pass_out):
        def keep(out):
            return [n for n in range(len(spans)) if n != out]
        frame_list = keep(frame_out)
        frame = bt_loop.measure(*mant(0.3), [spans[n] for n in frame_list],
                                [signs[n] for n in frame_list])
        pass_list = keep(pass_out)
        later = bt_loop.measure(*mant(0.32), [spans[n] for n in pass_list],
                                [signs[n] for n in pass_list], frame_pilots=frame["pilots"])
        return later["drift"]

    full = drift(None, None)
    low, high = spans.index(810), spans.index(2520)
    moved = [drift(*case) for case in ((low, None), (None, low), (high, None), (None, high),
                                       (low, low))]
    check("bt_loop_drift_pairing", all(abs(d - full) <= 40 for d in moved) and
          abs(full + round(0.02 * bt_loop.SAMPLE_SLOPE)) <= 40,
          "drift %d for 0.02 sample, %s with a held pilot" % (full, moved))


def check_bt_ts():
    ws = 3 * c2.KL1 + 1000
    for gi128 in (True, False):
        cfg = {"bw6": False, "gi128": gi128, "window_start": ws, "kmin": ws,
               "kmax": ws + c2.KL1 - 1, "notches": [], "rc_enable": False, "qam": 64,
               "man_lmod": 0}
        st = stimulus.make(cfg, "DDDD", seed=14, chan={"cfo": 0.2})
        fe = {"man_nco": 0, "man_step": 2 << 28, "dc_override": 1, "iq_override": 1,
              "agc_override": 1, "agc_gain_value": 1 << 12}
        o_i, o_q, _ = bt_fe.front_end(st["i"], st["q"], fe)
        status = bt_ts.guard_status(o_i, o_q, True, False, 39322)[-1][2]
        truth = st["lead_in"] + st["ng"]
        frac = status["frac_cfo"] - (1 << 16) if status["frac_cfo"] >= (1 << 15) else \
            status["frac_cfo"]
        tag = "bt_ts_gi%s" % ("128" if gi128 else "64")
        check(tag, status["guard_found"] == 1 and status["gi128"] == int(gi128) and
              abs(status["timing"] - truth) <= 1 and abs(frac / 65536.0 + 0.2) < 0.01,
              "timing %d (useful start %d), offset %.4f carrier" % (
                  status["timing"], truth, -frac / 65536.0))


def check_bt_guard_shadow():
    """Guard decision on hand-made window results: Ng 32 against the last Ng 64 ratio."""
    def decide(results):
        ts = bt_ts.TimeSync(True, False, 39322)
        for ng, p, r in results:
            if ts._decide(ng, p, r, 0):
                return ng
        return None

    # Ng 64 signal whose Ng 32 peaks stay close: 32 is shadowed, 64 acquires
    high = decide([(32, 100, 60000), (64, 500, 61000), (32, 100, 60000), (64, 501, 61000)])

    # Ng 32 signal: Ng 64 ratios near 0.5 leave 32 free
    low = decide([(32, 100, 62000), (64, 500, 33000), (32, 101, 62000)])

    # an Ng 32 result right after another Ng 32 result is unpaired and cannot acquire
    unpaired = decide([(64, 500, 20000), (32, 100, 62000), (32, 100, 62000)])
    check("bt_ts_guard_shadow", (high, low, unpaired) == (64, 32, None),
          "acquired %s, %s, %s" % (high, low, unpaired))


def check_bt_dc_hold():
    """Centre carriers at zero offset where the DC loop stops and where the carrier is given
    to the estimator, by the guard in use, against the front-end section."""
    for bw6 in (False, True):
        for gi128, step in ((False, 48), (True, 96), (None, 48)):
            starts = range(0, 384 * 8)
            stopped = {(ws + c2.KL1 // 2) % 384 for ws in starts if bt_fe.dc_hold(0, bw6, ws, gi128)}
            given = {(ws + c2.KL1 // 2) % 384 for ws in starts
                     if bt_fe.held_carrier(0, bw6, ws, gi128) is not None}
            grid = bt_fe.GUARD_GRID[gi128]
            tag = "bt_fe_dc_hold_%s_%s" % ("6mhz" if bw6 else "8mhz",
                                           {False: "gi64", True: "gi128", None: "both"}[gi128])
            check(tag, stopped == set(range(0, 384, step)) and
                  given == set(range(0, 384, grid)),
                  "loop stops at centres %s modulo 384, %d given" % (sorted(stopped), len(given)))

    # half a carrier either way, continual pilot 96 of a block on the carrier off k_0
    half = [bt_fe.dc_hold(1024, False, 101568 - c2.KL1 // 2, False),
            bt_fe.dc_hold(-1024, False, 102335 - c2.KL1 // 2, False),
            bt_fe.dc_hold(1024, False, 101574 - c2.KL1 // 2, False)]
    check("bt_fe_dc_hold_half", half == [True, True, False], "held %s" % half)


def agc_reference(y_i, y_q, manual, shift=12, target=4096, value=1 << 12, freeze=0):
    """Scalar AGC from the front-end section, with the gear start n_g of each mode."""
    h = 2 * (target.bit_length() - 1)
    band = (target * target - ((target * target) >> 2), target * target + ((target * target) >> 2))
    acc = value << 16
    start = None if manual else 0
    power = 0
    out = []
    for n, (yi, yq) in enumerate(zip(y_i, y_q)):
        g = acc >> 16
        oi = max(-32768, min(32767, (yi * g + (1 << 15)) >> 16))
        oq = max(-32768, min(32767, (yq * g + (1 << 15)) >> 16))
        out.append((oi, oq))
        s_n = shift
        if start is not None and start <= n < start + 4096:
            s_n = min(shift, 4 + 2 * ((n - start) // 1024))
        if not freeze:
            e = max(-32768, min(32767, ((target * target - oi * oi - oq * oq) << 12) >> h))
            acc = min((1 << 32) - 1, max(1 << 16, acc + ((g * e) >> s_n)))
        if manual and n < 1024:
            power += oi * oi + oq * oq
            if n == 1023 and not freeze and not band[0] <= power >> 10 <= band[1]:
                start = 1024
    return out, start


def check_bt_agc_gears():
    rng = np.random.default_rng(23)
    count = 7000
    phase = rng.uniform(0.0, 2.0 * np.pi, count)
    # complex RMS of the output at gain 1.0, target 4096, and the expected gear decision
    for rms, manual, freeze, geared in ((512, 1, 0, True), (2048, 1, 0, True),
                                        (2896, 1, 0, True), (4096, 1, 0, False),
                                        (4500, 1, 0, False), (5793, 1, 0, True),
                                        (8192, 1, 0, True), (2048, 1, 1, False),
                                        (2048, 0, 0, False)):
        y_i = np.round(16 * rms * np.cos(phase)).astype(np.int64)
        y_q = np.round(16 * rms * np.sin(phase)).astype(np.int64)
        cfg = {"manual": manual, "agc_shift": 12, "agc_target": 4096, "agc_gain_value": 1 << 12,
               "agc_freeze": freeze}
        loop = bt_fe.Agc(cfg)
        o_i, o_q = loop.run(y_i, y_q)
        ref, start = agc_reference(y_i.tolist(), y_q.tolist(), manual, freeze=freeze)
        same = ref == list(zip(o_i.tolist(), o_q.tolist()))
        name = "bt_fe_agc_gears_%d_%s%s" % (rms, "manual" if manual else "auto",
                                            "_freeze" if freeze else "")
        tail = 10 * np.log10(np.mean(o_i[-1024:] ** 2 + o_q[-1024:] ** 2) / 4096.0 ** 2)
        settled = abs(tail) < 1.0 or freeze or not geared and manual
        check(name, same and loop.geared == geared and settled,
              "bit-exact %s, geared %s, gear start %s, power %.2f dB from the target" % (
                  same, loop.geared, start, tail))


def check_bt_dc_gears():
    """The DC gears: the gain 2^-(dc_shift + 8) and the count held at 1 before they start,
    then a gain of 1 on the first loop sample, halved at every power of two of the count,
    and 2^-(dc_shift + 8) from the count 2^(dc_shift + 8) on."""
    shift = 1
    limit = shift + 8
    end = 1 << limit
    u = np.full(end + 4, 800, dtype=np.int64)
    u[1::2] = -800

    # not started: the slowest gear and no count
    idle = bt_fe.DcLoop({"dc_shift": shift}, 0)
    idle.run(u[:2])
    slow = (800 << (24 - limit)) + (bt_fe._sat_int(-800 - (800 >> limit), 16) << (24 - limit))
    check("bt_fe_dc_gears_idle", idle.count == 1 and idle.acc == slow,
          "count %d, A %d, expected %d" % (idle.count, idle.acc, slow))

    loop = bt_fe.DcLoop({"dc_shift": shift}, 0)
    first = loop.acc
    loop.run(u[:1], geared=True)
    jump = loop.acc - first
    loop.run(u[1:end - 1], geared=True)
    before = loop.acc
    d = loop.acc >> 24
    loop.run(u[end - 1:end], geared=True)
    late = loop.acc - before
    check("bt_fe_dc_gears", jump == 800 << 24 and loop.count == end + 1 and
          late == bt_fe._sat_int(int(u[end - 1]) - d, 16) << (24 - limit),
          "first step %d, count %d, late step %d" % (jump >> 24, loop.count, late))

    # a sample with h and without g takes the slowest gear and leaves the count
    given = bt_fe.DcLoop({"dc_shift": shift}, 0)
    given.run(u[:5], geared=True)
    before = given.acc
    given.run(u[5:6], geared=True, given=True)
    step = bt_fe._sat_int(int(u[5]) - (before >> 24), 16) << (24 - limit)
    check("bt_fe_dc_gears_given", given.count == 6 and given.acc - before == step,
          "count %d, step %d, expected %d" % (given.count, given.acc - before, step))

    # the samples take D from L, which moves only when latched, and q goes with L
    latch = bt_fe.DcLoop({"dc_shift": shift}, 3)
    early = latch.run(np.full(40, 200, dtype=np.int64), geared=True)
    latch.latch()
    late_out = latch.run(np.full(4, 200, dtype=np.int64), geared=True)
    check("bt_fe_dc_latch", set(early.tolist()) == {197} and latch.latched == 200 and
          latch.age == 5 and set(late_out.tolist()) == {0},
          "outputs before the latch %s, L %d, q %d, after %s" % (
              sorted(set(early.tolist())), latch.latched, latch.age,
              sorted(set(late_out.tolist()))))
    latch.run(np.full(1 << 12, 200, dtype=np.int64), geared=True)
    latch.latch()
    check("bt_fe_dc_age_limit", latch.age == shift + 9, "q %d" % latch.age)

    # a hold and a freeze stop the count, an override sets it to the end, a freeze keeps q
    held = bt_fe.DcLoop({"dc_shift": shift}, 0)
    held.run(u, held=True, geared=True)
    frozen = bt_fe.DcLoop({"dc_shift": shift, "dc_freeze": 1}, 0)
    frozen.run(u, geared=True)
    frozen_took = frozen.latch()
    forced = bt_fe.DcLoop({"dc_shift": 12, "dc_override": 1}, 5)
    forced.run(u, geared=True)
    forced.latch()
    check("bt_fe_dc_gears_stopped", held.count == 1 and frozen.count == 1 and
          not frozen_took and frozen.age == 0 and forced.age == 21 and forced.latched == 5,
          "counts %d and %d, frozen q %d, override q %d" % (
              held.count, frozen.count, frozen.age, forced.age))


def check_bt_dc_zone():
    """The zone table against its formula, and z at whole, quarter and half carriers."""
    table = {bw6: tuple(min(63, math.ceil(63 * math.sqrt(size / 2.0 ** q))) for q in range(24))
             for bw6, size in ((False, 8320), (True, 11093))}
    check("bt_fe_dc_zone_table", table == bt_fe.DC_ZONE_WIDTH,
          "formula %s" % (table,))

    # window with neither carrier beside 0 Hz on the grid at any of these offsets
    ws = 100003 - c2.KL1 // 2
    for word, bw6, age, want in ((0, False, 0, 1), (2048 * 3, False, 21, 1),
                                 (1024, False, 21, 4), (-1024, False, 0, 63),
                                 (512, False, 13, 52), (-512, False, 21, 4),
                                 (100, False, 21, 1), (100, False, 0, 11), (1, False, 21, 1), (1024 * 65536 // 87381 + 1, True, 21, 5)):
        zone = bt_fe.zone_terms(age, word, bw6, ws, False)
        if zone is None or zone[0] != want:
            check("bt_fe_dc_zone", False, "word %d, bw6 %s, q %d: %s, expected z %d" % (
                word, bw6, age, zone, want))
            return
    held = bt_fe.zone_terms(21, 0, False, 100008 - c2.KL1 // 2, False)
    below = bt_fe.zone_terms(21, -1024, False, ws, False)
    check("bt_fe_dc_zone", held is None and below[1:] == (100003, -1024),
          "held window %s, half a carrier down %s" % (held, below))

    # a held window: q = 0 until the first entry, 0 after it, 0 at a whole number of carriers
    held = [bt_fe.zone_width(21, 1024, False, True), bt_fe.zone_width(21, 1024, False, True, True),
            bt_fe.zone_width(21, 100, False, True), bt_fe.zone_width(21, 0, False, True)]
    check("bt_fe_dc_zone_held", held == [63, 0, 11, 0], "z %s" % held)


def check_bt_dc_report():
    """One report at a whole-carrier offset moves D to the tuner DC once M has settled."""
    tuner = (48, -16)
    pilot = (40, 25)
    loops = [bt_fe.DcLoop({"dc_shift": 12}, 0) for _ in range(2)]
    for loop, d, m in zip(loops, tuner, pilot):
        loop.run(np.full(1 << 18, d + m, dtype=np.int64), held=True)
    settled = [loop.mean >> 24 for loop in loops]

    # T = F (x + m) and V = F m for a bin gain F, x the DC error
    gain = 900.0 * np.exp(0.7j)
    error = complex(*tuner)
    mean = complex(*pilot)
    entry = gain * (error + mean)
    fill = gain * mean
    ratio = bt_fe.DcAmplitude().entry(int(round(entry.real)), int(round(entry.imag)),
                                      int(round(fill.real)), int(round(fill.imag)), True, 0, 0)
    delta, _ = bt_fe.report_update(loops, ratio)
    for loop, d, m, change in zip(loops, tuner, pilot, delta):
        loop.run(np.array([d + m], dtype=np.int64), held=True, delta=change)
    for loop in loops:
        loop.latch()
    moved = [loop.estimate() for loop in loops]
    check("bt_fe_dc_report", settled == [88, 9] and
          all(abs(a - b) <= 1 for a, b in zip(moved, tuner)),
          "M %s, D %s for DC %s" % (settled, moved, list(tuner)))

    # a small replacement is dropped, and a step replaces the loop's own term of its sample,
    # so the next sample takes the first gear, a gain of 1
    small = bt_fe.DcAmplitude().entry(1000, 1000, 900, 900, True, 0, 0)
    loop = bt_fe.DcLoop({"dc_shift": 12}, 0)
    loop.run(np.array([1000, 1000], dtype=np.int64), held=False, delta=1 << 20, geared=True)
    check("bt_fe_dc_report_dropped", small is None and loop.acc == (1 << 36) - (3096 << 24),
          "ratio %s, A %d" % (small, loop.acc))

    # an entry due where the loop runs is dropped, also where the carrier is given, and
    # leaves the estimate as it was. Where the carrier is given, the loop runs at its
    # slowest gear, and elsewhere its first gear takes D to the first sample at once.
    results = []
    slow = [0, 0]
    for j in range(64):
        slow = [a + (bt_fe._sat_int(8 * x - (a >> 24), 16) << 4) for a, x in zip(slow, (5, -3))]
    for centre in (0, 12, 5):
        ws = (centre - c2.KL1 // 2) % 384 + 384 * 8
        stream = bt_fe.Stream(np.full(64, 5), np.full(64, -3), {"dc_shift": 12, "window_start": ws},
                              0, 1 << bt_fe.STEP_FRAC)
        stream.dc_boundary(0, 0)
        stream.dc_due[9] = (((4096, -2048), (0, 0), (300, 200), (0, 0), 1 << 16), 7)
        stream.finish()
        results.append((bt_fe.held_carrier(0, False, ws, False) is not None,
                        bt_fe.dc_hold(0, False, ws, False), stream.dc[0].acc, stream.dc[1].acc,
                        stream.dc[0].count, stream.dc_dropped, stream.amplitude.amp,
                        stream.amplitude.seq))
    check("bt_fe_dc_report_loop_runs",
          results == [(True, True, 4096 << 16, -2048 << 16, 1, [], (300, 200), 7),
                      (True, False, slow[0], slow[1], 1, [7], (0, 0), 0),
                      (False, False, 40 << 24, -24 << 24, 65, [7], (0, 0), 0)],
          "given, stopped, A, count, dropped, estimate %s" % results)


def check_bt_stream():
    ws = 3 * c2.KL1 + 1000
    cfg = {"bw6": False, "gi128": False, "window_start": ws, "kmin": ws, "kmax": ws + c2.KL1 - 1,
           "notches": [], "rc_enable": False, "qam": 64, "man_lmod": 0}
    st = stimulus.make(cfg, "DDD", seed=18, chan={"cfo": 0.3, "snr_db": 30.0})
    fe = {"dc_shift": 12, "iq_shift": 12, "agc_shift": 12, "agc_target": 2896}
    rng = np.random.default_rng(19)

    # constant word and step, random request sizes
    o_i, o_q, clips = bt_fe.front_end(st["i"], st["q"], dict(fe, man_nco=-4321,
                                                              man_step=(2 << 28) + 7000))
    stream = bt_fe.Stream(st["i"], st["q"], fe, -4321, (2 << 28) + 7000)
    n = 0
    while not stream.ended:
        n = stream.produce(n + int(rng.integers(1, 900)))
    check("bt_fe_stream_constant", n == len(o_i) and np.array_equal(stream.o_i[:n], o_i) and
          np.array_equal(stream.o_q[:n], o_q) and stream.clips == clips, "%d outputs" % n)

    # word, step and position step changes against a per-sample schedule
    word_at = {0: 100, 3001: -2000, 3002: 7, 9000: 1 << 22}
    step_at = {0: 2 << 28, 1200: (2 << 28) - 999, 1201: (2 << 28) + 12345,
               2500: (2 << 28) + 12345, 4000: 1}
    jump_at = {1201: 1 << 27, 2500: -(3 << 28), 4000: 5 << 28}
    stream = bt_fe.Stream(st["i"], st["q"], fe, word_at[0], step_at[0])
    for j, w in word_at.items():
        if j:
            stream.set_word(j, w)
    for k, s in step_at.items():
        if k:
            stream.set_step(k, s, jump_at.get(k, 0))
    n = 0
    while not stream.ended:
        n = stream.produce(n + int(rng.integers(1, 900)))
    theta = []
    held = []
    phase = 0
    word = 0
    for j in range(stream.count):
        word = word_at.get(j, word)
        theta.append(phase)
        held.append(bt_fe.dc_hold(word, 0, 0, False))
        phase = (phase + word) % (1 << 24)
    loops = (bt_fe.DcLoop(fe, 0), bt_fe.DcLoop(fe, 0))
    a_i = np.concatenate([loops[0].run(stream.u_i[j:j + 1], h) for j, h in enumerate(held)])
    a_q = np.concatenate([loops[1].run(stream.u_q[j:j + 1], h) for j, h in enumerate(held)])
    c_i, c_q = bt_fe.iq_correction(a_i, a_q, fe)
    m_i, m_q = bt_fe.rotate(c_i, c_q, np.array(theta, dtype=np.int64))
    pos = []
    p = 0
    step = 0
    for k in range(n):
        step = min(max(step_at.get(k, step), 1 << 28), (1 << 32) - 1)
        pos.append(p)
        p += min(max(step + jump_at.get(k, 0), 1 << 28), (1 << 32) - 1)
    y_i, y_q = bt_fe.interpolate(m_i, m_q, np.array(pos, dtype=np.int64), bt_fe.farrow_table())
    o_i, o_q, _ = bt_fe.agc(y_i, y_q, fe)
    check("bt_fe_stream_schedule", np.array_equal(stream.o_i[:n], o_i) and
          np.array_equal(stream.o_q[:n], o_q) and (p >> 28) + 4 > len(m_i) - 1,
          "%d outputs, last position %.3f" % (n, pos[-1] / 2.0 ** 28))
    try:
        stream.set_word(100, 0)
        check("bt_fe_stream_late_change", False, "a word for a used sample was taken")
    except RuntimeError:
        check("bt_fe_stream_late_change", True)

    # time synchronizer fed in pieces
    ts = bt_ts.TimeSync(True, False, 39322)
    n = 0
    while n < len(o_i):
        n = min(len(o_i), n + int(rng.integers(1, 5000)))
        ts.advance(o_i, o_q, n)
    ref = bt_ts.guard_status(o_i, o_q, True, False, 39322)
    got = [(h["end"], h["ng"], h["status"]) for h in ts.history]
    check("bt_ts_stream", got == ref, "%d window results" % len(got))


def check_bt_framer():
    rng = np.random.default_rng(23)
    for ng in (64, 32):
        ts = c2.FFT_N + ng
        first = 137
        framer = bt_ts.Framer(ng, first)
        requests = {}
        applied = 0
        ok = True
        for s in range(200):
            place = framer.take()
            if s in requests:
                applied += requests[s]
            expect = first + s * ts + applied
            ok &= (place["seq"] == s and place["useful"] == expect and
                   place["woff"] == applied and
                   place["boundary"] == first + s * ts + (applied - requests.get(s, 0)) - ng)

            # a newer request replaces a waiting one, and a count of 0 acts as 1
            if rng.random() < 0.3:
                late = bool(rng.integers(0, 2))
                count = int(rng.integers(0, 9))
                framer.request_slip(not late, 8)
                framer.request_slip(late, count)
                requests[s + 1] = max(1, count) * (1 if late else -1)
        check("bt_ts_framer_slips_ng%d" % ng, ok, "%d slips, woff %d" % (len(requests), applied))
    framer = bt_ts.Framer(64, 20)
    check("bt_ts_framer_no_boundary", framer.take()["boundary"] is None and
          framer.take()["boundary"] == 20 + 4160 - 64)


# -----------------------------------------------------------------------------
# Automatic mode
# -----------------------------------------------------------------------------
def check_bt_int_search():
    rng = np.random.default_rng(29)
    ws = c2.KL1 + 77
    cfg = {"bw6": False, "gi128": False, "window_start": ws, "kmin": ws, "kmax": ws + c2.KL1 - 1,
           "notches": [], "rc_enable": False}
    cps, _ = bt_pilot.cp_list(cfg)
    threshold = 0x300

    # unit-power data cells of random phase and pilots at 7/3
    def held(offset, pilots=True):
        cells = 3000 * np.exp(2j * np.pi * rng.random(c2.FFT_N))
        mant_r = np.round(cells.real).astype(np.int64)
        mant_i = np.round(cells.imag).astype(np.int64)
        if pilots:
            for c in cps.tolist():
                amp = 3000 * 7.0 / 3.0
                b = (c + offset + 2296) % c2.FFT_N
                phase = np.exp(2j * np.pi * rng.random())
                mant_r[b] = int(round(amp * phase.real))
                mant_i[b] = int(round(amp * phase.imag))
        return mant_r, mant_i

    found = []
    for m in (-50, -23, 0, 17, 50):
        found.append(bt_acq.int_decide(bt_acq.int_votes(*held(m), cps, threshold)))
    check("bt_acq_int_search", found == [-50, -23, 0, 17, 50], "decided %s" % found)
    outside = [bt_acq.int_decide(bt_acq.int_votes(*held(m), cps, threshold)) for m in (-51, 51)]
    noise = bt_acq.int_decide(bt_acq.int_votes(*held(0, pilots=False), cps, threshold))
    check("bt_acq_int_undecided", outside == [None, None] and noise is None,
          "offset 51 %s, data only %s" % (outside, noise))

    # vote counts at half a carrier: the lower neighbour is taken when it holds half the top
    def votes(**counts):
        v = np.full(2 * bt_acq.INT_RANGE + 1, 4, dtype=np.int64)
        for name, count in counts.items():
            v[int(name[1:]) * (-1 if name[0] == "m" else 1) + bt_acq.INT_RANGE] = count
        return v

    picks = [bt_acq.int_decide(votes(p20=25, p19=13)), bt_acq.int_decide(votes(p20=25, p19=12)),
             bt_acq.int_decide(votes(p10=20, p11=20)), bt_acq.int_decide(votes(m50=25, m49=20)),
             bt_acq.int_decide(votes(m49=25, m50=20)), bt_acq.int_decide(votes(p5=25, p8=13))]
    check("bt_acq_int_lower_neighbour", picks == [19, 20, 10, -50, -50, None],
          "decided %s" % picks)

    # two decisions in a row confirm, a gap or a change does not
    search = bt_acq.IntSearch()
    steps = []
    for seq, m in ((0, 12), (2, 12), (3, 11), (4, 12), (5, 12), (6, 3)):
        offset_r, offset_i = held(m)
        steps.append(search.symbol(seq, offset_r, offset_i, cps, threshold)[1])
    check("bt_acq_int_confirm", steps == [False, False, False, False, True, False] and
          search.valid and search.int_cfo == -12, "confirmed %s, int_cfo %d" % (
              steps, search.int_cfo))


def check_bt_lock_detector():
    detector = bt_seq.LockDetector(3, 4)
    flags = []
    for verdict in (True, None, True, False, True, True, True, None, False, False, False, None,
                    True, False, False, True, False, False, False, False):
        detector.judge(verdict)
        flags.append(int(detector.locked))
    expect = [0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0]
    zero = bt_seq.LockDetector(0, 0)
    zero.judge(True)
    locked_at_once = zero.locked
    zero.judge(False)
    check("bt_seq_lock_detector", flags == expect and locked_at_once and not zero.locked,
          "flags %s" % "".join(map(str, flags)))


def auto_case(chan, kinds, seed=41, lead_in=1234.0, bw6=False, gi128=False):
    ws = c2.KL1 + 77
    cfg = {"bw6": bw6, "gi128": gi128, "window_start": ws, "kmin": ws, "kmax": ws + c2.KL1 - 1,
           "notches": [], "rc_enable": False, "qam": 4096, "man_lmod": 2}
    st = stimulus.make(cfg, kinds, chan=chan, seed=seed, lead_in=lead_in)
    regs = dict(cfg, manual=0, guard_auto=1, guard_threshold=0x8000, preamble_threshold=0x300,
                dc_freeze=0, dc_override=0, dc_shift=12, dc_i_value=0, dc_q_value=0,
                iq_freeze=0, iq_override=0, iq_shift=12, iq_gain_value=0, iq_phase_value=0,
                agc_freeze=0, agc_override=0, agc_shift=12, agc_gain_value=1 << 12,
                agc_target=2896)
    return st, regs, bt_seq.Chain(st["i"], st["q"], regs).go()


def truth_offset(st, record, ppm, skipped=(), bw6=False):
    """Window start against the nearest transmitted useful start: (symbol, elementary samples)."""
    per_input = tx.input_per_elementary(bw6) * (1.0 + ppm * 1e-6)
    elementary = record["input_position"] / per_input
    elementary += sum(count for at, count in skipped if record["input_position"] >= at) / per_input
    j = int(round((elementary - st["lead_in"] - st["ng"]) / st["ts"]))
    return j, elementary - (st["lead_in"] + st["ng"] + j * st["ts"])


def check_bt_auto():
    cfo = 3.3
    ppm = 20.0
    st, regs, chain = auto_case({"cfo": cfo, "ppm": ppm}, "D" * 12 + "P" + "D" * 21)
    walk = [e["state"] for e in chain.events if e["event"] == "STATE"]
    others = [(e["event"], e.get("int_cfo")) for e in chain.events
              if e["event"] not in ("STATE", "GUARD")]
    check("bt_auto_walk", walk == list(bt_seq.STATES[1:]) and len(chain.runs) == 1 and
          others == [("INT_CFO", -3), ("LOCK", None)], "%s, %s" % (walk, others))

    # judged symbols against the transmitter
    kinds = []
    worst = 0.0
    err = 0.0
    ref = 0.0
    for sym in chain.judged:
        j, offset = truth_offset(st, sym, ppm)
        tsym = st["symbols"][j]
        worst = max(worst, abs(offset))
        kinds.append(sym["preamble"] == tsym["preamble"] and
                     (sym["preamble"] or sym["desc"]["lidx"] % 4 == tsym["lmod"]))
    bt_chain.back_end(chain.released, chain.cfg)
    settled = chain.released[-1]["seq"] - 8
    for sym in chain.released:
        if sym["preamble"] or sym["seq"] < settled:
            continue
        j, _ = truth_offset(st, sym, ppm)
        tsym = st["symbols"][j]
        sent = dict(zip(tsym["k"].tolist(), tsym["cells"].tolist()))
        data = np.where((sym["cls"] == c2.CLS_DATA) & (sym["weight"] > 0))[0]
        cells = np.array([sent[int(k)] for k in regs["window_start"] - c2.SPAN_MARGIN + data])
        err += np.sum(np.abs((sym["i"][data] + 1j * sym["q"][data]) / 2048.0 - cells) ** 2)
        ref += np.sum(np.abs(cells) ** 2)
    mer = 10 * np.log10(ref / err)
    print("FIGURE model_bt_auto_settled_mer_db %.2f" % mer)
    check("bt_auto_symbols", all(kinds) and len(kinds) >= 25 and worst < 1.0 and mer > 45.0,
          "%d judged, l mod 4 and preamble flags %s, window within %.2f samples, MER of the"
          " valid cells of the last eight %.2f dB" % (
              len(kinds), "right" if all(kinds) else "wrong", worst, mer))

    # dropped before F, held up to R = L + HOLD, drained from R, and the hold changes
    # nothing but the drain and the flush of the first drained symbol
    entered = {e["state"]: e["seq"] for e in chain.events if e["event"] == "STATE"}
    frame, fill = entered.get("FRAME"), entered.get("FILL")
    held = bt_seq.Chain(st["i"], st["q"], dict(regs, release_hold=2)).go()
    ok = frame is not None and fill is not None
    for hold, result in ((0, chain), (2, held)):
        for sym in result.probed if ok else []:
            seq = sym["seq"]
            want = "unjudged" if seq < frame else "held" if seq < fill + hold else "drained"
            ok &= sym["outcome"] == want
        ok &= bool(result.released) and result.released[0]["seq"] == fill + hold and \
            result.released[0]["desc"]["flush"]
    ok &= [(e["event"], e["seq"]) for e in chain.events] == \
        [(e["event"], e["seq"]) for e in held.events]
    ok &= all(a["desc"]["lidx"] == b["desc"]["lidx"] and a.get("locks") == b.get("locks")
              for a, b in zip(chain.probed, held.probed))
    check("bt_auto_release_point", ok,
          "FRAME at %s, FILL at %s, first drained %s and %s with HOLD 0 and 2" % (
              frame, fill, chain.released[0]["seq"] if chain.released else None,
              held.released[0]["seq"] if held.released else None))

    # loops settle on the applied offsets, the step within 0.5 ppm
    word, corr = chain.runs[-1].in_use
    word = word - (1 << 24) if word >= 1 << 23 else word
    expect_word = cfo * bt_loop.NCO_PER_CARRIER[False]
    expect_corr = ppm * 1e-6 * bt_fe.NOMINAL_STEP[False]
    final = truth_offset(st, chain.released[-1], ppm)[1]
    check("bt_auto_loops_settle", abs(word - expect_word) <= 2 and
          abs(corr - expect_corr) <= 268 and abs(final) < 0.05,
          "word %d for %.1f, step correction %d for %.1f, last window %+.3f samples" % (
              word, expect_word, corr, expect_corr, final))

    # a symbol lost to an FFT overrun leaves a gap, and the next one flushes with its own l
    lost = chain.released[-4]["seq"]
    again = bt_seq.Chain(st["i"], st["q"], regs, drop_seqs=[lost]).go()
    before = {sym["seq"]: sym["desc"] for sym in chain.released}
    after = {sym["seq"]: sym["desc"] for sym in again.released}
    same = all(after[seq] == before[seq] for seq in after if seq < lost)
    follow = after.get(lost + 1, {})
    check("bt_auto_overrun_gap", lost not in after and same and follow.get("flush") is True and
          follow.get("lidx") == before[lost + 1]["lidx"] and again.lost == [lost],
          "symbol %d lost, the next released with l %s and flush %s" % (
              lost, follow.get("lidx"), follow.get("flush")))

    # an offset beyond the search range times out in CFO, eight boundaries after entry,
    # and restarts from input 2n + NCO_LEAD at the nominal step
    st, regs, chain = auto_case({"cfo": 51.0}, "D" * 13, seed=43)
    events = [(e["event"], e["run"], e["seq"]) for e in chain.events if e["event"] != "GUARD"]
    timeout = [e for e in chain.events if e["event"] == "TIMEOUT"]
    restart = [e for e in chain.events if e["event"] == "RESTART"]
    cfo_entry = [e["n"] for e in chain.events if e["state"] == "CFO"][:1]
    j = None
    if timeout and cfo_entry:
        j = 2 * timeout[0]["n"] + bt_seq.NCO_LEAD
    check("bt_auto_cfo_timeout", events[:6] == [
        ("STATE", 0, None), ("STATE", 0, None), ("STATE", 0, 0), ("TIMEOUT", 0, 8),
        ("STATE", 1, None), ("RESTART", 1, None)] and timeout[0]["n"] == cfo_entry[0] + 8 * 4160
        and restart[0]["input"] == j and chain.runs[1].start == j and not chain.released,
        "%s, restart at input %s" % (events[:6], j))

    # 6 MHz at GI 1/128, an offset below the window
    cfo = -12.3
    st, regs, chain = auto_case({"cfo": cfo}, "D" * 8 + "P" + "D" * 12, seed=45, bw6=True,
                                gi128=True)
    walk = [e["state"] for e in chain.events if e["event"] == "STATE"]
    found = [e.get("int_cfo") for e in chain.events if e["event"] == "INT_CFO"]
    word = chain.runs[-1].in_use[0]
    word = word - (1 << 24) if word >= 1 << 23 else word
    right = [sym["preamble"] == st["symbols"][j]["preamble"] and
             (sym["preamble"] or sym["desc"]["lidx"] % 4 == st["symbols"][j]["lmod"])
             for sym, j in ((sym, truth_offset(st, sym, 0.0, bw6=True)[0])
                            for sym in chain.judged)]
    check("bt_auto_6mhz_gi128", walk == list(bt_seq.STATES[1:]) and found == [12] and
          abs(word - cfo * 1536) <= 2 and all(right) and len(right) >= 10,
          "%s, integer offset %s, word %d for %.1f, %d judged" % (
              walk[-1], found, word, cfo * 1536, len(right)))

    # Two skipped input samples move the signal one sample early while locked. The jump
    # updates take it out with position steps, in two pairs because the Farrow filter
    # limits an early step, and slips keep woff as before.
    at = int(2 * (1234 + 16 * 4160 + 1000))
    st, regs, chain = auto_case({"cfo": -1.4, "slips": [[at, 1], [at + 1, 1]]}, "D" * 26,
                                seed=42)
    slips = {e["seq"]: (-1, 1)[e["late"]] for e in chain.events if e["event"] == "SLIP"}
    moved = [sym["seq"] for sym in chain.probed
             if (sym.get("loop") or {}).get("jump") or sym["seq"] in slips]
    ok = len(chain.runs) == 1 and bool(moved)
    woff = 0
    previous = None
    for sym in chain.probed:
        woff += slips.get(sym["seq"], 0)
        ok &= sym["woff"] == woff == sym["desc"]["woff"]
        if previous is not None and sym["seq"] == previous["seq"] + 1:
            ok &= sym["useful"] - previous["useful"] == 4160 + slips.get(sym["seq"], 0)
        previous = sym
    late = [truth_offset(st, sym, 0.0, skipped=[(at, 2)])[1] for sym in chain.released]
    after = [abs(x) for sym, x in zip(chain.released, late) if moved and
             sym["seq"] >= moved[0] + 4]
    check("bt_auto_slip", ok and len(after) > 4 and max(after) < 0.1,
          "jump updates or slips at %s, final woff %d, window within %.3f samples from"
          " four symbols after the first" % (moved, woff, max(after) if after else 9.0))

    # one skipped input sample while locked is a jump, taken out by a position step
    at = int(2 * (1234 + 16.4 * 4160))
    st, regs, chain = auto_case({"cfo": 2.2, "slips": [[at, 1]]}, "D" * 26, seed=44)
    jumps = [sym["seq"] for sym in chain.probed if (sym.get("loop") or {}).get("jump")]
    hit = next((sym["seq"] for sym in chain.probed if sym["input_start"] >= at), None)
    late = {sym["seq"]: truth_offset(st, sym, 0.0, skipped=[(at, 1)])[1]
            for sym in chain.released if hit is not None and sym["seq"] >= hit + 1}
    worst = max([abs(x) for seq, x in late.items() if seq >= hit + 2] + [0.0])
    lost = [e for e in chain.events if e["event"] in ("LOCK_LOST", "RESTART")]

    # a skip inside the window of t splits its slope change over t and t + 1, so the
    # part seen by t + 1 is still in the window of t + 2
    check("bt_auto_jump_step", bool(jumps) and jumps[0] in (hit - 1, hit) and not lost and
          len(late) > 6 and worst < 0.05,
          "jump updates %s for the skip in the window of symbol %s, window %+.3f samples at"
          " t + 2 and within %.3f samples after" % (
              jumps, hit and hit - 1, late.get(hit + 1, 9.0), worst))


def check_bt_walk():
    """-100 ppm walks the window about three samples late by the time the loops close."""
    ppm = -100.0
    st, regs, _ = auto_case({"cfo": -1.3, "ppm": ppm}, "D" * 24, seed=46)
    regs.update(timeout_pullin=0, timeout_fill=0)
    chain = bt_seq.Chain(st["i"], st["q"], regs).go()
    walk = []
    reference = None
    for sym in chain.probed:
        step = sym.get("loop") or {}
        if "walk" not in step and "reference" not in step:
            continue
        a, b = step["coarse"]
        position = truth_offset(st, sym, ppm)[1]
        if "reference" in step:
            reference = (sym["seq"], position, step["pending"], 4.0 * a / b)
            break
        walk.append((sym["seq"], position, step["slip"], 4.0 * a / b, step["pending"]))
    error = max([abs(w[3] - w[1]) for w in walk] + [0.0])
    print("FIGURE model_bt_coarse_timing_error_samples %.2f" % error)

    # the first walk update moves the window by its rounded position, the next one waits
    first = walk[0] if walk else None
    rounded = first is not None and first[2] == -int(round(first[3])) and abs(first[2]) >= 2
    waiting = all(w[2] == 0 and w[4] == first[2] for w in walk[1:])
    check("bt_auto_walk_to_signal", rounded and waiting and len(walk) <= 2 and
          reference is not None and abs(reference[1]) < 1.0 and abs(reference[3]) <= 1.0 and
          reference[0] - first[0] <= 3 and
          [w[0] for w in walk] == list(range(walk[0][0], walk[0][0] + len(walk))),
          "walk from %+.2f samples by %s in %d updates, reference at symbol %s with the window"
          " at %+.2f, coarse error up to %.2f samples" % (
              first[1] if first else 0.0, first and first[2], len(walk),
              reference and reference[0], reference[1] if reference else 0.0, error))


def check_bt_framing_start():
    """First boundary, rotated window and ratio point of automatic framing."""
    ok = True
    detail = []
    for gi128 in (False, True):
        st, regs, chain = auto_case({"cfo": 2.6}, "D" * 8, seed=48, gi128=gi128)
        run = chain.runs[0]
        ng = c2.guard_len(gi128)
        ns = c2.FFT_N + ng
        backoff = ng // 16
        guard = next(e for e in chain.events if e["event"] == "GUARD")
        earliest = guard["n"] + 1 + ng // 2
        first = run.placed[0]
        b0 = first["boundary"]
        ok &= (b0 % ns == (guard["timing"] - ng - backoff) % ns and
               earliest <= b0 < earliest + ns and first["useful"] == b0 + ng + backoff)

        # window x_s[j] from u_s on, the last B from the guard
        record = chain.judged[0]
        place = run.placed[record["seq"]]
        u = place["useful"]
        w_i, w_q = bt_ts.window(run.fe.o_i, run.fe.o_q, place)
        j = np.arange(c2.FFT_N)
        src = np.where(j < c2.FFT_N - backoff, u + j, u + j - c2.FFT_N)
        ok &= np.array_equal(w_i, run.fe.o_i[src]) and np.array_equal(w_q, run.fe.o_q[src])
        ok &= bt_ts.window_end(place) == run.placed[record["seq"] + 1]["boundary"]

        # timing detector ratio at the last useful sample, past the window
        ok &= record["ratio"] == bt_ts.ratio_at(run.fe.o_i, run.fe.o_q, ng, u + c2.FFT_N - 1)
        detail.append("Ng %d b_0 %d after window end %d" % (ng, b0, guard["n"]))
    check("bt_auto_framing_start", ok, ", ".join(detail))


def check_bt_boundary_sample():
    """A boundary is taken once its own sample is formed, not when the sample before it is."""
    st, regs, chain = auto_case({"cfo": 1.0}, "D" * 10, seed=49)
    run = chain.runs[0]
    seq = max(run.placed) - 2
    boundary = run.placed[seq]["boundary"]

    # output n needs input samples up to base(n) + 4
    formed = int(run.fe.pos[boundary] >> bt_fe.STEP_FRAC) + 5
    seen = []
    for count in (formed - 1, formed):
        cut = bt_seq.Chain(st["i"][:count], st["q"][:count], regs).go()
        first = cut.runs[0]
        seen.append((first.fe.produced, sorted(first.placed), [p["seq"] for p in cut.probed]))
    before = list(range(seq))
    check("bt_auto_boundary_sample", len(chain.runs) == 1 and
          seen[0] == (boundary, before, before) and
          seen[1][1] == before + [seq] and seen[1][2] == before,
          "boundary of symbol %d at %d, %s" % (seq, boundary, seen))


def check_bt_preamble_run():
    """A long preamble run after lock clears the frame detector and ends in LOCK_LOST."""
    st, regs, chain = auto_case({"cfo": 0.7}, "D" * 14 + "P" * 22, seed=47)
    events = [(e["event"], e["seq"]) for e in chain.events
              if e["event"] in ("LOCK", "LOCK_LOST", "TIMEOUT")]
    cleared = next((r for r in chain.judged if r["preamble"] and
                    not r["locks"]["frame"]), None)
    limit = bt_seq.PREAMBLE_RUN_LIMIT + bt_seq.DEFAULTS["loss_count"]
    check("bt_auto_preamble_run", len(events) == 2 and events[0][0] == "LOCK" and
          cleared is not None and cleared["preamble_run"] == limit and
          cleared["locks"]["timing"] and events[1] == ("LOCK_LOST", cleared["seq"] + 2),
          "%s, frame lock cleared by preamble %s of the run" % (
              events, cleared and cleared["preamble_run"]))


def check_receiver():
    ws = 5 * c2.KL1 + 211
    for gi128 in (False, True):
        cfg = {"bw6": False, "gi128": gi128, "window_start": ws, "kmin": ws,
               "kmax": ws + c2.KL1 - 1,
               "notches": [], "rc_enable": False, "qam": 4096, "man_lmod": 1}
        for wideband in (True, False):
            st = stimulus.make(cfg, "DPD", seed=9, wideband=wideband)
            if wideband and not gi128:
                path = os.path.join(os.environ.get("TMPDIR", "/tmp"),
                                    "cpd_selftest_%d.hex" % os.getpid())
                stimulus.write_hex(path, st["i"], st["q"])
                back_i, back_q = stimulus.read_hex(path)
                os.remove(path)
                check("stimulus_hex_round_trip", np.array_equal(back_i, st["i"]) and
                      np.array_equal(back_q, st["q"]) and st["clipped"] == 0,
                      "%d samples, RMS %.1f LSB" % (len(back_i), np.sqrt(np.mean(back_i ** 2.0))))
            backoff = 8
            rx = rx_float.receive(st["i"], st["q"], cfg, st["lead_in"] + st["ng"] - backoff, 3,
                                  backoff=backoff)
            mer = rx_float.mer_db(rx, st["symbols"])
            tag = "gi%s_%s" % ("128" if gi128 else "64", "wideband" if wideband else "window")
            print("FIGURE model_float_clean_mer_%s_db %.2f" % (tag, mer))
            check("float_clean_mer_" + tag, mer > MER_FLOOR_DB, "%.2f dB" % mer)
            found = [bool(s["preamble"]) for s in rx]
            check("preamble_detect_" + tag, found == [False, True, False])
            if wideband:
                rx = rx_float.receive_design(st["i"], st["q"], cfg,
                                             st["lead_in"] + st["ng"] - backoff, 3)
                mer = rx_float.mer_db(rx, st["symbols"])
                print("FIGURE model_float_design_clean_mer_%s_db %.2f" % (tag, mer))
                check("float_design_clean_mer_" + tag, mer > MER_FLOOR_DB, "%.2f dB" % mer)
    cfg = dict(cfg, bw6=True, gi128=False)
    st = stimulus.make(cfg, "DD", seed=10)
    step = int(round(tx.input_per_elementary(True) * (1 << 28)))
    rx = rx_float.receive(st["i"], st["q"], cfg, st["lead_in"] + st["ng"] - 8, 2, step=step,
                          backoff=8)
    mer = rx_float.mer_db(rx, st["symbols"])
    print("FIGURE model_float_clean_mer_6mhz_gi64_db %.2f" % mer)
    check("float_clean_mer_6mhz_gi64", mer > MER_FLOOR_DB, "%.2f dB" % mer)


def main():
    start = time.time()
    check_prbs()
    check_pilot_ref()
    check_classes()
    check_tuner_filter()
    check_bt_fft()
    check_bt_arith()
    check_bt_span_end_outlier()
    check_bt_noise_rules()
    check_bt_chain()
    check_bt_comb()
    check_bt_loop()
    check_bt_slope_turn()
    check_bt_frame()
    check_bt_drift_pairing()
    check_bt_ts()
    check_bt_guard_shadow()
    check_bt_dc_hold()
    check_bt_agc_gears()
    check_bt_dc_gears()
    check_bt_dc_zone()
    check_bt_dc_report()
    check_bt_stream()
    check_bt_framer()
    check_bt_int_search()
    check_bt_lock_detector()
    check_bt_auto()
    check_bt_walk()
    check_bt_framing_start()
    check_bt_boundary_sample()
    check_bt_preamble_run()
    check_receiver()
    print("selftest %.1f s" % (time.time() - start))

    # Checks listed as known issues are reported and do not fail the run
    listed = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "known_issues.list")
    with open(listed) as fh:
        known = {line.split()[0] for line in fh if line.strip() and not line.startswith("#")}
    for name in sorted(known & set(failures)):
        print("KNOWN %s" % name)
    unknown = [name for name in failures if name not in known]
    if unknown:
        print("FAIL %d checks: %s" % (len(unknown), ", ".join(unknown)))
        sys.exit(1)
    print("TEST PASS")


if __name__ == "__main__":
    main()
