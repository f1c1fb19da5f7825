#!/usr/bin/env python3
# =============================================================================
# meas_model.py : measurement unit reference and dump check
# =============================================================================
"""Checks a measurement testbench dump against an independent model.

The bit-true part follows the measurement section of the interface document.
Every MER word is also compared with a floating-point average of the exact
decision error over the same cells, and the pilot error of every group with the
exact distance to the boosted pilot.

Usage: python3 meas_model.py meas_dump.txt [--ingress c,c,...|none] [--echo] [--resets n]

--ingress lists the window carriers that carry the raised noise or the tone,
which must be exactly the flagged ones (none for no flag at all). --echo checks the reported main path, echoes and
spread against the synthetic impulse response of the testbench. --resets gives
the number of resets, each followed by a read of every window.
"""
import math
import sys

KL1 = 3408
SPAN = 3600
MARGIN = 96
SKIP_SYMBOLS = 3
FLAG_WORDS = 128
FLAG_WORDS_USED = (KL1 + 31) // 32
MER_TOLERANCE_DB = {48: 0.05, 8: 0.1}  # by the least number of cells in the group

RECIPROCAL = {2: 12953, 3: 26545, 4: 53405, 5: 106968, 6: 214014}
POINT = {2: 165794, 3: 80899, 4: 40211, 5: 20076, 6: 10034}
PILOT_POINT = 1223339
PILOT_AMPLITUDE = 2048.0 * 7.0 / 3.0
LOG_TABLE = [int(math.floor(256 * math.log2(1 + (f + 0.5) / 256) + 0.5)) for f in range(256)]


def clamp(x, low, high):
    return max(low, min(high, x))


def lg(x):
    m = x.bit_length() - 1
    f = ((x >> (m - 8)) if m >= 8 else (x << (8 - m))) & 255
    return 256 * m + LOG_TABLE[f]


def decibel(level):
    return (level * 19266 + 8192) >> 14


def mer(count, total):
    if count == 0:
        return 0
    if total == 0:
        return 32767
    return clamp(decibel(lg(count) - lg(total) + 6656), -32768, 32767)


def to_u16(x):
    return x & 0xFFFF


def signed(x, bits):
    x &= (1 << bits) - 1
    return x - (1 << bits) if x >> (bits - 1) else x


# -----------------------------------------------------------------------------
# Cell error
# -----------------------------------------------------------------------------
def axis_error(x, h):
    half = 1 << (h - 1)
    u = x * RECIPROCAL[h]
    n = clamp(u >> 24, -half, half - 1)
    e = 256 * x - (2 * n + 1) * POINT[h]
    return clamp((e + 32) >> 6, -4095, 4095)


def energy(i, q, h):
    return axis_error(i, h) ** 2 + axis_error(q, h) ** 2


def pilot_energy(i, q):
    sign = 1 if i >= 0 else -1
    e_i = clamp((256 * i - sign * PILOT_POINT + 32) >> 6, -4095, 4095)
    e_q = clamp((256 * q + 32) >> 6, -4095, 4095)
    return e_i * e_i + e_q * e_q


def exact_error(x, h):
    # distance in output LSBs to the nearest point of the exact constellation
    a = 2048.0 * math.sqrt(3.0 / (2.0 * (4 ** h - 1)))
    half = 1 << (h - 1)
    n = clamp(math.floor(x / (2 * a)), -half, half - 1)
    return x - (2 * n + 1) * a


