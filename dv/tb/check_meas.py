#!/usr/bin/env python3
# =============================================================================
# check_meas.py : measurement windows and registers against the model
# =============================================================================

import argparse
import json
import math
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.dirname(HERE))

import check_cells                      # noqa: E402
from model import bt_est                # noqa: E402
from model import bt_meas               # noqa: E402
from model import c2                    # noqa: E402
from model import cases_meas            # noqa: E402

SPACES = ("MER", "echo", "ingress")
SERVED_CLOCKS = 4          # setup, access and the two wait states of a window read
REFUSED_CLOCKS = 2
SETTING_NAMES = ("group", "qam_log2", "mer_avg", "echo_avg", "ing_thresh", "echo_thresh",
                 "bin_width")
STATUS_NAMES = ("MEAS_STAT", "MER_STAT", "ECHO_MAIN", "ECHO_0", "ECHO_1", "ECHO_2")
SPAN_GROUP = 48            # carriers per noise group of the estimator
GRID_SPACING = {"1/64": 48, "1/128": 96}
EVALUATION_CLOCKS = 9200   # bound from the last cell of a period to the MER event
# MER word against the float average: (least cells of the group, tolerance in dB)
FLOAT_BANDS = ((48, 0.05), (8, 0.1))
EVENT_MER = 11
EVENT_INGRESS = 12
CIR_SKIP_SHIFT = 16
CIR_SKIP_MASK = 0xFF
OUT_SCALE = 2048.0
FCLASS_MASK = 0x7
ACTIVE_MASK = 0xFF
CLAMP_LSB = 4095 / 4.0     # axis error limit of the cell error, output LSBs


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# -----------------------------------------------------------------------------
# Log of the testbench
# -----------------------------------------------------------------------------
class Dump:
    def __init__(self, tag, cycle, events):
        self.tag = tag
        self.cycle = cycle
        self.events = events
        self.words = [{}, {}, {}]
        self.clocks = []
        self.errors = []
        self.status = {}
        self.complete = False


class MeasLog:
    def __init__(self, path):
        self.settings = None
        self.dumps = []
        self.live = []
        self.edges = []
        self.event_cycles = []
        self.unparsed = []
        current = None
        for number, line in enumerate(open(path), 1):
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            try:
                if kind == "C":
                    self.settings = dict(zip(SETTING_NAMES, (int(v) for v in fields[1:8])))
                elif kind == "B":
                    current = Dump(fields[1], int(fields[2]), int(fields[3]))
                    self.dumps.append(current)
                elif kind == "D":
                    space, index, data, error, clocks = fields[1:6]
                    current.words[int(space)][int(index)] = int(data, 16)
                    current.clocks.append(int(clocks))
                    if int(error):
                        current.errors.append((int(space), int(index)))
                elif kind == "S":
                    current.status[fields[1]] = int(fields[2], 16)
                elif kind == "E":
                    current.complete = True
                elif kind == "L":
                    start, before, after, space, index = (int(v) for v in fields[1:6])
                    self.live.append({"start": start, "before": before, "after": after,
                                      "space": space, "index": index,
                                      "data": int(fields[6], 16), "error": int(fields[7]),
                                      "clocks": int(fields[8])})
                elif kind == "V":
                    self.event_cycles.append(int(fields[1]))
                elif kind in ("X", "Y"):
                    data, error, clocks = fields[-3:]
                    self.edges.append({"served": kind == "Y", "when": " ".join(fields[1:-4]),
                                       "space": int(fields[-4]), "data": int(data, 16),
                                       "error": int(error), "clocks": int(clocks)})
                else:
                    self.unparsed.append(number)
            except (ValueError, IndexError, AttributeError):
                self.unparsed.append(number)

    def dump(self, tag):
        for dump in self.dumps:
            if dump.tag == tag:
                return dump
        return None


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
class Checker:
    def __init__(self, label):
        self.label = label
        self.errors = 0

    def fail(self, text):
        self.errors += 1
        if self.errors <= 40:
            print("FAIL " + text)

    def figure(self, name, value, fmt="%.2f"):
        print(("FIGURE top_%s_%s " + fmt) % (self.label, name, value))

    def dump_shape(self, dump, window_words):
        if not dump.complete:
            self.fail("dump %s incomplete" % dump.tag)
        for space, words in enumerate(dump.words):
            if len(words) != window_words[space]:
                self.fail("dump %s: %d %s words, the window has %d" % (
                    dump.tag, len(words), SPACES[space], window_words[space]))
        if dump.errors:
            self.fail("dump %s: %d window reads ended in PSLVERR, first %s word %d" % (
                dump.tag, len(dump.errors), SPACES[dump.errors[0][0]], dump.errors[0][1]))
        slow = [c for c in dump.clocks if c != SERVED_CLOCKS]
        if slow:
            self.fail("dump %s: %d window reads took other than %d clocks, e.g. %d" % (
                dump.tag, len(slow), SERVED_CLOCKS, slow[0]))
        for name in STATUS_NAMES + ("FFT_STAT",):
            if name not in dump.status:
                self.fail("dump %s: status %s not read" % (dump.tag, name))

    def compare_words(self, dump, space, expected, what):
        wrong = [w for w, value in enumerate(expected) if dump.words[space].get(w) != value]
        if wrong:
            w = wrong[0]
            got = dump.words[space].get(w)
            self.fail("dump %s: %d %s words differ from the model, word %d is %s, model %08x" % (
                dump.tag, len(wrong), what, w, "missing" if got is None else "%08x" % got,
                expected[w]))
        return len(wrong)

    def compare_status(self, dump, expected):
        for name, value in expected.items():
            got = dump.status.get(name)
            if got is not None and got != value:
                self.fail("dump %s: %s is %08x, model %08x" % (dump.tag, name, got, value))

    def zero_windows(self, dump):
        for space, words in enumerate(dump.words):
            nonzero = [w for w, value in words.items() if value]
            if nonzero:
                self.fail("dump %s: %d %s words not 0 before the first update, e.g. word %d" % (
                    dump.tag, len(nonzero), SPACES[space], nonzero[0]))
        for name in STATUS_NAMES:
            if dump.status.get(name, 0):
                self.fail("dump %s: %s is %08x before the first update" % (
                    dump.tag, name, dump.status[name]))


