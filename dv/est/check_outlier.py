#!/usr/bin/env python3
# =============================================================================
# check_outlier.py : estimator outputs against the bit-true model, tone cases
# =============================================================================
"""Compares every output word of an estimator dump with dv/model/bt_est.

Used by the outlier tests, whose tone on a grid pilot must be replaced. The
test fails unless the model replaces at least the given number of pilots. With
--tone-at and --group-gap the reported variance of the tone's group is also held
to the disturbance of that group's data cells, from the third data symbol on.
With --held the testbench holds that carrier, and every DC report of the dump
(DCREPORT lines) must be the model's, in order. With --corrected the held data
cells erased in the dump must be those of the model, and the model must correct
at least that many held data cells, each leaving as the model gives it. The
model also runs the dump with the tone taken out (TWIN lines) for two checks.
With --tone-change-db the mean disturbance of the window's data cells outside
the tone's group may exceed, in every data symbol, that of the run without the
tone by no more than that margin. With --report-tone-db the part of each DC
report sent that the tone adds, against the same report without the tone, may
lie no more than that margin above the noise of a pilot. Symbols estimated in two
dimensions take the pilot values of the dump. Each symbol takes its hold terms (held
carrier, distance and zone half-width) from the TERMS lines of the dump, and with
--zone-erased the model must erase at least that many data cells in zones near 0 Hz.
"""
import argparse
import math
import os
import sys

import numpy as np

ROOT = os.environ.get("CPD_ROOT", os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.join(ROOT, "dv", "est"))

import est_model          # noqa: E402
from model import bt_est  # noqa: E402

FIELDS = ("i", "q", "h_i", "h_q", "nvar", "nvar_exp", "cls")
GROUP_CELLS = 48
FIRST_CHECKED = 2


def group_gaps(symbols, outputs, tone_span, tone_db):
    """Reported variance against the mean disturbance of the tone group's data
    cells, in dB for each data symbol. The tone is counted on its own data cell
    at its level against the channel, which holds for the flat channel only."""
    group = tone_span // GROUP_CELLS
    gaps = []
    position = 0
    for sym in symbols:
        rows = outputs[position:position + len(sym["cells"])]
        position += len(sym["cells"])
        reported = None
        disturbance = []
        for row in rows:
            span = row[0]
            if span // GROUP_CELLS != group or row[7] != est_model.CLS_DATA:
                continue
            error = abs(complex(row[3], row[4]) - sym["true"][span]) ** 2
            if span == tone_span:
                error += abs(sym["true"][span]) ** 2 * 10.0 ** (tone_db / 10.0)
            disturbance.append(error + sym["noise"][span])
            reported = row[5] * 2.0 ** row[6]
        if not disturbance or not reported:
            gaps.append(None)
            continue
        gaps.append(10 * math.log10(reported / (sum(disturbance) / len(disturbance))))
    return gaps


def pilot_grid(sym, config):
    """Pilot values of a symbol estimated on the Dx grid, as the core takes them."""
    if not sym["two_d"]:
        return None
    dx = 24 if sym["desc"]["gi128"] else 12
    k0 = config.window_start - est_model.MARGIN
    at = np.array([p is not None for p in sym["pilots"]])
    l_i = np.array([0 if p is None else p[0] for p in sym["pilots"]], dtype=np.int64)
    l_q = np.array([0 if p is None else p[1] for p in sym["pilots"]], dtype=np.int64)
    return {"period": dx, "g0": k0 % dx, "g0_own": (k0 - dx * (sym["desc"]["lidx"] % 4)) % (4 * dx),
            "at": at, "l_i": l_i, "l_q": l_q}


def hold_terms(path):
    """Hold terms of each symbol by sequence number: (held, carrier, distance, zone)."""
    found = {}
    for line in open(path):
        if line.startswith("TERMS"):
            v = [int(w) for w in line.split()[1:]]
            found[v[0]] = tuple(v[1:5])
    return found


def symbol_terms(terms, sym, config, opts):
    """Keyword arguments of the model's symbol() for the hold terms of one symbol."""
    k0 = config.window_start - est_model.MARGIN
    found = terms.get(sym["desc"]["seq"])
    if found is None:
        held = None
        if opts.held is not None and 0 <= opts.held - k0 < est_model.SPAN:
            held = opts.held - k0
        return {"held": held, "held_distance": opts.held_distance, "held_turn": opts.held_turn,
                "zone": None}
    given, carrier, distance, zone = found
    held = carrier - k0 if given and 0 <= carrier - k0 < est_model.SPAN else None
    return {"held": held, "held_distance": distance, "held_turn": opts.held_turn,
            "zone": (zone, carrier, distance) if zone else None}