# -----------------------------------------------------------------------------
# MER periods
# -----------------------------------------------------------------------------
class MerModel:
    def __init__(self, cfg):
        self.group = cfg["group"] if 1 <= cfg["group"] <= 64 else 64
        q = cfg["qam"]
        self.order = 2 if q < 4 else 6 if q > 12 else q >> 1
        self.symbols_per_period = 1 << cfg["avg"]
        self.threshold = 25 * cfg["ing_thr"]
        self.periods = []
        self.erased = 0
        self.weak = 0
        self.reset()

    def reset(self):
        self.state = "wait"
        self.done = 0
        self.skip = 0
        self.current = None

    def symbol(self, preamble, cells, pilots):
        """cells: (span, i, q, weight, erased) data cells, pilots: (span, i, q) pilot cells."""
        if self.state == "skip":
            self.skip -= 1
            if self.skip == 0:
                self.state = "wait"
            return
        if preamble:
            return
        if self.state == "wait":
            self.current = {"sum": [0] * SPAN, "count": [0] * SPAN, "float": [0.0] * SPAN,
                            "big": [False] * SPAN, "carrier_sum": [0] * SPAN,
                            "carrier_count": [0] * SPAN, "pilot_sum": [0] * SPAN,
                            "pilot_count": [0] * SPAN, "pilot_float": [0.0] * SPAN,
                            "pilot_big": [False] * SPAN}
            self.done = 0
        for s, i, q, weight, erased in cells:
            # an erased data cell is not measured, whatever its weight
            if erased:
                self.erased += 1
                continue
            if weight == 0:
                self.weak += 1
            self.current["sum"][s] += energy(i, q, self.order)
            self.current["count"][s] += 1
            ei, eq = exact_error(i, self.order), exact_error(q, self.order)
            self.current["float"][s] += ei * ei + eq * eq
            if abs(ei) > 1023 or abs(eq) > 1023:
                self.current["big"][s] = True
            self.current["carrier_sum"][s] += energy(i, q, self.order)
            self.current["carrier_count"][s] += 1
        for s, i, q in pilots:
            e = pilot_energy(i, q)
            self.current["carrier_sum"][s] += e
            self.current["carrier_count"][s] += 1
            self.current["pilot_sum"][s] += e
            self.current["pilot_count"][s] += 1
            ei = i - math.copysign(PILOT_AMPLITUDE, i if i != 0 else 1)
            self.current["pilot_float"][s] += ei * ei + q * q
            if abs(ei) > 1023 or abs(q) > 1023:
                self.current["pilot_big"][s] = True
        self.done += 1
        if self.done == self.symbols_per_period:
            self.periods.append(self.evaluate(self.current))
            self.state = "skip"
            self.skip = SKIP_SYMBOLS
        else:
            self.state = "run"

    def evaluate(self, acc):
        words = []
        floats = []
        carriers = list(range(KL1))
        groups = [carriers[g:g + self.group] for g in range(0, KL1, self.group)]
        flags = [0] * FLAG_WORDS
        flagged = 0
        pilot_floats = []
        margins = {}
        for members in groups:
            spans = [c + MARGIN for c in members]
            k = sum(acc["count"][s] for s in spans)
            total = sum(acc["sum"][s] for s in spans)
            word = 0 if k == 0 else ((k & 0xFFFF) << 16) | to_u16(mer(k, total))
            words.append(word)
            exact = sum(acc["float"][s] for s in spans)
            big = any(acc["big"][s] for s in spans)
            floats.append(None if k == 0 or exact == 0 or big else
                          10 * math.log10(2048.0 ** 2 * k / exact))
            group_mer = signed(word & 0xFFFF, 16)
            for c, s in zip(members, spans):
                cells = acc["carrier_count"][s]
                if cells and k:
                    margins[c] = group_mer - mer(cells, acc["carrier_sum"][s])
                    if margins[c] > self.threshold:
                        flags[c >> 5] |= 1 << (c & 31)
                        flagged += 1
            pilots = sum(acc["pilot_count"][s] for s in spans)
            pilot_total = sum(acc["pilot_sum"][s] for s in spans)
            pilot_exact = sum(acc["pilot_float"][s] for s in spans)
            pilot_big = any(acc["pilot_big"][s] for s in spans)
            if pilots and pilot_exact and not pilot_big:
                pilot_floats.append((pilots, signed(to_u16(mer(pilots, pilot_total)), 16) / 100.0,
                                     10 * math.log10(2048.0 ** 2 * pilots / pilot_exact)))
        return {"words": words, "floats": floats, "flags": flags, "flagged": flagged,
                "pilot_floats": pilot_floats, "margins": margins}


