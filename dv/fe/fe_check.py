#!/usr/bin/env python3
# =============================================================================
# fe_check.py : front-end test post-checks against the model
# =============================================================================
"""Reads stim.txt, out.txt and log.txt written by tb_cpd_fe in the current
directory, runs the bit-true model on the same strobes and compares every
output sample and the final status. Each mode then measures its own figure.

Usage: fe_check.py MODE, MODE one of bitexact, farrow, slip, spur, boundary,
dciq, agc, gear, clip."""
import copy
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fe_model  # noqa: E402

FAILS = []


def fail(text):
    print("FAIL " + text)
    FAILS.append(text)


def figure(name, value):
    print("FIGURE %s %s" % (name, value))


def read_log():
    cfg, status, counts, boundaries, tones, truth = {}, {}, {}, [], [], {}
    for line in open("log.txt"):
        words = line.split()
        if not words:
            continue
        if words[0] == "cfg":
            cfg[words[1]] = int(words[2])
        elif words[0] == "status":
            status[words[1]] = int(words[2])
        elif words[0] == "count":
            counts[words[1]] = int(words[2])
        elif words[0] == "boundary":
            boundaries.append([int(w) for w in words[1:]])
        elif words[0] == "tone":
            tones.append((float(words[1]), float(words[2])))
        elif words[0] == "truth":
            truth[words[1]] = float(words[2])
    return cfg, status, counts, boundaries, tones, truth


def compare_terms(expected):
    """Hold terms (seq, held, zone) logged by the testbench against those of the model."""
    got = [tuple(int(w) for w in line.split()[2:]) for line in open("log.txt")
           if line.startswith("term ")]
    figure("fe_terms", len(got))
    figure("fe_term_zones", " ".join(str(term[2]) for term in got))
    if len(got) != len(expected):
        fail("%d term pulses, model %d" % (len(got), len(expected)))
    for number, (term, want) in enumerate(zip(got, expected)):
        if term != want:
            fail("term %d: seq, held, zone %s, model %s" % (number, term, want))
            break


def read_rows(path):
    rows = [tuple(int(w) for w in line.split()) for line in open(path) if line.strip()]
    return rows


def compare(model, drops, status, counts, rtl):
    expected = model.outputs
    figure("fe_outputs", len(rtl))
    if len(rtl) != len(expected):
        fail("output count %d, model %d" % (len(rtl), len(expected)))
    mismatches = sum(1 for got, want in zip(rtl, expected) if tuple(got) != tuple(want))
    if mismatches:
        first = next(n for n, (got, want) in enumerate(zip(rtl, expected))
                     if tuple(got) != tuple(want))
        fail("%d output mismatches, first at %d: %s, model %s" % (
            mismatches, first, rtl[first], expected[first]))
    figure("fe_bitexact_mismatches", mismatches)
    for key, value in model.status().items():
        if status.get(key) != value:
            fail("status %s %s, model %s" % (key, status.get(key), value))
    if counts.get("clip_events") != model.clips:
        fail("clip events %s, model %d" % (counts.get("clip_events"), model.clips))
    if counts.get("rate_events") != drops:
        fail("rate events %s, model %d" % (counts.get("rate_events"), drops))


def window(length):
    n = np.arange(length)
    a = (0.35875, 0.48829, 0.14128, 0.01168)
    return (a[0] - a[1] * np.cos(2 * np.pi * n / length) + a[2] * np.cos(4 * np.pi * n / length)
            - a[3] * np.cos(6 * np.pi * n / length))


def float_farrow(samples, positions, taps):
    """Interpolation with the ROM taps in floating point, from the impulse
    response definition rather than the branch structure."""
    coef = np.array(taps, dtype=float) / 65536.0
    padded = np.concatenate([np.zeros(8, dtype=complex), samples, np.zeros(8, dtype=complex)])
    result = np.zeros(len(positions), dtype=complex)
    for n, position in enumerate(positions):
        base = int(math.floor(position))
        mu = position - base - 0.5
        for k in range(1, 5):
            near = sum(coef[m][k - 1] * mu ** m for m in range(4))
            far = sum(coef[m][k - 1] * (-mu) ** m for m in range(4))
            result[n] += near * padded[8 + base + k] + far * padded[8 + base + 1 - k]
    return result