def twins(path):
    """Tone cell of each data symbol without the tone: (span, cell, pilot value)."""
    found = []
    for line in open(path):
        if line.startswith("TWIN"):
            v = [int(w) for w in line.split()[1:]]
            found.append((v[0], (v[1], v[2]), (v[3], v[4])))
    return found


def disturbance(rows, sym, tone_group):
    """Mean estimate error plus noise over the window's data cells outside the group."""
    total = 0.0
    count = 0
    for row in rows:
        span = row[0]
        if (row[7] != est_model.CLS_DATA or span // GROUP_CELLS == tone_group
                or not est_model.MARGIN <= span < est_model.MARGIN + est_model.KL1):
            continue
        total += abs(complex(row[3], row[4]) - sym["true"][span]) ** 2 + sym["noise"][span]
        count += 1
    return total / count if count else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump")
    parser.add_argument("--replaced", type=int, default=1,
                        help="fewest pilots the model must replace")
    parser.add_argument("--tone-at", type=int, help="window carrier of the tone")
    parser.add_argument("--tone-db", type=float, default=10.0,
                        help="tone level against a data cell, dB")
    parser.add_argument("--group-gap", type=float,
                        help="largest gap in dB between the tone group's variance and "
                             "its cell disturbance")
    parser.add_argument("--held", type=int, help="held carrier (dc.held set)")
    parser.add_argument("--held-distance", type=int, default=0,
                        help="dc.held_distance, carriers * 2^11")
    parser.add_argument("--held-turn", type=int, default=0,
                        help="dc.held_turn_64 and dc.held_turn_32")
    parser.add_argument("--erased", type=int, default=0,
                        help="fewest cells the model must erase")
    parser.add_argument("--corrected", type=int,
                        help="fewest held data cells the model must correct")
    parser.add_argument("--zone-erased", type=int,
                        help="fewest data cells the model must erase in zones near 0 Hz")
    parser.add_argument("--report-tone-db", type=float,
                        help="largest power that the tone adds to a DC report, dB against "
                             "the noise of a pilot")
    parser.add_argument("--tone-change-db", type=float,
                        help="largest rise in dB of the data cells' disturbance outside the "
                             "tone's group against the run without the tone")
    opts = parser.parse_args()
    config, segments, _, _ = est_model.parse(opts.dump)
    if config is None or len(segments) != 1 or not segments[0][0]:
        print("FAIL check_outlier: the dump must hold one run without a reset")
        return 1
    cfg = {"window_start": config.window_start, "kmin": config.kmin, "kmax": config.kmax,
           "notches": config.notches, "fclass_force": config.fclass_force,
           "man_fclass": config.man_fclass, "manual": 1, "est_2d": config.est_2d}

    # Count the replacements the model makes
    replaced = []
    replace = bt_est.replace_outliers

    def counted(seq_i, seq_q, pilots, fclass, forced=(), levels=None, tested=None):
        before = (list(seq_i), list(seq_q))
        result = replace(seq_i, seq_q, pilots, fclass, forced, levels, tested)
        replaced.extend(j for j in range(len(seq_i))
                        if (seq_i[j], seq_q[j]) != (before[0][j], before[1][j]))
        return result

    bt_est.replace_outliers = counted

    symbols, outputs, _ = segments[0]
    terms = hold_terms(opts.dump)
    model = bt_est.Estimator(cfg)
    held = None
    if opts.held is not None:
        held = opts.held - (config.window_start - est_model.MARGIN)
        held = held if 0 <= held < est_model.SPAN else None
    expected = []
    zone_erased = 0
    reports = []
    report_noise = []
    erased = 0
    erased_held = []
    corrected = []
    position = 0
    for sym in symbols:
        if sym["desc"]["preamble"]:
            print("FAIL check_outlier: preamble symbols are not handled")
            return 1
        cells = np.array(sym["cells"])
        given = symbol_terms(terms, sym, config, opts)
        fields = model.symbol(sym["desc"], cells[:, 0], cells[:, 1], np.array(sym["cls"]),
                              np.array(sym["sign"]), pilot_grid=pilot_grid(sym, config),
                              **given)
        expected += [[s] + [int(fields[name][s]) for name in FIELDS]
                     for s in range(len(sym["cells"]))]
        erased += len(fields["erased"])
        if given["zone"] is not None:
            zone_erased += len(fields["erased"])
        if held is not None and held in fields["erased"]:
            erased_held.append(position + held)
        if fields["corrected"] is not None:
            corrected.append(position + given["held"])
        position += len(sym["cells"])
        if fields["dc_report"] is not None:
            continual = int(fields["cls"][given["held"]]) in (est_model.CLS_CP,
                                                              est_model.CLS_EDGE)
            reports.append([sym["desc"]["seq"]] + list(fields["dc_report"]) +
                           [int(continual), given["held_distance"], opts.held_turn])
            # noise of a pilot's least-squares value, 3/7 of its cell
            report_noise.append((9.0 / 49.0) * sum(sym["noise"]) / len(sym["noise"]))

    errors = 0
    if len(outputs) != len(expected):
        print("FAIL check_outlier: %d cells received, %d expected" % (len(outputs), len(expected)))
        errors += 1
    for got, want in zip(outputs, expected):
        if got != want:
            errors += 1
            if errors <= 10:
                print("FAIL check_outlier: got %s, model %s" % (got, want))
    if opts.held is not None:
        seen = [[int(w) for w in line.split()[1:]] for line in open(opts.dump)
                if line.startswith("DCREPORT")]
        for index, want in enumerate(reports):
            got = seen[index] if index < len(seen) else None
            print("DC report %d: %s, model %s" % (index, got, want))
            if got != want:
                errors += 1
        if len(seen) > len(reports):
            print("FAIL check_outlier: %d DC reports, the model sends %d" % (
                len(seen), len(reports)))
            errors += 1
        print("FIGURE est_held_reports %d" % len(reports))
        print("FIGURE est_held_erased_cells %d" % erased)
        if erased < opts.erased:
            print("FAIL check_outlier: %d cells erased, at least %d expected" % (
                erased, opts.erased))
            errors += 1
    if opts.held is not None and opts.corrected is not None:
        # held data cells by their row: erased in the dump as in the model, corrected as
        # the model corrects them
        seen_erased = [n for n, row in enumerate(outputs)
                       if row[0] == held and row[7] == est_model.CLS_DATA and row[5] == 0]
        matched = [n for n in corrected if n < len(outputs) and outputs[n] == expected[n]]
        print("FIGURE est_held_erased_held_cells %d" % len(seen_erased))
        print("FIGURE est_held_corrected_cells %d" % len(matched))
        if seen_erased != erased_held:
            print("FAIL check_outlier: held data cells erased at rows %s, the model erases %s" % (
                seen_erased, erased_held))
            errors += 1
        if len(corrected) < opts.corrected or len(matched) != len(corrected):
            print("FAIL check_outlier: %d held data cells corrected as the model, %d by the "
                  "model, at least %d expected" % (len(matched), len(corrected),
                                                   opts.corrected))
            errors += 1
    if opts.zone_erased is not None:
        print("FIGURE est_zone_erased_cells %d" % zone_erased)
        if zone_erased < opts.zone_erased:
            print("FAIL check_outlier: %d data cells erased in zones near 0 Hz, at least %d "
                  "expected" % (zone_erased, opts.zone_erased))
            errors += 1
    print("FIGURE est_outlier_replaced %d" % len(replaced))
    print("FIGURE est_outlier_mismatches %d" % errors)
    if opts.tone_change_db is not None or opts.report_tone_db is not None:
        quiet, quiet_reports = without_tone(opts, config, cfg, symbols, terms)
        if quiet is None:
            errors += 1
        else:
            if opts.tone_change_db is not None:
                errors += tone_change(opts, symbols, outputs, quiet)
            if opts.report_tone_db is not None:
                errors += report_tone(opts, reports, report_noise, quiet_reports)
    if len(replaced) < opts.replaced:
        print("FAIL check_outlier: %d pilots replaced, at least %d expected" % (
            len(replaced), opts.replaced))
        errors += 1
    if opts.group_gap is not None:
        tone_span = opts.tone_at + est_model.MARGIN
        group = tone_span // GROUP_CELLS
        gaps = group_gaps(symbols, outputs, tone_span, opts.tone_db)
        worst = None
        for index, gap in enumerate(gaps):
            if gap is None:
                print("symbol %d: group %d has no measured data cell" % (index, group))
                continue
            print("symbol %d: group %d variance %+.2f dB against its cell disturbance" % (
                index, group, gap))
            if index >= FIRST_CHECKED and (worst is None or abs(gap) > abs(worst)):
                worst = gap
        if worst is None:
            print("FAIL check_outlier: no data symbol to check the tone's group on")
            errors += 1
        else:
            print("FIGURE est_outlier_group_gap_db %.2f" % worst)
            if abs(worst) > opts.group_gap:
                print("FAIL check_outlier: tone group variance off its cell disturbance by "
                      "%.2f dB" % worst)
                errors += 1
    return 1 if errors else 0