# -----------------------------------------------------------------------------
# Echo periods
# -----------------------------------------------------------------------------
class EchoModel:
    def __init__(self, cfg):
        self.avg = cfg["echo_avg"]
        self.blocks_per_period = 1 << self.avg
        self.limit = (cfg["echo_thr"] * 21771 + 512) >> 10
        self.bin_width = cfg["bin_width"]
        self.profiles = []
        self.results = []
        self.reset()

    def reset(self):
        self.block = 0
        self.skip_next = False
        self.sums = None

    def add(self, bins, main, exponent):
        if self.skip_next:
            self.skip_next = False
            return
        if self.block == 0:
            self.mains = set()
            self.reference = exponent
        self.mains.add(main)
        delta = exponent - self.reference
        powers = []
        for i, q in bins:
            p = (i * i + q * q) >> 4
            p = min(2 ** 32 - 1, p << (2 * delta)) if delta >= 0 else p >> (-2 * delta)
            powers.append(p)
        if self.block == 0:
            self.sums = powers
        else:
            self.sums = [a + b for a, b in zip(self.sums, powers)]
        if self.block == self.blocks_per_period - 1:
            profile = [s >> self.avg for s in self.sums]
            self.profiles.append(profile)
            result = self.evaluate(profile, self.reference)
            result["mains"] = self.mains
            self.results.append(result)
            self.block = 0
            self.skip_next = True
        else:
            self.block += 1

    def evaluate(self, p, exponent):
        m = 0
        for b in range(1024):
            if p[b] > p[m]:
                m = b
        main_plain = decibel(lg(p[m])) if p[m] else 0
        main_level = (main_plain + 602 * exponent) & 0xFFFF if p[m] else 0
        earliest = latest = 0
        peaks = []
        for b in range(1024):
            d = ((b - m + 512) % 1024) - 512
            if p[b] >= 1 and lg(p[b]) + self.limit >= lg(p[m]):
                earliest = min(earliest, d)
                latest = max(latest, d)
            before = p[b - 1] if b > 0 else 0
            after = p[b + 1] if b < 1023 else 0
            if b != m and p[b] > before and p[b] >= after:
                peaks.append((p[b], b, d))
        peaks.sort(key=lambda t: (-t[0], t[1]))
        echoes = []
        for k in range(3):
            if k < len(peaks):
                power, b, d = peaks[k]
                level = to_u16(decibel(lg(power)) - main_plain)
                echoes.append((level << 16) | (1 << 15) | (d & 0x3FF))
            else:
                echoes.append(0)
        spread = min(4095, ((latest - earliest) * self.bin_width + 128) >> 8)
        return {"main": m, "level": main_level, "echoes": echoes, "spread": spread}


# -----------------------------------------------------------------------------
# Dump check
# -----------------------------------------------------------------------------
ECHO_NOMINAL = [(37, -13.06), (-12, -17.50), (150, -27.04)]
ECHO_LEVEL_TOLERANCE_DB = 1.5


def build_models(lines):
    """First pass: the model runs over the whole stimulus, so a read during an
    update can be compared with the update that is still in progress."""
    mer_model = echo_model = None
    symbol = None
    block = None
    block_main = 0
    block_exponent = 0
    bases = []
    problems = []

    def finish_symbol():
        nonlocal symbol
        if symbol is not None:
            mer_model.symbol(symbol[0], symbol[1], symbol[2])
            symbol = None

    def finish_block():
        nonlocal block
        if block is not None:
            if len(block) != 1024:
                problems.append("block of %d bins" % len(block))
            else:
                echo_model.add(block, block_main, block_exponent)
            block = None

    for f in lines:
        tag = f[0]
        if tag == "CFG":
            cfg = dict(group=int(f[1]), qam=int(f[2]), avg=int(f[3]), ing_thr=int(f[4]),
                       echo_avg=int(f[5]), echo_thr=int(f[6]), bin_width=int(f[7]))
            mer_model = MerModel(cfg)
            echo_model = EchoModel(cfg)
        elif tag == "RESET":
            symbol = None
            block = None
            mer_model.reset()
            echo_model.reset()
            bases.append((len(mer_model.periods), len(echo_model.profiles)))
        elif tag == "SYM":
            finish_symbol()
            symbol = (int(f[1]), [], [])
        elif tag == "C":
            symbol[1].append(tuple(int(x) for x in f[1:6]))
        elif tag == "P":
            symbol[2].append((int(f[1]), int(f[2]), int(f[3])))
        elif tag == "END":
            finish_symbol()
        elif tag == "BLK":
            finish_block()
            block = []
            block_main = int(f[1])
            block_exponent = int(f[2])
        elif tag == "BABORT":
            block = None
        elif tag == "B":
            block.append((int(f[1]), int(f[2])))
        elif tag == "BEND":
            finish_block()
    return mer_model, echo_model, bases, problems


