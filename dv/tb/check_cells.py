#!/usr/bin/env python3
# =============================================================================
# check_cells.py : output cells against the model case
# =============================================================================
"""Checks out_cells.txt of a top-level test against its case folder.

out_cells.txt holds one beat per line (tdata hex, tuser hex, tlast) and a
line "R <kind> <beats>" at each reset. The run after the last reset must be a
complete replay of the case, every earlier run a prefix of one.
"""
import argparse
import json
import math
import os
import sys

KL1 = 3408
OUT_SCALE = 2048.0
WEIGHT_MAX_DB = 63.75
WEIGHT_TOL_DB = 10.0
SPAN_MARGIN = 96
GROUP_CELLS = 48

# With --valid-cells every MER and weight gap is taken over the cells of nonzero weight,
# while the bit-exact comparison still checks every erased cell against the model
VALID_CELLS = False


def judged(beats):
    """The beats that enter an MER: every beat, or those of nonzero weight."""
    return [beat for beat in beats if beat.weight or not VALID_CELLS]


class Beat:
    def __init__(self, line_number, tdata, tuser, tlast):
        self.line_number = line_number
        self.tdata = tdata
        self.tuser = tuser
        self.tlast = tlast
        self.i = self.signed16(tdata & 0xFFFF)
        self.q = self.signed16(tdata >> 16)
        self.weight = tuser & 0xFF
        self.k = (tuser >> 8) & 0xFFFFF
        self.seq = (tuser >> 28) & 0xFFFF
        self.preamble = (tuser >> 44) & 1
        self.spare = tuser >> 45

    @staticmethod
    def signed16(value):
        return value - 0x10000 if value & 0x8000 else value

    def text(self):
        return "%08x %012x %d" % (self.tdata, self.tuser, self.tlast)


def read_runs(path):
    runs = [[]]
    for number, line in enumerate(open(path), 1):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "R":
            runs.append([])
            continue
        runs[-1].append(Beat(number, int(fields[0], 16), int(fields[1], 16), int(fields[2])))
    return runs


def read_expected(path):
    beats = []
    for number, line in enumerate(open(path), 1):
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            beats.append(Beat(number, int(fields[0], 16), int(fields[1], 16), int(fields[2])))
    return beats


def read_tx(path):
    cells = {}
    for line in open(path):
        fields = line.split()
        if len(fields) == 4:
            cells[(int(fields[0]), int(fields[1]))] = complex(float(fields[2]), float(fields[3]))
    return cells


def split(run):
    """Beats of a run cut into symbols at TLAST; a cut symbol ends the list."""
    symbols = []
    current = []
    for beat in run:
        current.append(beat)
        if beat.tlast:
            symbols.append(current)
            current = []
    if current:
        symbols.append(current)
    return symbols


def by_symbol(run):
    symbols = {}
    for beat in run:
        if not beat.preamble:
            symbols.setdefault(beat.seq, []).append(beat)
    return symbols


# -----------------------------------------------------------------------------
# Automatic mode: sent symbol of each output symbol
# -----------------------------------------------------------------------------
def output_symbols(checker, run, name):
    """Output data symbols of a run as (label, beats, sent symbol from the model or None)."""
    if checker.release_seq is None:
        tx_of_seq = checker.meta.get("tx_of_seq", {})
        return [("%d" % seq, cells, tx_of_seq.get(str(seq)))
                for seq, cells in sorted(by_symbol(run).items())]
    out = []
    for cells, index in zip(split(run), checker.matches[name]):
        if cells[0].preamble:
            continue
        if index is None:
            out.append(("%d" % cells[0].seq, cells, None))
            continue
        label = "%d" % cells[0].seq
        if checker.release_run[index] > 0:
            label += " of run %d" % checker.release_run[index]
        out.append((label, cells, checker.release_tx[index]))
    return out


def match_sent(outputs, tx):
    """Sent symbol of every output data symbol.

    The model's framing gives it when the case has it. Otherwise the sent
    symbol with the same carriers and the smallest error is taken, which is
    unambiguous for random QAM (a wrong symbol lies near 0 dB).
    """
    sent_symbols = {}
    for (index, k), cell in tx.items():
        sent_symbols.setdefault(index, {})[k] = cell
    mapping = {}
    for seq, cells, hint in outputs:
        if hint is not None:
            mapping[seq] = hint
            continue
        carriers = {beat.k for beat in cells}
        best = None
        for index, sent in sent_symbols.items():
            if set(sent) != carriers:
                continue
            error = sum(abs(complex(beat.i, beat.q) / OUT_SCALE - sent[beat.k]) ** 2
                        for beat in cells)
            if best is None or error < best[0]:
                best = (error, index)
        mapping[seq] = None if best is None else best[1]
    return mapping


def symbol_mer(cells, sent):
    cells = judged(cells)
    signal = sum(abs(sent[beat.k]) ** 2 for beat in cells)
    error = sum(abs(complex(beat.i, beat.q) / OUT_SCALE - sent[beat.k]) ** 2 for beat in cells)
    return signal, error


def db(signal, error):
    if error == 0.0:
        return math.inf
    return 10.0 * math.log10(signal / error)