def without_tone(opts, config, cfg, symbols, terms):
    """Model outputs of every data symbol and its DC reports with the tone taken out."""
    found = twins(opts.dump)
    data = [sym for sym in symbols if not sym["desc"]["preamble"]]
    if not found or len(found) != len(data):
        print("FAIL check_outlier: %d TWIN lines for %d data symbols" % (len(found), len(data)))
        return None, None
    model = bt_est.Estimator(cfg)
    outputs = []
    reports = {}
    for sym, (span, cell, pilot) in zip(data, found):
        cells = np.array(sym["cells"])
        cells[span] = cell
        twin = dict(sym)
        twin["pilots"] = list(sym["pilots"])
        if twin["pilots"][span] is not None:
            twin["pilots"][span] = pilot
        fields = model.symbol(sym["desc"], cells[:, 0], cells[:, 1], np.array(sym["cls"]),
                              np.array(sym["sign"]), pilot_grid=pilot_grid(twin, config),
                              **symbol_terms(terms, sym, config, opts))
        outputs.append(([[s] + [int(fields[name][s]) for name in FIELDS]
                         for s in range(len(cells))], span))
        if fields["dc_report"] is not None:
            reports[sym["desc"]["seq"]] = list(fields["dc_report"])
    return outputs, reports


def tone_change(opts, symbols, outputs, quiet):
    """Disturbance outside the tone's group against the run without the tone."""
    data = [sym for sym in symbols if not sym["desc"]["preamble"]]
    worst = None
    position = 0
    for sym, (rows, span) in zip(data, quiet):
        loud = outputs[position:position + len(rows)]
        position += len(rows)
        group = span // GROUP_CELLS
        with_tone = disturbance(loud, sym, group)
        without = disturbance(rows, sym, group)
        if not with_tone or not without:
            print("FAIL check_outlier: symbol %d has no data cell outside the tone's group" %
                  sym["desc"]["seq"])
            return 1
        change = 10 * math.log10(with_tone / without)
        print("symbol %d: data cells outside group %d at %+.2f dB against the run without "
              "the tone" % (sym["desc"]["seq"], group, change))
        worst = change if worst is None else max(worst, change)
    print("FIGURE est_tone_change_db %.2f" % worst)
    if worst > opts.tone_change_db:
        print("FAIL check_outlier: the tone moves the data cells outside its group by %.2f dB" %
              worst)
        return 1
    return 0