def main(path, ingress=None, echo=False, resets=None):
    errors = []
    lines = [raw.split() for raw in open(path) if raw.split()]
    mer_model, echo_model, bases, problems = build_models(lines)
    mer_base = echo_base = 0
    reset_count = 0
    first_reads = []
    window_reads = 0
    updating_reads = 0
    float_worst = {48: 0.0, 8: 0.0}
    float_checked = 0
    status_checked = 0
    echo_checked = 0
    segment_echo = 0

    def fail(msg):
        if len(errors) < 20:
            print("FAIL", msg)
        errors.append(msg)

    for msg in problems:
        fail(msg)

    def mer_expect(index, space, addr):
        if index == 0:
            return 0
        period = mer_model.periods[mer_base + index - 1]
        if space == 0:
            return period["words"][addr] if addr < len(period["words"]) else 0
        return period["flags"][addr] if addr < FLAG_WORDS_USED else 0

    def echo_expect(index, addr):
        if index == 0:
            return 0
        return echo_model.profiles[echo_base + index - 1][addr]

    # Highest MER period seen by the window reads and status of each run
    seen_periods = [0]

    for f in lines:
        tag = f[0]
        if tag == "RESET":
            mer_base, echo_base = bases[reset_count]
            segment_echo = 0
            reset_count += 1
            first_reads.append(0)
            seen_periods.append(0)
        elif tag == "W":
            # W space addr data count updating
            space, addr, data, count, updating = (int(f[1]), int(f[2]), int(f[3], 16),
                                                   int(f[4]), int(f[5]))
            window_reads += 1
            if space != 1:
                seen_periods[-1] = max(seen_periods[-1], count)
            if first_reads and first_reads[-1] < 3:
                first_reads[-1] += 1
                if data != 0:
                    fail("read 0x%08x in the first clocks after a reset" % data)
            if space == 1:
                allowed = {echo_expect(count, addr)}
                if updating and len(echo_model.profiles) > echo_base + count:
                    allowed.add(echo_expect(count + 1, addr))
            else:
                allowed = {mer_expect(count, space, addr)}
                if updating and len(mer_model.periods) > mer_base + count:
                    allowed.add(mer_expect(count + 1, space, addr))
            if updating:
                updating_reads += 1
            if data not in allowed:
                fail("window %d word %d read 0x%08x, expected %s (period %d, updating %d)" % (
                    space, addr, data, " or ".join("0x%08x" % a for a in sorted(allowed)), count,
                    updating))
        elif tag == "MSTAT":
            # MSTAT periods ingress_count ingress_any ingress_event
            periods, count, anyflag, event = (int(x) for x in f[1:5])
            status_checked += 1
            seen_periods[-1] = max(seen_periods[-1], periods)
            if periods == 0 or len(mer_model.periods) < mer_base + periods:
                fail("MER status for period %d that the model has not seen" % periods)
                continue
            period = mer_model.periods[mer_base + periods - 1]
            if count != period["flagged"] or anyflag != (period["flagged"] > 0) \
                    or event != (period["flagged"] > 0):
                fail("period %d ingress count %d any %d event %d, expected %d" % (
                    periods, count, anyflag, event, period["flagged"]))
        elif tag == "ESTAT":
            # ESTAT updates main level echo0 echo1 echo2 spread
            updates = int(f[1])
            main_bin, level = int(f[2]), int(f[3])
            echoes = [int(x, 16) for x in f[4:7]]
            spread = int(f[7])
            echo_checked += 1
            segment_echo += 1
            index = echo_base + updates - 1
            if updates == 0 or len(echo_model.results) <= index:
                fail("echo status for update %d that the model has not seen" % updates)
                continue
            r = echo_model.results[index]
            got = (main_bin, level, echoes, spread)
            want = (r["main"], r["level"], r["echoes"], r["spread"])
            if got != want:
                fail("echo update %d: main %d level %d echoes %s spread %d, expected main %d "
                     "level %d echoes %s spread %d" % (updates, main_bin, level,
                                                       [hex(e) for e in echoes], spread,
                                                       r["main"], r["level"],
                                                       [hex(e) for e in r["echoes"]],
                                                       r["spread"]))
        elif tag == "FAILTB":
            fail(" ".join(f[1:]))

    # Every period the model completed must have reached the windows or the status
    run_starts = [0] + [base[0] for base in bases]
    for run, seen in enumerate(seen_periods):
        end = run_starts[run + 1] if run + 1 < len(run_starts) else len(mer_model.periods)
        expected = end - run_starts[run]
        # A reset during the last evaluation of a run discards that period
        cut = run + 1 < len(seen_periods)
        if seen != expected and not (cut and seen == expected - 1):
            fail("run %d: the design reported %d MER periods, the model completed %d" % (
                run, seen, expected))

    # The stimulus ends long after the echo evaluation bound, so every echo period that
    # the model completes after the last reset must have raised its update in the design.
    if segment_echo != len(echo_model.results) - echo_base:
        fail("%d echo updates after the last reset, the model completes %d periods" % (
            segment_echo, len(echo_model.results) - echo_base))

    # MER words against the floating-point average, by the number of cells in the group
    for period in mer_model.periods:
        for word, exact in zip(period["words"], period["floats"]):
            cells = word >> 16
            if exact is None or cells < 8:
                continue
            got = signed(word & 0xFFFF, 16) / 100.0
            bucket = 48 if cells >= 48 else 8
            float_worst[bucket] = max(float_worst[bucket], abs(got - exact))
            float_checked += 1
    for bucket, tolerance in MER_TOLERANCE_DB.items():
        if float_worst[bucket] > tolerance:
            fail("MER words of groups with %d or more cells differ from the floating-point "
                 "average by up to %.4f dB" % (bucket, float_worst[bucket]))

    # Pilot error of every group against the exact distance to the boosted pilot
    pilot_worst = {48: 0.0, 8: 0.0}
    pilot_checked = 0
    for period in mer_model.periods:
        for cells, got, exact in period["pilot_floats"]:
            if cells < 8:
                continue
            bucket = 48 if cells >= 48 else 8
            pilot_worst[bucket] = max(pilot_worst[bucket], abs(got - exact))
            pilot_checked += 1
    for bucket, tolerance in MER_TOLERANCE_DB.items():
        if pilot_worst[bucket] > tolerance:
            fail("pilot error of groups with %d or more pilots differs from the floating-point "
                 "average by up to %.4f dB" % (bucket, pilot_worst[bucket]))

    if ingress is not None:
        want = 0
        for c in ingress:
            want |= 1 << c
        for n, period in enumerate(mer_model.periods):
            got = 0
            for w, bits in enumerate(period["flags"]):
                got |= bits << (32 * w)
            if got != want:
                fail("period %d flags carriers %s, expected %s" % (
                    n + 1, [c for c in range(KL1) if got >> c & 1], ingress))
        if not mer_model.periods:
            fail("no MER period completed")
        # distance of the carrier levels from the threshold, in dB
        flagged_least = min((m for p in mer_model.periods for c, m in p["margins"].items()
                             if c in ingress), default=None)
        others_most = max((m for p in mer_model.periods for c, m in p["margins"].items()
                           if c not in ingress), default=None)
        if flagged_least is not None:
            print("FIGURE meas_ingress_least_margin_flagged_db %.2f" % (flagged_least / 100.0))
        if others_most is not None:
            print("FIGURE meas_ingress_most_margin_others_db %.2f" % (others_most / 100.0))

    if echo:
        checked = 0
        for n, r in enumerate(echo_model.results):
            if len(r["mains"]) != 1:
                continue
            checked += 1
            if r["main"] != next(iter(r["mains"])):
                fail("echo period %d main path %d, expected %d" % (n + 1, r["main"],
                                                                   next(iter(r["mains"]))))
            for k, (delay, level) in enumerate(ECHO_NOMINAL):
                word = r["echoes"][k]
                got_delay = signed(word & 0x3FF, 10)
                got_level = signed(word >> 16, 16) / 100.0
                if not word >> 15 & 1 or got_delay != delay \
                        or abs(got_level - level) > ECHO_LEVEL_TOLERANCE_DB:
                    fail("echo period %d echo %d delay %d level %.2f, expected %d and %.2f dB" % (
                        n + 1, k, got_delay, got_level, delay, level))
            want_spread = ((37 + 12) * echo_model.bin_width + 128) >> 8
            if r["spread"] != want_spread:
                fail("echo period %d spread %d, expected %d" % (n + 1, r["spread"], want_spread))
        print("FIGURE meas_echo_periods_against_synthetic %d" % checked)
        if checked == 0:
            fail("no echo period with one main path")

    if mer_model.periods and (mer_model.erased == 0 or mer_model.weak == 0):
        fail("measured symbols held %d erased data cells and %d other cells of weight 0, "
             "expected some of each" % (mer_model.erased, mer_model.weak))

    if resets is not None:
        if reset_count != resets or any(n != 3 for n in first_reads):
            fail("%d resets with first reads %s, expected %d" % (reset_count, first_reads, resets))

    print("FIGURE meas_echo_streams_abandoned %d" % sum(1 for f in lines if f[0] == "BABORT"))
    print("FIGURE meas_mer_periods %d" % len(mer_model.periods))
    print("FIGURE meas_mer_erased_cells_measured_symbols %d" % mer_model.erased)
    print("FIGURE meas_mer_weight0_cells_measured %d" % mer_model.weak)
    print("FIGURE meas_mer_words_against_float %d" % float_checked)
    print("FIGURE meas_mer_worst_error_db_48_cells %.4f" % float_worst[48])
    print("FIGURE meas_mer_worst_error_db_8_to_47_cells %.4f" % float_worst[8])
    print("FIGURE meas_pilot_groups_against_float %d" % pilot_checked)
    print("FIGURE meas_pilot_worst_error_db_48_pilots %.4f" % pilot_worst[48])
    print("FIGURE meas_pilot_worst_error_db_8_to_47_pilots %.4f" % pilot_worst[8])
    print("FIGURE meas_window_reads %d" % window_reads)
    print("FIGURE meas_window_reads_during_update %d" % updating_reads)
    print("FIGURE meas_mer_status_checks %d" % status_checked)
    print("FIGURE meas_echo_updates_checked %d" % echo_checked)
    if mer_model.periods:
        flagged = [p["flagged"] for p in mer_model.periods]
        print("FIGURE meas_ingress_flagged_per_period %s" % ",".join(str(x) for x in flagged))
    if errors:
        print("%d mismatches" % len(errors))
        return 1
    print("CHECK PASS")
    return 0


if __name__ == "__main__":
    import argparse
    parser = argparse.ArgumentParser()
    parser.add_argument("dump")
    parser.add_argument("--ingress")
    parser.add_argument("--echo", action="store_true")
    parser.add_argument("--resets", type=int)
    opts = parser.parse_args()
    if opts.ingress is None:
        carriers = None
    elif opts.ingress == "none":
        carriers = []
    else:
        carriers = [int(c) for c in opts.ingress.split(",")]
    sys.exit(main(opts.dump, carriers, opts.echo, opts.resets))