# -----------------------------------------------------------------------------
# MER against an exact floating-point average of the emitted cells
# -----------------------------------------------------------------------------
def qam_axis(order_log4):
    a = math.sqrt(3.0 / (2.0 * (4 ** order_log4 - 1)))
    return a, 1 << order_log4


def float_error(value, order_log4):
    a, side = qam_axis(order_log4)
    x = value / OUT_SCALE
    n = min(side // 2 - 1, max(-side // 2, math.floor(x / (2 * a))))
    return x - (2 * n + 1) * a


def float_group_mer(run, seqs, erased, window_start, group, order_log4):
    """{group: (cells, MER dB, clamped)} over the emitted data cells of the given symbols
    but the model's erased cells, a set of (seq, carrier).

    clamped is set when an axis error of the group reaches the clamp of the cell error,
    where the word no longer follows the exact average."""
    sums = {}
    for beat in run:
        if beat.preamble or beat.seq not in seqs or (beat.seq, beat.k) in erased:
            continue
        g = (beat.k - window_start) // group
        e_i = float_error(beat.i, order_log4) * OUT_SCALE
        e_q = float_error(beat.q, order_log4) * OUT_SCALE
        cells, total, clamped = sums.get(g, (0, 0.0, False))
        sums[g] = (cells + 1, total + (e_i * e_i + e_q * e_q) / OUT_SCALE ** 2,
                   clamped or max(abs(e_i), abs(e_q)) >= CLAMP_LSB)
    return {g: (cells, 10 * math.log10(cells / total) if total > 0 else math.inf, clamped)
            for g, (cells, total, clamped) in sums.items()}


def check_mer(chk, dump, model, run, meta):
    settings = model["settings"]
    updates = model["mer_updates"]
    if not updates:
        chk.fail("the model completes no MER period on this case")
        return
    last = updates[-1]
    periods = dump.status.get("MER_STAT", 0) & 0xFFFF
    if periods != len(updates):
        chk.fail("MER_STAT.PERIODS %d, model %d" % (periods, len(updates)))
    chk.compare_words(dump, 0, last["mer"], "MER")
    chk.compare_words(dump, 2, last["ingress"][:len(dump.words[2])], "ingress")
    chk.compare_status(dump, {"MER_STAT": last["MER_STAT"]})
    if "MEAS_STAT" in dump.status and (dump.status["MEAS_STAT"] >> 16) & 1 != last["INGRESS_ANY"]:
        chk.fail("MEAS_STAT.INGRESS_ANY %d, model %d" % ((dump.status["MEAS_STAT"] >> 16) & 1,
                                                        last["INGRESS_ANY"]))

    # words read against the float average of the cells the design emitted
    order_log4 = bt_meas.qam_order_log4(settings["qam_log2"])
    erased = {(seq, meta["window_start"] + carrier) for seq, carrier in last["erased_cells"]}
    reference = float_group_mer(run, set(last["seqs"]), erased, meta["window_start"],
                                settings["group"], order_log4)
    worst = {}
    clamped_groups = []
    for g, (cells, value, clamped) in reference.items():
        word = dump.words[0].get(g, 0)
        if word >> 16 != cells:
            chk.fail("MER group %d counts %d cells, %d emitted" % (g, word >> 16, cells))
            continue
        band = next((b for b in FLOAT_BANDS if cells >= b[0]), None)
        if band is None:
            continue
        if clamped:
            clamped_groups.append(g)
            continue
        gap = abs(signed(word, 16) / 100.0 - value)
        if gap > worst.get(band, (0.0, None))[0]:
            worst[band] = (gap, g)
    if not reference:
        chk.fail("no emitted data cell of the period's symbols %s" % last["seqs"])
        return
    small = sum(1 for cells, _, _ in reference.values() if cells < FLOAT_BANDS[-1][0])
    print("MER words of %d groups of %d carriers against the float average of %d symbols, "
          "%d groups under %d cells compared bit-true only" % (
              len(reference), settings["group"], len(last["seqs"]), small, FLOAT_BANDS[-1][0]))
    if clamped_groups:
        print("groups %s hold an error at the clamp of %.2f LSB and are compared bit-true "
              "only" % (clamped_groups, CLAMP_LSB))
    for band in FLOAT_BANDS:
        if band in worst:
            gap, g = worst[band]
            chk.figure("mer_float_gap_%dcells_db" % band[0], gap, "%.3f")
            if gap > band[1]:
                chk.fail("MER word of group %d %.3f dB from the float average, tolerance %.2f dB"
                         % (g, gap, band[1]))
    levels = [signed(dump.words[0].get(g, 0), 16) / 100.0 for g in reference]
    if levels:
        chk.figure("mer_median_group_db", sorted(levels)[len(levels) // 2])


def check_echo(chk, dump, model, meta, case, level_tol, delay_tol):
    updates = model["echo_updates"]
    skips = (dump.status.get("FFT_STAT", 0) >> CIR_SKIP_SHIFT) & CIR_SKIP_MASK
    chk.figure("cir_skips", skips, "%d")
    if skips:
        chk.fail("FFT_STAT.CIR_SKIP %d: the model assumes every grid gives a CIR" % skips)
    if not updates:
        chk.fail("the model completes no echo period on this case")
        return
    last = updates[-1]
    chk.compare_words(dump, 1, last["profile"], "echo profile")
    chk.compare_status(dump, {name: last[name] for name in ("ECHO_MAIN", "ECHO_0", "ECHO_1",
                                                            "ECHO_2")})
    spread = dump.status.get("MEAS_STAT", 0) & 0xFFF
    chk.figure("delay_spread_samples", spread, "%d")
    if spread != last["DELAY_SPREAD"]:
        chk.fail("MEAS_STAT.DELAY_SPREAD %d, model %d" % (spread, last["DELAY_SPREAD"]))

    # strongest echo against the channel
    echoes = case.get("chan", {}).get("echoes", [])
    if not echoes:
        return
    delay, level = max(echoes, key=lambda e: e[1])[:2]
    word = dump.status.get("ECHO_0", 0)
    if not (word >> 15) & 1:
        chk.fail("ECHO_0 not valid, the channel has an echo at %.1f samples" % delay)
        return
    # The exact bin width 4/P, because BIN_WIDTH holds it only to 1/256 sample
    bin_width = 4.0 / GRID_SPACING[meta["guard"]]
    got_delay = signed(word, 10) * bin_width
    got_level = signed(word >> 16, 16) / 100.0
    chk.figure("echo0_delay_samples", got_delay)
    chk.figure("echo0_level_db", got_level)
    if abs(got_delay - delay) > delay_tol:
        chk.fail("strongest echo at %.2f samples, channel %.2f" % (got_delay, delay))
    if abs(got_level - level) > level_tol:
        chk.fail("strongest echo at %.2f dB, channel %.2f dB" % (got_level, level))


def check_ingress(chk, dump, model, twin_model, run, twin_dir, case_dir, meta, case, opts):
    tone = case["meas"]["tone_carrier"]
    carrier = tone - meta["window_start"]
    settings = model["settings"]
    last = model["mer_updates"][-1] if model["mer_updates"] else None
    twin_last = twin_model["mer_updates"][-1] if twin_model["mer_updates"] else None
    if last is None or twin_last is None:
        chk.fail("the model completes no MER period on this case or its twin")
        return

    # flags: the tone's carrier and no other
    flagged = [32 * w + j for w, word in dump.words[2].items() for j in range(32)
               if (word >> j) & 1]
    chk.figure("ingress_flags", len(flagged), "%d")
    allowed = [[carrier], []] if opts.tone_flag_optional else [[carrier]]
    if flagged not in allowed:
        chk.fail("flagged window carriers %s, expected only %d (carrier %d)" % (
            flagged[:8], carrier, tone))
    count = (dump.status.get("MER_STAT", 0) >> 16) & 0xFFF
    if count != (len(flagged) if opts.tone_flag_optional else 1):
        chk.fail("MER_STAT.INGRESS_COUNT %d, expected %d" % (
            count, len(flagged) if opts.tone_flag_optional else 1))

    # MER of every other group as without the tone
    tone_group = carrier // settings["group"]
    worst = 0.0
    for g, twin_word in enumerate(twin_last["mer"]):
        if g == tone_group or twin_word == 0:
            continue
        word = dump.words[0].get(g, 0)
        if word >> 16 != twin_word >> 16:
            chk.fail("MER group %d holds %d cells, %d without the tone" % (
                g, word >> 16, twin_word >> 16))
        worst = max(worst, abs(signed(word, 16) - signed(twin_word, 16)) / 100.0)
    chk.figure("other_group_mer_change_db", worst)
    if worst > opts.mer_change_db:
        chk.fail("the MER of another group moved %.2f dB, at most %.2f dB" % (
            worst, opts.mer_change_db))

    # cells and weights against the twin's model output
    twin_beats = check_cells.read_expected(os.path.join(twin_dir, "expected.txt"))
    mine = per_symbol_counts(run)
    theirs = per_symbol_counts(twin_beats)
    if mine != theirs:
        chk.fail("cells per symbol %s, without the tone %s" % (sorted(mine.items()),
                                                               sorted(theirs.items())))
    # A tone on a CP enters the noise estimate of its own group only, and a tone on
    # a data carrier enters none.
    span_start = meta["window_start"] - c2.SPAN_MARGIN
    own = (tone - span_start) // SPAN_GROUP
    on_cp = tone % c2.KL1 in c2.CP_INDEX
    weights = group_weights(run, span_start, opts.weight_skip)
    twin_weights = group_weights(twin_beats, span_start, opts.weight_skip)
    if on_cp:
        drop = twin_weights.get(own, 0) - weights.get(own, 0)
        chk.figure("own_group_weight_drop_db", drop)
        if drop < opts.own_drop_db:
            chk.fail("median weight of the tone's group %d fell %.2f dB, at least %.2f dB" % (
                own, drop, opts.own_drop_db))
    moved = [(abs(weights.get(g, 0) - w), g) for g, w in twin_weights.items()
             if g != own or not on_cp]
    largest = max(moved) if moved else (0.0, None)
    chk.figure("other_group_weight_change_db", largest[0])
    if largest[0] > opts.weight_change_db:
        chk.fail("median weight of group %d moved %.2f dB, at most %.2f dB" % (
            largest[1], largest[0], opts.weight_change_db))

    # every data symbol outside the tone's group against the same symbol without the tone
    if opts.symbol_mer_change_db is None:
        return
    tx = check_cells.read_tx(os.path.join(case_dir, "tx_cells.txt"))
    mine = symbol_mer_outside(run, tx, span_start, own, opts.valid_cells)
    theirs = symbol_mer_outside(twin_beats, tx, span_start, own, opts.valid_cells)
    changes = [(abs(mine.get(seq, -math.inf) - mer), seq) for seq, mer in theirs.items()]
    for change, seq in sorted(changes, key=lambda item: item[1]):
        print("symbol %d outside group %d: MER %.2f dB, %.2f dB without the tone" % (
            seq, own, mine.get(seq, -math.inf), theirs[seq]))
    largest = max(changes) if changes else (math.inf, None)
    chk.figure("other_group_symbol_mer_change_db", largest[0])
    if largest[0] > opts.symbol_mer_change_db:
        chk.fail("the MER outside the tone's group moved %.2f dB on symbol %s, at most %.2f dB"
                 % (largest[0], largest[1], opts.symbol_mer_change_db))


def check_no_flags(chk, dump, model):
    """No carrier flagged, while erased data cells of the last period stand above the
    threshold, so that they would be flagged if they were measured."""
    last = model["mer_updates"][-1] if model["mer_updates"] else None
    if last is None:
        chk.fail("the model completes no MER period on this case")
        return
    flagged = [32 * w + j for w, word in dump.words[2].items() for j in range(32)
               if (word >> j) & 1]
    chk.figure("ingress_flags", len(flagged), "%d")
    if flagged:
        chk.fail("flagged window carriers %s, expected none" % flagged[:8])
    count = (dump.status.get("MER_STAT", 0) >> 16) & 0xFFF
    if count:
        chk.fail("MER_STAT.INGRESS_COUNT %d, expected 0" % count)
    if (dump.status.get("MEAS_STAT", 0) >> 16) & 1:
        chk.fail("MEAS_STAT.INGRESS_ANY set, expected 0")

    # stimulus: erased cells whose own level lies beyond the threshold
    settings = model["settings"]
    group = settings["group"] if 1 <= settings["group"] <= 64 else 64
    margins = []
    for carrier, cells, level in last["erased"]:
        word = last["mer"][carrier // group]
        if word >> 16:
            margins.append((signed(word, 16) - level, carrier, cells))
    chk.figure("erased_cells_last_period", sum(cells for _, cells, _ in last["erased"]), "%d")
    if not margins:
        chk.fail("the last period holds no erased data cell in a measured group")
        return
    margin, carrier, cells = max(margins)
    print("erased cells of window carrier %d: %d cells %.2f dB below the group's MER" % (
        carrier, cells, margin / 100.0))
    chk.figure("erased_cells_largest_margin_db", margin / 100.0)
    if margin <= 25 * settings["ing_thresh"]:
        chk.fail("no erased data cell stands above the ingress threshold of %.2f dB" % (
            settings["ing_thresh"] / 4.0))


def symbol_mer_outside(beats, tx, span_start, group, valid_cells=False):
    """MER in dB of each data symbol over its cells outside one noise group, with
    valid_cells over those of nonzero weight."""
    sums = {}
    for beat in beats:
        sent = tx.get((beat.seq, beat.k))
        if beat.preamble or sent is None or (beat.k - span_start) // SPAN_GROUP == group:
            continue
        if valid_cells and not beat.weight:
            continue
        signal, error = sums.get(beat.seq, (0.0, 0.0))
        received = complex(beat.i, beat.q) / OUT_SCALE
        sums[beat.seq] = (signal + abs(sent) ** 2, error + abs(received - sent) ** 2)
    return {seq: 10.0 * math.log10(signal / error) if error > 0 else math.inf
            for seq, (signal, error) in sums.items()}


def check_fclass(chk, dump, meta):
    """EST_STAT.FCLASS of the last symbol against the class the model used."""
    registers = meta["registers"]
    if registers.get("est_2d"):
        chk.fail("the filter class of a two-dimensional case is not modelled by this check")
        return
    if "EST_STAT" not in dump.status:
        chk.fail("dump %s: status EST_STAT not read" % dump.tag)
        return
    got = dump.status["EST_STAT"] & FCLASS_MASK
    want = bt_est.filter_class(registers)
    chk.figure("est_fclass", got, "%d")
    if got != want:
        chk.fail("EST_STAT.FCLASS %d, model %d" % (got, want))


def check_notches(chk, dump, meta):
    """NOTCH_STAT.ACTIVE against the notches the case writes, a reversed one disabled."""
    if "NOTCH_STAT" not in dump.status:
        chk.fail("dump %s: status NOTCH_STAT not read" % dump.tag)
        return
    want = 0
    for n, (start, stop) in enumerate(meta["notches"]):
        if start <= stop:
            want |= 1 << n
    got = dump.status["NOTCH_STAT"] & ACTIVE_MASK
    print("NOTCH_STAT.ACTIVE %02x for %d notches written, %d reversed" % (
        got, len(meta["notches"]), sum(1 for a, b in meta["notches"] if a > b)))
    chk.figure("notch_active", got, "0x%02x")
    if got != want:
        chk.fail("NOTCH_STAT.ACTIVE %02x, expected %02x" % (got, want))


def per_symbol_counts(beats):
    counts = {}
    for beat in beats:
        if not beat.preamble:
            counts[beat.seq] = counts.get(beat.seq, 0) + 1
    return counts


def group_weights(beats, span_start, skip):
    """Median weight in dB of each noise group over the data symbols after the first skip."""
    seqs = sorted({beat.seq for beat in beats if not beat.preamble})[skip:]
    groups = {}
    for beat in beats:
        if not beat.preamble and beat.seq in seqs:
            groups.setdefault((beat.k - span_start) // SPAN_GROUP, []).append(beat.weight)
    return {g: sorted(w)[len(w) // 2] / 4.0 for g, w in groups.items()}


def check_live(chk, log, model):
    if not log.live:
        chk.fail("no window read while streaming")
        return
    mer_updates = [None] + model["mer_updates"]
    echo_updates = [None] + model["echo_updates"]
    checked = 0
    for read in log.live:
        if read["error"] or read["clocks"] != SERVED_CLOCKS:
            chk.fail("live read of %s word %d: PSLVERR %d, %d clocks" % (
                SPACES[read["space"]], read["index"], read["error"], read["clocks"]))
            continue
        space = read["space"]
        if space == 1:
            allowed = {0} | {u["profile"][read["index"]] for u in echo_updates[1:]}
        else:
            key = "mer" if space == 0 else "ingress"
            first = min(read["before"], len(mer_updates) - 1)
            allowed = set()
            for number in range(first, min(read["after"] + 1, len(mer_updates) - 1) + 1):
                update = mer_updates[number]
                words = update[key] if update else None
                allowed.add(words[read["index"]] if words and read["index"] < len(words) else 0)
        if read["data"] not in allowed:
            chk.fail("live read of %s word %d at cycle %d is %08x, after %d updates the model "
                     "allows %s" % (SPACES[space], read["index"], read["start"], read["data"],
                                    read["before"], " ".join("%08x" % v for v in sorted(allowed))))
        checked += 1
    events = max(read["after"] for read in log.live)
    print("%d window reads while streaming checked, %d MER events seen" % (checked, events))
    chk.figure("live_reads", len(log.live), "%d")

    # reads of the MER window in the evaluation bound before each event
    close = sum(1 for read in log.live for cycle in log.event_cycles
                if read["space"] == 0 and cycle - EVALUATION_CLOCKS <= read["start"] <= cycle)
    chk.figure("live_reads_near_update", close, "%d")
    if close == 0:
        chk.fail("no MER window read within %d clocks before an update" % EVALUATION_CLOCKS)
    if events < 1:
        chk.fail("no MER event during the live reads")


def check_edges(chk, log):
    if not log.edges:
        chk.fail("no read at a reset edge")
    for edge in log.edges:
        if edge["served"]:
            # every served edge read comes before the first update after its reset
            ok = edge["error"] == 0 and edge["clocks"] == SERVED_CLOCKS and edge["data"] == 0
        else:
            ok = edge["error"] == 1 and edge["data"] == 0 and edge["clocks"] == REFUSED_CLOCKS
        print("read %s: PSLVERR %d, PRDATA %08x, %d clocks" % (edge["when"], edge["error"],
                                                              edge["data"], edge["clocks"]))
        if not ok:
            chk.fail("read %s not %s" % (edge["when"], "served" if edge["served"] else "refused"))


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def case_folder(root, path):
    return path if os.path.isabs(path) else os.path.join(root, path)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True, help="case folder, absolute or from CPD_ROOT")
    parser.add_argument("--label", required=True)
    parser.add_argument("--check", action="append", default=[],
                        choices=["mer", "echo", "ingress", "noflag", "live", "reset",
                                 "fclass", "notch"])
    parser.add_argument("--echo-level-tol-db", type=float, default=1.0)
    parser.add_argument("--echo-delay-tol-samples", type=float, default=0.5,
                        help="half the resolution of a grid that spans the window")
    parser.add_argument("--mer-change-db", type=float, default=0.5,
                        help="largest MER change of a group without the tone")
    parser.add_argument("--weight-change-db", type=float, default=1.0,
                        help="largest median weight change of a group without the tone")
    parser.add_argument("--symbol-mer-change-db", type=float,
                        help="largest MER change of a data symbol outside the tone's group")
    parser.add_argument("--own-drop-db", type=float, default=3.0,
                        help="smallest median weight drop of the tone's group")
    parser.add_argument("--weight-skip", type=int, default=2)
    # An edge pilot leaves near its own value whatever it carries, so its flag may stay off
    parser.add_argument("--tone-flag-optional", action="store_true",
                        help="the tone's own carrier may stay unflagged")
    parser.add_argument("--log", default="out_meas.txt")
    parser.add_argument("--valid-cells", action="store_true",
                        help="take each symbol's MER over the cells of nonzero weight")
    parser.add_argument("--cells", default="out_cells.txt")
    opts = parser.parse_args()

    root = os.environ.get("CPD_ROOT", ".")
    case_dir = case_folder(root, opts.case)
    chk = Checker(opts.label)
    meta = json.load(open(os.path.join(case_dir, "meta.json")))
    case = cases_meas.find_case(meta["name"])
    if not os.path.exists(opts.log):
        print("FAIL %s missing" % opts.log)
        return 1
    log = MeasLog(opts.log)
    if log.unparsed:
        chk.fail("%d lines of %s not parsed, first line %d" % (len(log.unparsed), opts.log,
                                                              log.unparsed[0]))
    if log.settings is None:
        chk.fail("%s has no settings line" % opts.log)
        return 1
    for name, value in cases_meas.settings_of(case).items():
        if log.settings.get(name) != value:
            chk.fail("testbench ran %s %s, the case asks for %d" % (
                name, log.settings.get(name), value))

    model = cases_meas.expected(case_dir, log.settings)
    if not os.path.exists(opts.cells):
        chk.fail("%s missing" % opts.cells)
        return 1
    runs = check_cells.read_runs(opts.cells)
    run = runs[-1]
    window_words = (bt_meas.MER_WINDOW_WORDS, bt_meas.ECHO_WINDOW_WORDS,
                    bt_meas.INGRESS_WINDOW_WORDS)
    final = log.dump("final")
    if final is None:
        chk.fail("no final dump in %s" % opts.log)
        return 1
    for dump in log.dumps:
        chk.dump_shape(dump, window_words)

    checks = opts.check or ["mer"]

    # Nothing clears IRQ_STATUS in a plain run, so its MER and INGRESS bits show
    # whether any update, and any flag, happened.
    if not {"live", "reset"} & set(checks):
        irq_status = final.status.get("IRQ_STATUS", 0)
        wanted = {bit: bool(value) for bit, value in (
            (EVENT_MER, model["mer_updates"]),
            (EVENT_INGRESS, any(u["MER_STAT"] >> 16 for u in model["mer_updates"])))}
        for bit, value in wanted.items():
            if bool((irq_status >> bit) & 1) != value:
                chk.fail("IRQ_STATUS bit %d is %d, model %d" % (bit, (irq_status >> bit) & 1,
                                                               value))
    if "mer" in checks:
        check_mer(chk, final, model, run, meta)
    if "echo" in checks:
        check_echo(chk, final, model, meta, case, opts.echo_level_tol_db,
                   opts.echo_delay_tol_samples)
    if "ingress" in checks:
        twin_dir = os.path.join(os.path.dirname(case_dir), case["meas"]["twin"])
        twin_model = cases_meas.expected(twin_dir, log.settings)
        check_ingress(chk, final, model, twin_model, run, twin_dir, case_dir, meta, case, opts)
    if "noflag" in checks:
        check_no_flags(chk, final, model)
    if "fclass" in checks:
        check_fclass(chk, final, meta)
    if "notch" in checks:
        check_notches(chk, final, meta)
    if "live" in checks:
        check_live(chk, log, model)
    if "reset" in checks:
        check_edges(chk, log)
        first = log.dump("first_run")
        after = log.dump("after_soft_reset")
        if first is None or after is None:
            chk.fail("dumps first_run and after_soft_reset missing")
        else:
            chk.zero_windows(after)
            for space in range(3):
                if first.words[space] != final.words[space]:
                    chk.fail("%s window differs between the run before and after the soft "
                             "reset" % SPACES[space])
            check_mer(chk, first, model, runs[0], meta)

    if chk.errors:
        print("FAIL check_meas: %d errors" % chk.errors)
        return 1
    print("check_meas: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