def report_tone(opts, reports, noise, quiet):
    """The tone's part of each DC report (T - V) sent, against the noise of a pilot."""
    sent = {report[0]: (report, level) for report, level in zip(reports, noise)}
    if not sent and not quiet:
        print("FAIL check_outlier: no DC report with or without the tone")
        return 1
    held_back = [seq for seq in quiet if seq not in sent]
    print("FIGURE est_held_reports_held_back %d" % len(held_back))
    worst = None
    for seq, (report, level) in sorted(sent.items()):
        twin = quiet.get(seq)
        if twin is None:
            print("FAIL check_outlier: the report of symbol %d is not sent without the tone" % seq)
            return 1
        part_i = (report[1] - report[3]) - (twin[0] - twin[2])
        part_q = (report[2] - report[4]) - (twin[1] - twin[3])
        excess = 10 * math.log10(max(part_i * part_i + part_q * part_q, 1) / level)
        print("DC report of symbol %d: the tone adds %+.2f dB against the noise of a pilot" % (
            seq, excess))
        worst = excess if worst is None else max(worst, excess)
    if worst is not None:
        print("FIGURE est_held_report_tone_db %.2f" % worst)
        if worst > opts.report_tone_db:
            print("FAIL check_outlier: the tone adds %.2f dB above the noise of a pilot to a DC "
                  "report" % worst)
            return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