def check_dciq(status, truth):
    """Loop estimates, averaged over the tracking phase, against the values
    that the stimulus imbalance calls for."""
    track = np.array([[int(w) for w in line.split()[1:]] for line in open("log.txt")
                      if line.startswith("track")], dtype=float)
    if len(track) == 0:
        fail("no tracking samples")
        return 1
    mean = track.mean(axis=0)
    gain, phase = truth["gain"], math.radians(truth["phase_deg"])
    dc_error = max(abs(mean[0] - 8 * truth["dc_i"]), abs(mean[1] - 8 * truth["dc_q"])) / 8.0
    # Q is scaled by 1 + G and loses P times I: equal powers and no correlation
    gain_want = 1.0 / (gain * math.cos(phase)) - 1.0
    phase_want = -math.tan(phase)
    gain_error = mean[2] / 32768.0 - gain_want
    phase_error = mean[3] / 32768.0 - phase_want
    rejection = -10 * math.log10((gain_error ** 2 + phase_error ** 2) / 4.0)
    figure("fe_dc_residual_lsb", "%.2f" % dc_error)
    figure("fe_iq_gain_residual", "%.5f" % gain_error)
    figure("fe_iq_phase_residual", "%.5f" % phase_error)
    figure("fe_image_rejection_db", "%.1f" % rejection)
    if dc_error > 1.0:
        fail("DC residual above 1 input LSB")
    if abs(gain_error) > 0.002 or abs(phase_error) > 0.002:
        fail("IQ residual above 0.002")
    if FAILS:
        return 1
    print("CHECK PASS dciq")
    return 0


def design_figures(taps, six):
    """Error of the ROM taps over the span edge of the mode, evaluated
    densely in frequency and mu by the generator's own error function."""
    sys.path.insert(0, os.path.join(fe_model.ROOT, "scripts"))
    import gen_farrow  # noqa: E402
    edge = 1800.0 / 4096.0 * (3.0 / 8.0 if six else 0.5)
    coef = np.array(taps, dtype=float) / float(1 << gen_farrow.COEF_FRAC)
    return gen_farrow.error_figures(coef, edge)