class Checker:
    def __init__(self, meta):
        self.meta = meta
        self.errors = 0
        self.window_start = meta["window_start"]
        self.counts = meta["cells_per_symbol"]
        self.kinds = meta.get("symbols", "")
        self.dropped = set()

        # Automatic cases list the model's symbols in release order, because a
        # restart starts the symbol count again
        self.release_seq = meta.get("release_seq")
        self.release_run = meta.get("release_run", [])
        self.release_cells = meta.get("release_cells", [])
        self.release_kinds = meta.get("release_kinds", "")
        self.release_tx = meta.get("release_tx", [])
        self.matches = {}
        self.two_d = bool(meta.get("registers", {}).get("est_2d", 0))

        # Every symbol of the model's probe passes, drained or dropped, in pass order
        self.has_probe = "probe_seq" in meta
        self.probe = list(zip(meta.get("probe_seq", []), meta.get("probe_run", []),
                              meta.get("probe_kinds", ""), meta.get("probe_outcome", []),
                              meta.get("probe_release", [])))

    def align(self, symbols):
        """Model release of every output symbol, in order of each kind; None where none matches.

        A match in a later run moves the other kind past the earlier runs too.
        """
        matches = []
        following = {False: 0, True: 0}
        for cells in symbols:
            seq = cells[0].seq
            kind = bool(cells[0].preamble)
            found = None
            for index in range(following[kind], len(self.release_seq)):
                if (self.release_seq[index] == seq and self.release_cells[index] > 0 and
                        (self.release_kinds[index] == "P") == kind):
                    found = index
                    break
            matches.append(found)
            if found is not None:
                following[kind] = found + 1
                other = following[not kind]
                while other < found and self.release_run[other] < self.release_run[found]:
                    other += 1
                following[not kind] = other
        return matches

    def fail(self, text):
        self.errors += 1
        if self.errors <= 40:
            print("FAIL " + text)

    # Splits a run at TLAST and checks every symbol's tags and count
    def symbols(self, run, complete, name):
        symbols = split(run)
        if symbols and not symbols[-1][-1].tlast and complete:
            self.fail("%s: %d beats after the last TLAST" % (name, len(symbols[-1])))

        # In two-dimensional estimation a preamble overtakes the held data
        # symbols, so the count rises within each kind and the merge follows
        # the model's order.
        two_d = self.meta.get("est2d_order") is not None
        released = self.release_seq is not None
        matches = self.align(symbols) if released else [None] * len(symbols)
        self.matches[name] = matches
        # In two-dimensional estimation a preamble may leave ahead of held data
        # symbols, so the symbol count rises within each kind only
        previous = {}
        for index, cells in enumerate(symbols):
            head = cells[0]
            cut = not cells[-1].tlast
            where = "%s symbol %d (line %d)" % (name, head.seq, head.line_number)
            match = matches[index]
            kind = bool(head.preamble) if self.two_d else None
            last = previous.get(kind)
            restart = (released and last is not None and match is not None and
                       last[1] is not None and
                       self.release_run[match] != self.release_run[last[1]])
            if released and match is None:
                self.fail("%s: matches no model symbol in release order" % where)
            if last is not None and not restart:
                if (head.seq - last[0]) % 65536 >= 32768:
                    self.fail("%s: symbol count %d after %d" % (where, head.seq, last[0]))
                if head.seq == last[0]:
                    self.fail("%s: symbol count repeated" % where)
            previous[kind] = (head.seq, match)
            last_k = -1
            for beat in cells:
                if beat.seq != head.seq or beat.preamble != head.preamble:
                    self.fail("%s: line %d changes symbol without TLAST" % (where, beat.line_number))
                    break
                if beat.spare:
                    self.fail("%s: line %d TUSER[47:45] set" % (where, beat.line_number))
                if not self.window_start <= beat.k < self.window_start + KL1:
                    self.fail("%s: carrier %d outside the window" % (where, beat.k))
                if beat.k <= last_k:
                    self.fail("%s: carrier %d after %d" % (where, beat.k, last_k))
                last_k = beat.k
            if cut:
                continue
            if released:
                if match is None:
                    continue
                if (self.release_kinds[match] == "P") != bool(head.preamble):
                    self.fail("%s: preamble flag %d, model kind %s" % (
                        where, head.preamble, self.release_kinds[match]))
                if len(cells) != self.release_cells[match]:
                    self.fail("%s: %d cells, model %d" % (where, len(cells),
                                                          self.release_cells[match]))
                continue
            if not self.counts:
                continue
            if head.seq >= len(self.counts):
                self.fail("%s: beyond the model's %d symbols" % (where, len(self.counts)))
                continue
            if self.kinds and (self.kinds[head.seq] == "P") != bool(head.preamble):
                self.fail("%s: preamble flag %d, model kind %s" % (
                    where, head.preamble, self.kinds[head.seq]))
            if len(cells) != self.counts[head.seq]:
                self.fail("%s: %d cells, model %d" % (where, len(cells), self.counts[head.seq]))
        if two_d:
            self.order_2d(symbols, complete, name)
        return symbols

    # Output symbols of each kind must be the model's drained symbols of that kind in
    # pass order. An output symbol that is not the next of them but equals a symbol the
    # model dropped on the way is a dropped symbol that reached the output.
    def no_dropped(self, symbols, name):
        if not self.has_probe:
            if self.release_seq is not None:
                self.fail("%s: case has no probe list, so dropped symbols cannot be checked" %
                          name)
            return 0
        cursor = {False: 0, True: 0}
        found = 0
        for cells in symbols:
            seq = cells[0].seq
            kind = bool(cells[0].preamble)
            letter = "P" if kind else "D"
            position = cursor[kind]
            wanted = None
            while position < len(self.probe):
                p_seq, _, p_kind, outcome, release = self.probe[position]
                if (p_kind == letter and outcome == "drained" and
                        self.release_cells[release] > 0 and release not in self.dropped):
                    wanted = position
                    break
                position += 1
            if wanted is not None and self.probe[wanted][0] == seq:
                cursor[kind] = wanted + 1
                continue
            stop = len(self.probe) if wanted is None else wanted
            for position in range(cursor[kind], stop):
                p_seq, p_run, p_kind, outcome, _ = self.probe[position]
                if p_kind in (letter, "-") and p_seq == seq and outcome != "drained":
                    self.fail("%s symbol %d (line %d): symbol %d of model run %d reached the "
                              "output, the model drops it (%s)" % (
                                  name, seq, cells[0].line_number, p_seq, p_run, outcome))
                    found += 1
                    cursor[kind] = position + 1
                    break
        return found

    def order_2d(self, symbols, complete, name):
        seen = [[cells[0].seq, cells[0].preamble] for cells in symbols]
        order = [list(entry) for entry in self.meta["est2d_order"]]
        dropped = self.dropped
        if self.release_seq is not None:
            dropped = {self.release_seq[index] for index in self.dropped}
        order = [entry for entry in order if entry[0] not in dropped]
        held = self.meta.get("est2d_held", [])
        print("%s: two-dimensional order, %d symbols left, model %d, %d held at the end" % (
            name, len(seen), len(order), len(held)))
        wanted = order if complete else order[:len(seen)]
        if seen != wanted:
            for position, (got, want) in enumerate(zip(seen + [None] * len(wanted),
                                                       wanted + [None] * len(seen))):
                if got != want:
                    self.fail("%s: output symbol %d is %s, model order has %s" % (
                        name, position, got, want))
                    break
        for seq, preamble in seen:
            if not preamble and seq in held:
                self.fail("%s: symbol %d left, the model holds it to the end" % (name, seq))

    def complete_set(self, symbols, name):
        if self.release_seq is not None:
            seen = {index for index in self.matches[name] if index is not None}
            wanted = {index for index, count in enumerate(self.release_cells) if count > 0}
            for index in sorted(wanted - self.dropped - seen):
                self.fail("%s: symbol %d of model run %d never left" % (
                    name, self.release_seq[index], self.release_run[index]))
            return
        seen = {cells[0].seq for cells in symbols}
        wanted = {seq for seq, count in enumerate(self.counts) if count > 0}
        wanted -= self.dropped
        for seq in sorted(wanted - seen):
            self.fail("%s: symbol %d of the model never left" % (name, seq))

    def bit_exact(self, run, expected, complete, name):
        if complete and len(run) != len(expected):
            self.fail("%s: %d beats, expected.txt has %d" % (name, len(run), len(expected)))
        if not complete and len(run) > len(expected):
            self.fail("%s: %d beats before the reset, expected.txt has %d" % (
                name, len(run), len(expected)))
        mismatches = 0
        for beat, want in zip(run, expected):
            if (beat.tdata, beat.tuser, beat.tlast) != (want.tdata, want.tuser, want.tlast):
                mismatches += 1
                if mismatches <= 10:
                    self.fail("%s: line %d is %s, expected.txt line %d is %s" % (
                        name, beat.line_number, beat.text(), want.line_number, want.text()))
        if mismatches:
            self.fail("%s: %d beats differ from expected.txt" % (name, mismatches))
        return mismatches

    def mer(self, run, tx, name):
        signal = 0.0
        error = 0.0
        used = 0
        left = 0
        for beat in run:
            if beat.preamble:
                continue
            sent = tx.get((beat.seq, beat.k))
            if sent is None:
                self.fail("%s: data cell symbol %d carrier %d is not sent by the model" % (
                    name, beat.seq, beat.k))
                continue
            left += 1
            if not judged([beat]):
                continue
            received = complex(beat.i, beat.q) / OUT_SCALE
            signal += abs(sent) ** 2
            error += abs(received - sent) ** 2
            used += 1
        missing = len(tx) - left
        if missing > 0:
            self.fail("%s: %d model data cells never left" % (name, missing))
        if left > used:
            print("%s: %d erased data cells left out of the MER" % (name, left - used))
        if used == 0 or signal == 0.0:
            return None, used
        if error == 0.0:
            return math.inf, used
        return 10.0 * math.log10(signal / error), used

    # The weight is the cell's post-equalization SNR in quarter-dB steps, so on
    # a flat channel each symbol's median weight must track its measured MER.
    def weights(self, run, tx, tolerance, skip, name):
        by_symbol = {}
        for beat in run:
            sent = tx.get((beat.seq, beat.k))
            if beat.preamble or sent is None:
                continue
            by_symbol.setdefault(beat.seq, []).append((beat, sent))
        worst = None
        for index, (seq, cells) in enumerate(sorted(by_symbol.items())):
            if index < skip:
                continue
            gap = self.weight_gap(cells, tolerance, "%s symbol %d" % (name, seq))
            worst = gap if worst is None else max(worst, gap)
        return worst

    # Each weight divides by the noise variance of its own group of 48 span carriers, so
    # a group's median weight must track the MER of that group's cells. The median of
    # these gaps over a symbol's groups is checked, so that a few groups at a segment
    # border, whose estimate the virtual points spoil, do not decide it.
    def group_weights(self, run, tx, tolerance, skip, name):
        span_start = self.meta["window_start"] - SPAN_MARGIN
        by_symbol = {}
        for beat in run:
            sent = tx.get((beat.seq, beat.k))
            if beat.preamble or sent is None:
                continue
            group = (beat.k - span_start) // GROUP_CELLS
            if judged([beat]):
                by_symbol.setdefault(beat.seq, {}).setdefault(group, []).append((beat, sent))
        worst = None
        for index, (seq, groups) in enumerate(sorted(by_symbol.items())):
            if index < skip:
                continue
            gaps = []
            for cells in groups.values():
                signal = sum(abs(sent) ** 2 for _, sent in cells)
                error = sum(abs(complex(beat.i, beat.q) / OUT_SCALE - sent) ** 2
                            for beat, sent in cells)
                mer = 10.0 * math.log10(signal / error) if error > 0 else math.inf
                weights = sorted(beat.weight for beat, _ in cells)
                gaps.append(weights[len(weights) // 2] / 4.0 - min(mer, WEIGHT_MAX_DB))
            gaps.sort()
            gap = gaps[len(gaps) // 2]
            print("%s symbol %d: median group gap %+.2f dB over %d groups" % (
                name, seq, gap, len(gaps)))
            if abs(gap) > tolerance:
                self.fail("%s symbol %d: median gap between group weight and group MER "
                          "%+.2f dB" % (name, seq, gap))
            worst = abs(gap) if worst is None else max(worst, abs(gap))
        return worst

    # A tone on a grid pilot spoils the estimate of its own group only, which the median
    # over groups hides, so the groups that hold a tone of the channel are checked alone.
    # With offsets (-1, 1) the groups on either side of each such group are checked.
    def tone_group_weights(self, run, tx, tolerance, skip, name, offsets=(0,)):
        span_start = self.meta["window_start"] - SPAN_MARGIN
        tones = [int(tone[0]) for tone in self.meta.get("channel", {}).get("tones", [])]
        owners = {(carrier - span_start) // GROUP_CELLS for carrier in tones}
        wanted = {g + offset for g in owners for offset in offsets}
        if 0 not in offsets:
            wanted -= owners
        by_symbol = {}
        for beat in run:
            sent = tx.get((beat.seq, beat.k))
            group = (beat.k - span_start) // GROUP_CELLS
            if beat.preamble or sent is None or group not in wanted:
                continue
            by_symbol.setdefault(beat.seq, {}).setdefault(group, []).append((beat, sent))
        worst = None
        for index, (seq, groups) in enumerate(sorted(by_symbol.items())):
            if index < skip:
                continue
            for group, cells in sorted(groups.items()):
                gap = self.weight_gap(cells, tolerance, "%s symbol %d group %d" % (
                    name, seq, group))
                worst = gap if worst is None else max(worst, gap)
        return worst

    def weight_gap(self, cells, tolerance, name):
        """Gap between the median weight of (beat, sent) pairs and their MER."""
        cells = [(beat, sent) for beat, sent in cells if judged([beat])]
        if not cells:
            self.fail("%s: no cell to compare weight and MER on" % name)
            return 0.0
        signal = sum(abs(sent) ** 2 for _, sent in cells)
        error = sum(abs(complex(beat.i, beat.q) / OUT_SCALE - sent) ** 2 for beat, sent in cells)
        mer = 10.0 * math.log10(signal / error) if error > 0 else math.inf
        weights = sorted(beat.weight for beat, _ in cells)
        weight_db = weights[len(weights) // 2] / 4.0
        target = min(mer, WEIGHT_MAX_DB)
        print("%s: MER %.2f dB, median weight %.2f dB" % (name, mer, weight_db))
        if abs(weight_db - target) > tolerance:
            self.fail("%s: median weight %.2f dB, MER %.2f dB" % (name, weight_db, mer))
        return abs(weight_db - target)


# An overrun drops one whole symbol. The model is run again without that
# symbol, because the estimator state after it differs.
def drop_variant(checker, meta, run, kind, case_dir):
    kinds = meta.get("symbols", "")
    counts = meta.get("cells_per_symbol", [])
    if not kinds or not counts:
        checker.fail("case has no model symbol list, so the dropped symbol cannot be judged")
        return os.path.join(case_dir, "expected.txt")
    if not run:
        checker.fail("no output beat")
        return os.path.join(case_dir, "expected.txt")
    if checker.release_seq is not None:
        matched = [index for index in checker.align(split(run)) if index is not None]
        last = max(matched) if matched else -1
        missing = [index for index, count in enumerate(checker.release_cells)
                   if count > 0 and index < last and index not in matched]
        seqs = [checker.release_seq[index] for index in missing]
        kinds = checker.release_kinds
    else:
        seen = {beat.seq for beat in run}
        missing = sorted(seq for seq, count in enumerate(counts)
                         if count > 0 and seq < max(seen) and seq not in seen)
        seqs = missing
    print("model symbols missing from the output: %s" % seqs)
    if len(missing) != 1:
        checker.fail("%d symbols dropped, the test asks for exactly one" % len(missing))
        return os.path.join(case_dir, "expected.txt")
    seq = seqs[0]
    found = "preamble" if kinds[missing[0]] == "P" else "data"
    print("FIGURE top_dropped_symbol %d" % seq)
    if found != kind:
        checker.fail("dropped symbol %d is a %s symbol, the test asks for a %s symbol" % (
            seq, found, kind))
    checker.dropped = {missing[0]}
    path = os.path.join(case_dir, "expected_drop_%d.txt" % seq)
    if not os.path.exists(path):
        checker.fail("case has no model run without symbol %d (expected_drop_%d.txt)" % (
            seq, seq))
    return path


def auto_main(opts, meta, checker, runs, expected, tx, label):
    last = runs[-1]
    measured_by = meta.get("measured_by", "cells")
    if expected is None:
        if measured_by != "mer":
            checker.fail("case has no expected cells: the bit-true automatic receiver did not "
                         "run (meta.json bit_true %s)" % meta.get("bit_true"))
    else:
        print("bit-exact comparison against %d expected beats run" % len(expected))
    if measured_by == "events":
        print("case is judged by its events in the testbench, %d beats left" % len(last))

    if measured_by != "events":
        outputs = output_symbols(checker, last, "run %d" % (len(runs) - 1))
        mapping = match_sent(outputs, tx)
        sent_symbols = {}
        for (index, k), cell in tx.items():
            sent_symbols.setdefault(index, {})[k] = cell
        signal = error = 0.0
        per_symbol = {}
        for seq, cells, _ in outputs:
            index = mapping.get(seq)
            if index is None or index not in sent_symbols:
                checker.fail("output symbol %s matches no sent symbol" % seq)
                continue
            if index in opts.skip_sent:
                print("output symbol %s is sent symbol %d, left out" % (seq, index))
                continue
            sent = sent_symbols[index]
            missing = [beat.k for beat in cells if beat.k not in sent]
            if missing:
                checker.fail("output symbol %s: carrier %d is not a data cell of sent symbol %d"
                             % (seq, missing[0], index))
                continue
            part = symbol_mer(cells, sent)
            if index in per_symbol:
                part = (per_symbol[index][0] + part[0], per_symbol[index][1] + part[1])
            per_symbol[index] = part
            print("output symbol %s is sent symbol %d: MER %.2f dB over %d cells" % (
                seq, index, db(*part), len(cells)))
            signal += part[0]
            error += part[1]
        if not per_symbol:
            checker.fail("no data cell to measure MER on")
        elif signal > 0:
            value = db(signal, error)
            print("FIGURE top_%s_mer_db %.2f" % (label, value))
            if opts.mer_min is not None and value < opts.mer_min:
                checker.fail("MER %.2f dB below %.1f dB" % (value, opts.mer_min))
            if opts.mer_vs_float is not None:
                compare_float(opts, meta, checker, per_symbol, value, label)
            if opts.mer_vs_case is not None:
                compare_case(opts, checker, per_symbol, label)
        if opts.weight_tol_db is not None or meta.get("channel", {}).get("snr_db") is not None:
            auto_weights(opts, checker, outputs, mapping, sent_symbols, label)
        if opts.every_symbol_mer_min is not None:
            every_symbol(opts, checker, outputs, mapping, sent_symbols, label)
        if opts.symbol_mer_min is not None:
            for index in opts.around:
                if index not in per_symbol:
                    checker.fail("sent symbol %d never left" % index)
                    continue
                value = db(*per_symbol[index])
                print("FIGURE top_%s_symbol_%d_mer_db %.2f" % (label, index, value))
                if value < opts.symbol_mer_min:
                    checker.fail("sent symbol %d: MER %.2f dB below %.1f dB" % (
                        index, value, opts.symbol_mer_min))

    if opts.release_point:
        release_point(meta, checker, split(last), "run %d" % (len(runs) - 1), label)

    if opts.preamble_state is not None:
        seen = meta.get("preamble_state_seen")
        print("model frames the preamble in state %s" % seen)
        if seen != opts.preamble_state:
            checker.fail("the case's preamble is framed in state %s, the test asks for %s" % (
                seen, opts.preamble_state))

    if checker.errors:
        print("FAIL check_cells: %d errors" % checker.errors)
        return 1
    print("check_cells: pass")
    return 0


# Every output data symbol that carries a nonzero weight is a valid symbol, so it is
# held to the bound on its own from the first one that leaves.
def every_symbol(opts, checker, outputs, mapping, sent_symbols, label):
    bound = opts.every_symbol_mer_min
    worst = None
    held = 0
    for seq, cells, _ in outputs:
        index = mapping.get(seq)
        if index is None or index not in sent_symbols or index in opts.skip_sent:
            continue
        if opts.after_sent is not None and index <= opts.after_sent:
            continue
        if not any(beat.weight for beat in cells):
            print("output symbol %s carries weight 0 only, not held" % seq)
            continue
        sent = sent_symbols[index]
        if any(beat.k not in sent for beat in cells):
            continue
        value = db(*symbol_mer(cells, sent))
        held += 1
        if worst is None or value < worst[0]:
            worst = (value, seq, index)
        if value < bound:
            checker.fail("output symbol %s (sent symbol %d): MER %.2f dB below %.1f dB" % (
                seq, index, value, bound))
    if worst is None:
        checker.fail("no output data symbol with a nonzero weight to hold to %.1f dB" % bound)
        return
    print("%d output data symbols held to %.1f dB, the worst sent symbol %d at %.2f dB" % (
        held, bound, worst[2], worst[0]))
    print("FIGURE top_%s_worst_symbol_mer_db %.2f" % (label, worst[0]))


# A case with noise has its weights checked by the manual rule. The first
# output data symbols of the last run are left out, because they can leave
# before a noise measurement exists.
def auto_weights(opts, checker, outputs, mapping, sent_symbols, label):
    tolerance = WEIGHT_TOL_DB if opts.weight_tol_db is None else opts.weight_tol_db
    worst = None
    checked = 0
    for seq, cells, _ in outputs:
        index = mapping.get(seq)
        if index is None or index not in sent_symbols or index in opts.skip_sent:
            continue
        checked += 1
        if checked <= opts.weight_skip:
            continue
        sent = sent_symbols[index]
        pairs = [(beat, sent[beat.k]) for beat in cells if beat.k in sent]
        gap = checker.weight_gap(pairs, tolerance, "output symbol %s" % seq)
        worst = gap if worst is None else max(worst, gap)
    if worst is None:
        checker.fail("no data symbol to check weights on")
    else:
        print("FIGURE top_%s_weight_gap_db %.2f" % (label, worst))


# The first symbol that leaves is the model's first drained symbol, and every
# symbol framed before it in that run was dropped. The design shows the dropped
# count as the first symbol count, because the count starts at 0 with the run,
# and a later drop as a gap in the count.
def release_point(meta, checker, symbols, name, label):
    points = [point for point in meta.get("release_points", [])
              if point["first_drained"] is not None]
    if not points:
        checker.fail("the model drains no symbol, so the release point cannot be checked")
        return
    point = points[0]
    hold = meta.get("registers", {}).get("release_hold", 0)
    print("model run %d: FRAME at %s, FILL at %s, hold %d, first drained symbol %d after %d "
          "dropped" % (point["run"], point["frame"], point["fill"], hold,
                       point["first_drained"], point["dropped_before"]))
    print("FIGURE top_%s_model_first_released_seq %d" % (label, point["first_drained"]))
    if not symbols:
        checker.fail("no output symbol")
        return
    head = symbols[0][0]
    kind = next((letter for seq, run, letter, outcome in zip(
        meta["probe_seq"], meta["probe_run"], meta["probe_kinds"], meta["probe_outcome"])
        if run == point["run"] and seq == point["first_drained"] and outcome == "drained"), "?")
    print("FIGURE top_%s_first_released_seq %d" % (label, head.seq))
    print("FIGURE top_%s_dropped_before_release %d" % (label, head.seq))
    if head.seq != point["first_drained"] or "PD"[not head.preamble] != kind:
        checker.fail("first output symbol is %s %d, the model drains %s %d first" % (
            "preamble" if head.preamble else "data symbol", head.seq,
            "preamble" if kind == "P" else "data symbol", point["first_drained"]))
    if head.seq != point["dropped_before"]:
        checker.fail("%d symbols dropped before the first output symbol, the model drops %d" % (
            head.seq, point["dropped_before"]))

    # gaps in the count of that run against the model's drops after its first drain
    seqs = sorted({cells[0].seq for cells, index in zip(symbols, checker.matches[name])
                   if index is not None and checker.release_run[index] == point["run"]})
    gaps = sum(after - before - 1 for before, after in zip(seqs, seqs[1:]))
    dropped = sum(1 for seq, run, outcome, release in zip(
        meta["probe_seq"], meta["probe_run"], meta["probe_outcome"], meta["probe_release"])
        if run == point["run"] and seqs and seqs[0] < seq < seqs[-1] and
        (outcome != "drained" or checker.release_cells[release] == 0))
    print("FIGURE top_%s_dropped_after_release %d" % (label, gaps))
    if gaps != dropped:
        checker.fail("%d symbols missing after the first output symbol, the model drops %d" % (
            gaps, dropped))


# In manual mode every output data symbol is held to the bound, the first one included.
def manual_every_symbol(opts, checker, run, tx, label):
    bound = opts.every_symbol_mer_min
    per_symbol = manual_per_symbol(run, tx)
    if not per_symbol:
        checker.fail("no output data symbol to hold to %.1f dB" % bound)
        return
    worst = None
    for seq in sorted(per_symbol):
        value = db(*per_symbol[seq])
        if worst is None or value < worst[0]:
            worst = (value, seq)
        if value < bound:
            checker.fail("output symbol %s: MER %.2f dB below %.1f dB" % (seq, value, bound))
    print("%d output data symbols held to %.1f dB, the worst symbol %s at %.2f dB" % (
        len(per_symbol), bound, worst[1], worst[0]))
    print("FIGURE top_%s_worst_symbol_mer_db %.2f" % (label, worst[0]))


def manual_per_symbol(run, tx):
    """(signal, error) of each output data symbol of a manual case, by symbol count."""
    sent_symbols = {}
    for (index, k), cell in tx.items():
        sent_symbols.setdefault(index, {})[k] = cell
    out = {}
    for seq, cells in by_symbol(run).items():
        if seq in sent_symbols and all(beat.k in sent_symbols[seq] for beat in cells):
            out[seq] = symbol_mer(cells, sent_symbols[seq])
    return out


# The floating-point receiver ran on the same samples, automatic or at the manual
# timing of the case. Both MERs are taken over the sent symbols that the design
# delivered and that the float receiver released, so an unconverged reference
# never lowers the bar.
def compare_float(opts, meta, checker, per_symbol, design_mer, label):
    reference = meta.get("float_auto_symbol_error", meta.get("float_symbol_error"))
    name = "float"
    tolerance = opts.mer_vs_float
    if reference is None:
        checker.fail("case has no per-symbol %s reference" % name.replace("_", " "))
        return
    float_errors = {index: value for index, value in reference.items() if value[2]}
    signal = error = 0.0
    common = 0
    for index in per_symbol:
        if index in opts.skip_sent or str(index) not in float_errors:
            continue
        float_error, float_signal = float_errors[str(index)][:2]
        signal += float_signal
        error += float_error
        common += 1
    if common == 0:
        checker.fail("the floating-point receiver released none of the design's symbols")
        return
    float_mer = db(signal, error)
    design_common = db(sum(per_symbol[i][0] for i in per_symbol
                           if i not in opts.skip_sent and str(i) in float_errors),
                       sum(per_symbol[i][1] for i in per_symbol
                           if i not in opts.skip_sent and str(i) in float_errors))
    print("%s MER %.2f dB and design MER %.2f dB over the same %d symbols" % (
        name.replace("_", " "), float_mer, design_common, common))
    print("FIGURE top_%s_%s_mer_db %.2f" % (label, name, float_mer))
    print("FIGURE top_%s_mer_below_%s_db %.2f" % (label, name, float_mer - design_common))
    if design_common < float_mer - tolerance:
        checker.fail("design MER %.2f dB more than %.2f dB below the %s model's %.2f dB" % (
            design_common, tolerance, name.replace("_", " "), float_mer))


# The reference is the bit-true model's output on another case with the same sent cells,
# read from that case's expected beats. Both MERs are taken over the sent symbols that
# the design delivered and that the model released in the reference case.
def model_symbol_errors(case_dir):
    meta = json.load(open(os.path.join(case_dir, "meta.json")))
    sent = {}
    for (index, k), cell in read_tx(os.path.join(case_dir, "tx_cells.txt")).items():
        sent.setdefault(index, {})[k] = cell
    expected = os.path.join(case_dir, "expected.txt")
    if not os.path.exists(expected) or not meta.get("release_tx"):
        return None
    released = [index for index, count in zip(meta["release_tx"], meta["release_cells"])
                if count > 0]
    errors = {}
    for cells, index in zip(split(read_expected(expected)), released):
        if cells[0].preamble or index not in sent:
            continue
        if any(beat.k not in sent[index] for beat in cells):
            continue
        errors[index] = symbol_mer(cells, sent[index])
    return errors


def compare_case(opts, checker, per_symbol, label):
    folder, tolerance = opts.mer_vs_case[0], float(opts.mer_vs_case[1])
    root = os.environ.get("CPD_ROOT", ".")
    case_dir = folder if os.path.isabs(folder) else os.path.join(root, folder)
    name = os.path.basename(os.path.normpath(case_dir))
    if not os.path.exists(os.path.join(case_dir, "meta.json")):
        checker.fail("reference case %s was not generated" % name)
        return
    reference = model_symbol_errors(case_dir)
    if reference is None:
        checker.fail("reference case %s has no bit-true release list" % name)
        return
    common = [index for index in per_symbol
              if index not in opts.skip_sent and index in reference]
    if not common:
        checker.fail("the model released none of the design's symbols in %s" % name)
        return
    reference_mer = db(sum(reference[i][0] for i in common), sum(reference[i][1] for i in common))
    design_mer = db(sum(per_symbol[i][0] for i in common), sum(per_symbol[i][1] for i in common))
    print("model MER %.2f dB on %s and design MER %.2f dB over the same %d sent symbols" % (
        reference_mer, name, design_mer, len(common)))
    print("FIGURE top_%s_reference_mer_db %.2f" % (label, reference_mer))
    print("FIGURE top_%s_mer_below_reference_db %.2f" % (label, reference_mer - design_mer))
    if design_mer < reference_mer - tolerance:
        checker.fail("design MER %.2f dB more than %.2f dB below the model's %.2f dB on %s" % (
            design_mer, tolerance, reference_mer, name))


# A manual case and its twin with the same sent cells and a slightly different noise
# level must give every noise group about the same median weight.
def group_medians(run, span_start, skip):
    """Median weight in dB of each noise group over the data symbols after the first skip."""
    seqs = sorted({beat.seq for beat in run if not beat.preamble})[skip:]
    groups = {}
    for beat in run:
        if not beat.preamble and beat.seq in seqs:
            groups.setdefault((beat.k - span_start) // GROUP_CELLS, []).append(beat.weight)
    return {g: sorted(w)[len(w) // 2] / 4.0 for g, w in groups.items()}


def compare_case_weights(opts, checker, run, meta, label):
    folder, tolerance = opts.weight_vs_case[0], float(opts.weight_vs_case[1])
    root = os.environ.get("CPD_ROOT", ".")
    case_dir = folder if os.path.isabs(folder) else os.path.join(root, folder)
    name = os.path.basename(os.path.normpath(case_dir))
    expected = os.path.join(case_dir, "expected.txt")
    if not os.path.exists(expected):
        checker.fail("reference case %s was not generated" % name)
        return
    other = json.load(open(os.path.join(case_dir, "meta.json")))
    if other["window_start"] != meta["window_start"]:
        checker.fail("reference case %s has another window" % name)
        return
    span_start = meta["window_start"] - SPAN_MARGIN
    mine = group_medians(run, span_start, opts.weight_skip)
    theirs = group_medians(read_expected(expected), span_start, opts.weight_skip)
    if set(mine) != set(theirs):
        checker.fail("noise groups %s here, %s in %s" % (sorted(mine), sorted(theirs), name))
        return
    moved = sorted(((abs(mine[g] - theirs[g]), g) for g in theirs), reverse=True)
    for change, group in moved[:4]:
        print("group %d: median weight %.2f dB, %.2f dB in %s" % (
            group, mine[group], theirs[group], name))
    print("FIGURE top_%s_group_weight_vs_case_db %.2f" % (label, moved[0][0]))
    if moved[0][0] > tolerance:
        checker.fail("median weight of group %d moved %.2f dB against %s, at most %.2f dB" % (
            moved[0][1], moved[0][0], name, tolerance))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True, help="case folder, absolute or from CPD_ROOT")
    parser.add_argument("--mer-min", type=float, help="MER threshold in dB")
    parser.add_argument("--label", help="figure label, the case name by default")
    parser.add_argument("--runs", type=int, default=1, help="runs expected in out_cells.txt")
    parser.add_argument("--weight-tol-db", type=float,
                        help="largest gap between a symbol's median weight and its MER")
    parser.add_argument("--group-weight-tol-db", type=float,
                        help="largest gap between a group's median weight and its MER")
    parser.add_argument("--tone-group-weight-tol-db", type=float,
                        help="largest gap between weight and MER in each group with a tone")
    parser.add_argument("--tone-neighbour-weight-tol-db", type=float,
                        help="largest gap between weight and MER in each group next to a "
                        "group with a tone")
    parser.add_argument("--weight-skip", type=int, default=2,
                        help="leading data symbols without a noise measurement")
    parser.add_argument("--log", default="out_cells.txt")
    parser.add_argument("--valid-cells", action="store_true",
                        help="take every MER and weight gap over cells of nonzero weight")
    parser.add_argument("--mer-vs-float", type=float,
                        help="largest MER shortfall against the float receiver, dB")
    parser.add_argument("--mer-vs-case", nargs=2, metavar=("CASE", "DB"),
                        help="largest MER shortfall against the bit-true model on another "
                        "case with the same sent cells, dB")
    parser.add_argument("--weight-vs-case", nargs=2, metavar=("CASE", "DB"),
                        help="largest change of a group's median weight against the bit-true "
                        "model on another case with the same sent cells, dB")
    parser.add_argument("--skip-sent", type=int, nargs="*", default=[],
                        help="sent symbols left out of the MER (automatic cases)")
    parser.add_argument("--around", type=int, nargs="*", default=[],
                        help="sent symbols whose own MER must reach --symbol-mer-min")
    parser.add_argument("--symbol-mer-min", type=float)
    parser.add_argument("--every-symbol-mer-min", type=float,
                        help="MER bound of every output data symbol with a nonzero weight")
    parser.add_argument("--after-sent", type=int,
                        help="hold only the sent symbols after this one to the bound above")
    parser.add_argument("--preamble-state",
                        help="sequencer state in which the model frames the case's preamble")
    parser.add_argument("--release-point", action="store_true",
                        help="the first output symbol and the dropped count as the model's")
    parser.add_argument("--dropped", choices=("preamble", "data"),
                        help="kind of the one symbol an overrun must drop")
    opts = parser.parse_args()
    global VALID_CELLS
    VALID_CELLS = opts.valid_cells

    root = os.environ.get("CPD_ROOT", ".")
    case_dir = opts.case if os.path.isabs(opts.case) else os.path.join(root, opts.case)
    label = opts.label or os.path.basename(os.path.normpath(case_dir))
    meta = json.load(open(os.path.join(case_dir, "meta.json")))
    checker = Checker(meta)

    runs = read_runs(opts.log)
    if len(runs) != opts.runs:
        checker.fail("%d runs in %s, expected %d" % (len(runs), opts.log, opts.runs))
    expected_path = os.path.join(case_dir, "expected.txt")
    if opts.dropped:
        expected_path = drop_variant(checker, meta, runs[-1], opts.dropped, case_dir)
    expected = read_expected(expected_path) if os.path.exists(expected_path) else None
    tx = read_tx(os.path.join(case_dir, "tx_cells.txt"))

    for index, run in enumerate(runs):
        complete = index == len(runs) - 1
        name = "run %d" % index
        print("%s: %d beats%s" % (name, len(run), "" if complete else " (cut by a reset)"))
        symbols = checker.symbols(run, complete, name)
        if meta.get("auto") and checker.release_seq is not None:
            checker.no_dropped(symbols, name)
        if expected is not None:
            checker.bit_exact(run, expected, complete, name)
        if complete:
            checker.complete_set(symbols, name)

    if meta.get("auto"):
        return auto_main(opts, meta, checker, runs, expected, tx, label)

    last = runs[-1]
    if expected is None:
        if meta.get("measured_by") != "mer":
            checker.fail("case has no expected.txt and is not measured by MER alone")
        else:
            print("bit-exact comparison not run: the case is measured by MER alone")
    else:
        print("bit-exact comparison against %d expected beats run" % len(expected))
    value, used = checker.mer(last, tx, "run %d" % (len(runs) - 1))
    if value is None:
        checker.fail("no data cell to measure MER on")
    else:
        print("MER over %d data cells of %d-QAM" % (used, meta.get("qam", 0)))
        print("FIGURE top_%s_mer_db %.2f" % (label, value))
        if opts.mer_min is not None and value < opts.mer_min:
            checker.fail("MER %.2f dB below %.1f dB" % (value, opts.mer_min))
        if opts.mer_vs_float is not None:
            compare_float(opts, meta, checker, manual_per_symbol(last, tx), value, label)
        if opts.mer_vs_case is not None:
            checker.fail("--mer-vs-case takes an automatic case")
    if opts.every_symbol_mer_min is not None:
        manual_every_symbol(opts, checker, last, tx, label)

    if opts.weight_tol_db is not None:
        # The first data symbols after a datapath reset have no noise
        # measurement yet and leave as erasures with weight 0.
        worst = checker.weights(last, tx, opts.weight_tol_db, opts.weight_skip,
                                "run %d" % (len(runs) - 1))
        if worst is None:
            checker.fail("no data cell to check weights on")
        else:
            print("FIGURE top_%s_weight_gap_db %.2f" % (label, worst))

    if opts.group_weight_tol_db is not None:
        worst = checker.group_weights(last, tx, opts.group_weight_tol_db, opts.weight_skip,
                                      "run %d" % (len(runs) - 1))
        if worst is None:
            checker.fail("no data cell to check group weights on")
        else:
            print("FIGURE top_%s_group_weight_gap_db %.2f" % (label, worst))

    if opts.tone_group_weight_tol_db is not None:
        worst = checker.tone_group_weights(last, tx, opts.tone_group_weight_tol_db,
                                           opts.weight_skip, "run %d" % (len(runs) - 1))
        if worst is None:
            checker.fail("no data cell in a group with a tone")
        else:
            print("FIGURE top_%s_tone_group_weight_gap_db %.2f" % (label, worst))

    if opts.weight_vs_case is not None:
        compare_case_weights(opts, checker, last, meta, label)

    if opts.tone_neighbour_weight_tol_db is not None:
        worst = checker.tone_group_weights(last, tx, opts.tone_neighbour_weight_tol_db,
                                           opts.weight_skip, "run %d" % (len(runs) - 1),
                                           offsets=(-1, 1))
        if worst is None:
            checker.fail("no data cell in a group next to a group with a tone")
        else:
            print("FIGURE top_%s_tone_neighbour_weight_gap_db %.2f" % (label, worst))

    if checker.errors:
        print("FAIL check_cells: %d errors" % checker.errors)
        return 1
    print("check_cells: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