def main():
    mode = sys.argv[1]
    cfg_fields, status, counts, boundaries, tones, truth = read_log()
    cfg = fe_model.Config(**cfg_fields)
    strobes = read_rows("stim.txt")
    rtl = [row[1:] for row in read_rows("out.txt")]
    schedule = []
    for clock, loops_open, man_nco, nco_word, man_step, step_corr in boundaries:
        seen = copy.copy(cfg)
        seen.loops_open, seen.man_nco, seen.nco_word = loops_open, man_nco, nco_word
        seen.man_step, seen.step_corr = man_step, step_corr
        schedule.append((clock, seen))
    if mode == "dciq":
        return check_dciq(status, truth)
    if mode == "auto":
        runs, posts, late = [], [], 0
        for line in open("log.txt"):
            words = line.split()
            if words and words[0] == "post":
                posts.append(tuple(int(w) for w in words[1:]))
                late += int(words[4])
            elif words and words[0] == "restart":
                runs.append((posts, int(words[1])))
                posts = []
        runs.append((posts, None))
        model, drops = fe_model.run_auto(cfg, strobes, runs)
        compare(model, drops, status, counts, rtl)
        figure("fe_auto_posts", sum(len(p) for p, _ in runs))
        figure("fe_auto_late_posts", late)
        figure("fe_auto_restarts", len(runs) - 1)
        if FAILS:
            return 1
        print("CHECK PASS auto")
        return 0
    dc_events = []
    for line in open("log.txt"):
        words = line.split()
        if words and words[0] == "dcboundary":
            guard = int(words[4]) if len(words) > 4 else None
            dc_events.append(("boundary", int(words[1]), int(words[2]), (int(words[3]), guard)))
        elif words and words[0] == "dcreport":
            dc_events.append(("report", int(words[1]), int(words[2]),
                              tuple(int(w) for w in words[3:10])))
    model, drops = fe_model.run(cfg, strobes, schedule, dc_events,
                                bool(cfg_fields.get("est_2d", 0)))
    compare(model, drops, status, counts, rtl)
    if model.dc_reports is not None:
        compare_terms(model.dc_reports.terms)
        figure("fe_dc_reports_applied", model.dc_reports.applied)
        figure("fe_dc_reports_stale", model.dc_reports.stale)
        figure("fe_dc_reports_dropped", model.dc_reports.dropped)
    out = np.array([complex(i, q) for i, q in rtl]) / 8.0
    positions = np.array(model.positions, dtype=float) / float(1 << fe_model.STEP_FRAC)

    if mode == "farrow":
        accepted, _ = fe_model.rate_check(strobes)
        given = np.array([complex(i, q) for _, i, q in accepted])
        n = np.arange(len(given))
        exact = sum(150.0 * np.exp(1j * (2 * np.pi * f * n + p)) for f, p in tones)
        ideal = sum(150.0 * np.exp(1j * (2 * np.pi * f * positions + p)) for f, p in tones)
        # The interpolator's response to the input rounding is part of the input
        rounding = float_farrow(given - exact, positions, model.taps)
        skip = 16
        error = out[skip:] - ideal[skip:] - rounding[skip:]
        ratio = np.mean(np.abs(error) ** 2) / np.mean(np.abs(ideal[skip:]) ** 2)
        figure("fe_farrow_error_db", "%.1f" % (10 * math.log10(ratio)))
        mean_db, worst_db, peak_db = design_figures(model.taps, cfg.bw6)
        figure("fe_farrow_design_mean_db", "%.1f" % mean_db)
        figure("fe_farrow_design_worst_freq_db", "%.1f" % worst_db)
        figure("fe_farrow_design_peak_db", "%.1f" % peak_db)
        if peak_db > -55.0:
            fail("designed interpolation error above -55 dB at some frequency and mu")
        if ratio > 10 ** (-55 / 10):
            fail("interpolation error above -55 dB")

    elif mode == "slip":
        step = cfg.step()
        inputs = len(fe_model.rate_check(strobes)[0])
        # Output n leaves once sample floor(n * step) + 4 has arrived
        expected = (((inputs - 4) << fe_model.STEP_FRAC) - 1) // step + 1
        figure("fe_slip_outputs", len(rtl))
        figure("fe_slip_expected", expected)
        if len(rtl) != expected:
            fail("slip output count %d, expected %d" % (len(rtl), expected))
        exact = np.arange(len(rtl)) * step / float(1 << fe_model.STEP_FRAC)
        ideal = 1500.0 * np.exp(2j * np.pi * 0.0123 * exact)
        error = np.abs(out[8:] - ideal[8:]) / 1500.0
        bases = np.floor(exact).astype(int)
        crossings = int(np.sum(np.diff(bases) != 2))
        figure("fe_slip_crossings", crossings)
        figure("fe_slip_max_error_db", "%.1f" % (20 * math.log10(error.max())))
        if crossings < 1:
            fail("no whole-sample crossing in the run")
        if error.max() > 10 ** (-50 / 20):
            fail("output off the ideal position, gap or repeat")

    elif mode == "spur":
        length = 32768
        if len(out) < 100 + length:
            fail("spur run too short")
            return 1
        block = out[100:100 + length]
        spectrum = np.abs(np.fft.fft(block * window(length))) ** 2
        peak = int(np.argmax(spectrum))
        mask = np.ones(length, dtype=bool)
        mask[(peak + np.arange(-16, 17)) % length] = False
        spur = 10 * math.log10(spectrum[mask].max() / spectrum[peak])
        figure("fe_nco_spur_dbc", "%.1f" % spur)
        expected = (-2.0 * cfg.word() / (1 << 24)) % 1.0
        if abs(peak / length - expected) > 2.0 / length:
            fail("tone at %.5f, expected %.5f" % (peak / length, expected))
        if spur > -80.0:
            fail("NCO spur above -80 dBc")

    elif mode == "boundary":
        steps = np.angle(out[9:] * np.conj(out[8:-1]))
        # Input samples per output follow the step, which the test draws at random
        words = [cfg.word()] + [seen.word() for _, seen in schedule]
        rates = [cfg.step() / (1 << 28)] + [seen.step() / (1 << 28) for _, seen in schedule]
        advance = [-r * 2 * np.pi * w / (1 << 24) for w in words for r in rates]
        low = min(advance)
        high = max(advance)
        worst = max(np.max(steps - high), np.max(low - steps), 0.0)
        figure("fe_nco_boundaries", len(schedule))
        figure("fe_nco_phase_excursion_rad", "%.2e" % worst)
        if worst > 0.01:
            fail("phase step outside the range of the words")

    elif mode == "agc":
        tail = out[len(out) // 2:] * 8.0
        rms = math.sqrt(np.mean(np.abs(tail) ** 2))
        error = 20 * math.log10(rms / cfg.agc_target)
        figure("fe_agc_rms_error_db", "%.2f" % error)
        if abs(error) > 0.5:
            fail("AGC output RMS off target by more than 0.5 dB")

    elif mode == "gear":
        # Settle rule of the AGC section, on the outputs themselves
        power = np.array([i * i + q * q for i, q in rtl], dtype=np.int64)
        square = cfg.agc_target * cfg.agc_target
        blocks = len(power) // 1024
        flags = []
        for block in range(blocks):
            mean = int(power[block * 1024:(block + 1) * 1024].sum()) >> 10
            flags.append(square - (square >> 2) <= mean <= square + (square >> 2))
        figure("fe_agc_gear_blocks", "".join("1" if flag else "0" for flag in flags))
        figure("fe_agc_gear_final_gain", "%.4f" % (model.agc_status() / 4096.0))
        if blocks < 4:
            fail("gear run too short")
        elif not all(flags[2:]):
            fail("AGC block not settled from output 2048 on")

    elif mode == "clip":
        figure("fe_clip_events", counts.get("clip_events"))
        if model.clips == 0:
            fail("no clipping in the clip test")

    if FAILS:
        return 1
    print("CHECK PASS %s" % mode)
    return 0


if __name__ == "__main__":
    sys.exit(main())
