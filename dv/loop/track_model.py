#!/usr/bin/env python3
# =============================================================================
# track_model.py : bit-true carrier and clock loop model, dump checker
# =============================================================================
"""Bit-true model of the phase slope, carrier loop, clock
loop, slips and posts, written from the tracking loop's datapath section. It
replays the events that the testbench logged and compares every post, slip
and loop update with the design's.

Usage: python3 track_model.py track_dump.txt [--expect NAME=LO:HI ...]
"""
import argparse
import math
import sys

from loop_model import (CP_SLOTS, REJECT_RATIO, arctangent, changes_apart, coarse_sums,
                        ramp_free_cpe, rotate, saturate)

PHASE = 1 << 16
SPAN_HALF = 1800
SLIP_UNIT = 27264
SLIP_THRESHOLD = 20448
CLOCK_ERROR_BOUND = 6816
CLOCK_RATE_BOUND = 852
LOCK_COUNT = 4
FAST_CLOCK = {(0, 0): 1212, (0, 1): 1221, (1, 0): 1616, (1, 1): 1628}
START_GAIN = {(0, 0): 32264, (0, 1): 32514, (1, 0): 24198, (1, 1): 24385}
POSITION_GAIN = {0: 5041041, 1: 6721389}
WALK_MAX = 8
HALF_SAMPLE = SLIP_UNIT // 2
JUMP_LIMIT = 852
ROUND_MAX = 4
EARLY_START_LIMIT = 4096
SETTLE_STEP = 128


# -----------------------------------------------------------------------------
# Arithmetic helpers
# -----------------------------------------------------------------------------
def wrap(value, bits):
    value %= 1 << bits
    return value - (1 << bits) if value >= 1 << (bits - 1) else value


SLOPE_TURNS = [0]


def slope_delay(slope, coarse_a, coarse_b):
    """Starting delay -u, the slope moved by a whole turn towards the coarse timing."""
    gap = slope * coarse_b - 4 * coarse_a * SLIP_UNIT
    if gap > (coarse_b << 15):
        slope -= 1 << 16
        SLOPE_TURNS[0] += 1
    elif gap < -(coarse_b << 15):
        slope += 1 << 16
        SLOPE_TURNS[0] += 1
    return -slope


def ramp_phase(woff, span):
    return -16 * ((woff * (span - SPAN_HALF)) % 4096)


# -----------------------------------------------------------------------------
# Measurements of one pass
# -----------------------------------------------------------------------------
def pilot_drift(stored, keep, frame_pilots):
    """Pilot drift against the frame pilots, or None when a half has no used slot. A beat
    pairs with the lowest neighbouring frame slot kept with its span index."""
    sums = {True: [0, 0], False: [0, 0]}
    used = {True: False, False: False}
    for slot, (low, values, _, span) in enumerate(stored):
        partners = [near for near in (slot - 1, slot, slot + 1)
                    if 0 <= near < len(frame_pilots) and frame_pilots[near][1]
                    and frame_pilots[near][2] == span]
        if not keep[slot] or not partners:
            continue
        (x_f, y_f), (x_q, y_q) = values[1], frame_pilots[partners[0]][0]
        sums[low][0] += (x_f * x_q + y_f * y_q) >> 17
        sums[low][1] += (y_f * x_q - x_f * y_q) >> 17
        used[low] = True
    if not (used[True] and used[False]):
        return None
    return wrap(arctangent(*sums[True]) - arctangent(*sums[False]), 16)


def measure(beats, woff=0, frame_woff=0, frame_pilots=(), previous=None, state=None):
    """CPE, raw slope, slope validity, coarse sums, framed slope, pilot drift and the
    pass's own frame pilots of (span, i, q, sign) beats. previous holds the received
    (i, q, sign, span) beats of the unit's previous pass for the consistency test, and
    state receives those of this pass."""
    stored = []
    framed_beats = []
    for span, i, q, sign in beats[:CP_SLOTS]:
        values = [(i, q), rotate(i, q, ramp_phase(woff - frame_woff, span))]
        framed_beats.append(values[1] + (sign, span))
        if sign:
            values = [(-v_i, -v_q) for v_i, v_q in values]
        stored.append((span < SPAN_HALF, values, i * i + q * q, span))
    count = len(stored)
    total = sum(entry[2] for entry in stored)
    sums = {(kind, low): [0, 0] for kind in range(2) for low in (True, False)}
    kept = {True: False, False: False}
    keep = []
    kept_framed = []
    received = [(i, q, sign, span) for span, i, q, sign in beats[:CP_SLOTS]]
    apart = changes_apart(received, previous)
    if state is not None:
        state[:] = received
    for slot, ((low, values, power, _), framed) in enumerate(zip(stored, framed_beats)):
        keep.append((count + REJECT_RATIO - 1) * power <= REJECT_RATIO * total)
        if keep[-1] and slot not in apart:
            kept_framed.append(framed)
        if keep[-1]:
            for kind, (v_i, v_q) in enumerate(values):
                sums[kind, low][0] += v_i
                sums[kind, low][1] += v_q
            kept[low] = True
    slope = wrap(arctangent(*sums[0, False]) - arctangent(*sums[0, True]), 16)
    frame_slope = wrap(arctangent(*sums[1, False]) - arctangent(*sums[1, True]), 16)
    coarse_a, coarse_b = coarse_sums([(i, q, sign, span) for span, i, q, sign in beats[:CP_SLOTS]],
                                     keep)
    whole = ramp_free_cpe(kept_framed, frame_slope, kept[True] and kept[False], coarse_a,
                          coarse_b, woff - frame_woff)
    drift = pilot_drift(stored, keep, frame_pilots)
    pilots = [(entry[1][0], kept_slot, entry[3]) for entry, kept_slot in zip(stored, keep)]
    return (whole, slope, kept[True] and kept[False], coarse_a, coarse_b, frame_slope, drift,
            pilots)


# -----------------------------------------------------------------------------
# Loop state
# -----------------------------------------------------------------------------
class Track:
    def __init__(self, cfg):
        self.cfg = cfg
        self.reset()

    def reset(self):
        self.posts, self.slips, self.tracks = [], [], []
        self.restart()

    def restart(self):
        self.framed_seen = False
        self.last_seq = self.last_next = 0
        self.last_gi128 = 0
        self.frac_word = self.int_word = 0
        self.loop_word = self.loop_step = 0
        self.have_reference = self.clock_reference = False
        self.theta = self.tau = 0
        self.previous_cpe = self.previous_seq = self.previous_slope = 0
        self.previous_woff = 0
        self.slope_seq = 0
        self.clock_fast = False
        self.fast_clock_seq = None
        self.settle_holds = False
        self.slip_offset = self.zero = 0
        self.pull_in = False
        self.window_error = 0
        self.walk_seq, self.walk_dir = None, 0
        self.clear_steps()
        self.carrier_integral = self.clock_integral = 0
        self.carrier_lock = self.clock_lock = False
        self.counts = {"carrier": [0, 0], "clock": [0, 0]}
        self.first_lock = {}
        self.meas = None
        self.frame_pilots = []

    def clear_steps(self):
        self.records = []
        self.jump_second = False
        self.settle_pending = self.settle_seen = False
        self.started = False
        self.start_seq = None
        self.start_step = 0
        self.settled = False
        self.jump_value = 0

    def lsb(self):
        return 1536 if self.cfg["bw6"] else 2048

    def post(self, index):
        word = wrap(self.frac_word + self.int_word + self.loop_word, 24)
        self.posts.append((index % (1 << 32), word, self.loop_step, self.jump_value))

    def report(self, framed, seq, index, nxt, gi128, frac):
        if not framed:
            return
        first = not self.framed_seen
        self.framed_seen = True
        self.last_seq, self.last_next, self.last_gi128 = seq, nxt, gi128
        if first:
            self.frac_word = -((frac * self.lsb() + (1 << 15)) >> 16)
            self.post(index)

    def integer(self, cfo):
        self.int_word = -cfo * self.lsb()
        if self.framed_seen:
            self.post(self.last_next)

    def decision(self, seq, preamble, loops_open):
        found = self.framed_seen and self.last_seq == (seq + 1) % PHASE
        closed = not loops_open
        if not closed:
            self.have_reference = self.clock_reference = False
            self.theta = self.tau = self.slip_offset = self.window_error = self.zero = 0
            self.pull_in = False
            self.walk_seq, self.walk_dir = None, 0
            self.clock_fast = False
            self.fast_clock_seq = None
            self.clear_steps()
        self.jump_value = 0
        update = (closed and not preamble and self.meas is not None
                  and self.meas[0] == seq)
        slip = None
        if update:
            (_, cpe, slope, slope_ok, coarse_a, coarse_b, frame_slope, drift, pilots,
             woff) = self.meas
            pending = self.walk_dir if self.walk_seq == (seq - 1) % PHASE else 0
            inside = abs(4 * coarse_a) <= coarse_b and (pending == 0 or slope_ok)
            if not self.have_reference and not inside:
                window_late = 2 * (4 * coarse_a + pending * coarse_b)
                count = 0
                for k in range(WALK_MAX):
                    count += window_late < -(2 * k + 1) * coarse_b
                    count -= window_late > (2 * k + 1) * coarse_b
                self.walk_seq, self.walk_dir = seq, count
                if count:
                    slip = count
                if slope_ok:
                    self.previous_slope, self.previous_woff = slope, woff
                    self.slope_seq = seq
            elif not self.have_reference:
                self.have_reference = True
                self.clock_reference = slope_ok
                self.theta = self.window_error = 0
                self.slip_offset = SLIP_UNIT * pending
                self.tau = slope_delay(slope, coarse_a, coarse_b) if slope_ok else 0
                self.zero = 0
                self.pull_in = slope_ok
                self.previous_cpe, self.previous_seq = cpe, seq
                self.clock_fast, self.fast_clock_seq = slope_ok, None
                self.clear_steps()
                if slope_ok:
                    self.previous_slope, self.previous_woff = slope, woff
                    self.slope_seq = seq
            else:
                slip = self.adjust(seq, cpe, slope, frame_slope, slope_ok, woff, coarse_a,
                                   coarse_b, drift)
        if update and self.meas[3]:
            self.frame_pilots = self.meas[8]
        if found:
            self.post(self.last_next)
        if slip is not None:
            self.slips.append(slip)

    def adjust(self, seq, cpe, slope, frame_slope, slope_ok, woff, coarse_a, coarse_b, drift):
        cfg = self.cfg
        centre = cfg["window_start"] + 1704
        expected = (-(centre << (9 if self.last_gi128 else 10))) % PHASE
        step_total = ((seq - self.previous_seq) % PHASE) * expected % PHASE
        phase_step = wrap(cpe - self.previous_cpe - step_total, 16)
        single = (seq - self.previous_seq) % PHASE == 1
        slope_rate = wrap(self.previous_slope - frame_slope, 16)
        rate = slope_rate if drift is None else drift
        slip_gain = wrap(slope - frame_slope - SLIP_UNIT * (woff - self.previous_woff), 16)

        clock_update = slope_ok and self.clock_reference
        due = [r for r in self.records if (seq - r[0]) % PHASE < PHASE // 2]
        taken = clock_update and bool(due)
        if taken:
            rate += sum(r[1] for r in due)
            slope_rate += sum(r[1] for r in due)
            self.records = [r for r in self.records if r not in due]
        distance = None if self.fast_clock_seq is None else (seq - self.fast_clock_seq) % PHASE
        hold = distance is not None and (self.slope_seq - self.fast_clock_seq) % PHASE < 2
        fast_clock = (clock_update and self.clock_fast
                      and (seq - self.slope_seq) % PHASE == 1)
        settle = (clock_update and self.settle_pending and distance is not None
                  and 3 <= distance < PHASE // 2 and (seq - self.slope_seq) % PHASE == 1)
        jump = (clock_update and not fast_clock and not hold and not settle
                and (self.jump_second or (self.clock_lock and abs(rate) > JUMP_LIMIT)))
        if clock_update:
            self.jump_second = jump and not self.jump_second
        if fast_clock:
            self.clock_fast, self.fast_clock_seq = False, seq
            self.settle_pending = True
            self.settle_holds = False
            self.fast_rate = rate
        pull_in = clock_update and (self.pull_in or hold) and not settle
        if settle:
            self.settle_rate = rate
            self.settle_pending = False
            self.pull_in = False
            self.fast_clock_seq = seq
            self.settle_holds = True
        if slope_ok and not self.clock_reference:
            self.clock_reference = True
            self.clock_fast = True
            self.tau = slope_delay(slope, coarse_a, coarse_b)
            self.pull_in = True
        if clock_update:
            self.tau = saturate(self.tau + slope_rate - slip_gain, 24)
        self.previous_cpe, self.previous_seq = cpe, seq
        if slope_ok:
            self.previous_slope, self.previous_woff = slope, woff
            self.slope_seq = seq

        slip = None
        if clock_update and (settle or fast_clock):
            position = self.tau - self.slip_offset
            target = position - self.zero + 2 * rate
            count = sum((target > (2 * k + 1) * HALF_SAMPLE) - (target < -(2 * k + 1) * HALF_SAMPLE)
                        for k in range(ROUND_MAX))
            self.slip_offset += count * SLIP_UNIT
            if settle:
                self.zero = target - count * SLIP_UNIT
                self.window_error = 0
            else:
                self.window_error = position - self.zero - count * SLIP_UNIT
            if count:
                slip = count
        elif clock_update and jump:
            error = self.tau - self.slip_offset - self.zero
            self.slip_offset = self.tau - self.zero
            self.window_error = 0
            self.records.append(((seq + 2) % PHASE, error))
            self.jump_value = (error * POSITION_GAIN[cfg["bw6"]] + (1 << 7)) >> 8
        elif clock_update and hold:
            # the settling slip moves the raw slope by slip_gain more than the unit in zero
            if self.settle_holds:
                self.zero -= slip_gain
            self.window_error = self.tau - self.slip_offset - self.zero
        elif clock_update:
            error = self.tau - self.slip_offset - self.zero
            if error > SLIP_THRESHOLD:
                self.slip_offset += SLIP_UNIT
                error -= SLIP_UNIT
                slip = 1
            elif error < -SLIP_THRESHOLD:
                self.slip_offset -= SLIP_UNIT
                error += SLIP_UNIT
                slip = -1
            self.window_error = error

        # carrier loop: two start updates, holds around starts and position steps
        held = jump or taken
        start_hold = (self.started and 1 <= (seq - self.start_seq) % PHASE <= 2)
        early = (fast_clock and single and not self.started and abs(rate) <= EARLY_START_LIMIT
                 and abs(phase_step) <= EARLY_START_LIMIT)
        if settle:
            self.settle_seen = True
        settled = self.settle_seen and not self.started and single and not held

        # pull-in flag, and a restart on a large step before it
        free = self.started and not held and not start_hold
        small = abs(phase_step) <= SETTLE_STEP
        restart = free and not self.settled and single and not small
        confirmed = (self.started and not held and (seq - self.start_seq) % PHASE == 1
                     and abs(phase_step - self.start_step) <= SETTLE_STEP)
        if not self.settled and single and self.settle_seen and ((free and small) or confirmed):
            self.settled = True
            self.settled_at = getattr(self, "settled_at", None) or seq
        if early or settled or restart:
            self.started = True
            self.start_seq = seq
            self.start_step = phase_step
            self.restarts = getattr(self, "restarts", 0) + restart
            self.theta = 0
            self.carrier_integral = saturate(
                self.carrier_integral
                + ((phase_step * START_GAIN[(cfg["bw6"], self.last_gi128)]) >> 4), 40)
            self.loop_word = saturate(self.carrier_integral, 40) >> 16
        elif self.started and not held and not start_hold:
            self.theta = saturate(self.theta + phase_step, 20)
            self.carrier_integral = saturate(
                self.carrier_integral + ((self.theta << 16) >> cfg["cl_ki"]), 40)
            self.loop_word = saturate(
                self.carrier_integral + ((self.theta << 13) >> cfg["cl_kp"]), 40) >> 16

        if clock_update:
            if hold or jump:
                increment = 0
            elif fast_clock or settle:
                increment = (rate * FAST_CLOCK[(cfg["bw6"], self.last_gi128)]) >> 8
            elif pull_in and self.clock_fast:
                increment = 0
            elif pull_in:
                increment = (rate << 12) >> cfg["sl_ki"]
            else:
                increment = ((rate << 12) + (self.window_error << 9)) >> cfg["sl_ki"]
            self.clock_integral = saturate(self.clock_integral + increment, 28)
            proportional = 0 if pull_in else (self.window_error << 4) >> cfg["sl_kp"]
            self.loop_step = saturate(self.clock_integral + proportional, 28)

        locked_before = self.carrier_lock
        if locked_before:
            self.cpe_step_peak = max(getattr(self, "cpe_step_peak", 0), abs(phase_step))
        self.judge("carrier", self.started and abs(self.theta) <= cfg["lock"])
        self.judge("clock", clock_update and abs(self.window_error) <= CLOCK_ERROR_BOUND
                   and abs(rate) <= CLOCK_RATE_BOUND)
        for name in ("carrier", "clock"):
            if getattr(self, name + "_lock") and name not in self.first_lock:
                self.first_lock[name] = seq
        self.tracks.append((seq, self.theta, self.window_error, locked_before, int(self.settled)))
        self.step_peak = max(getattr(self, "step_peak", 0), abs(self.loop_step))
        if jump:
            self.steps_made = getattr(self, "steps_made", 0) + 1
            self.jumps_made = getattr(self, "jumps_made", 0) + 1
        return slip

    def judge(self, name, inside):
        count = self.counts[name]
        flag = name + "_lock"
        if inside:
            count[1] = 0
            if count[0] == LOCK_COUNT - 1:
                setattr(self, flag, True)
            else:
                count[0] += 1
        else:
            count[0] = 0
            if count[1] == LOCK_COUNT - 1:
                setattr(self, flag, False)
            else:
                count[1] += 1


# -----------------------------------------------------------------------------
# Dump replay
# -----------------------------------------------------------------------------
def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("dump")
    ap.add_argument("--expect", action="append", default=[],
                    help="figure NAME must lie in LO:HI")
    opts = ap.parse_args()

    track = None
    woff_entries = [0, 0, 0, 0]
    design = {"posts": [], "slips": [], "tracks": [], "coarse": []}
    coarse = []
    plant_delay, coarse_error = {}, []
    figures = {}
    beats = []
    held_span = None
    pass_seq = pass_woff = pass_frame = 0
    cpe_previous = None
    last_pass = None                     # (seq, beats) of the last pass, until a preamble release
    for line in open(opts.dump):
        fields = line.split()
        if not fields:
            continue
        tag, values = fields[0], fields[1:]
        if tag == "cfg":
            names = ["window_start", "bw6", "cl_kp", "cl_ki", "sl_kp", "sl_ki", "lock"]
            track = Track(dict(zip(names, [int(v) for v in values])))
        elif tag == "reset":
            track.restart()
            woff_entries = [0, 0, 0, 0]
            plant_delay = {}
            cpe_previous = last_pass = None
        elif tag == "report":
            framed, seq, index, nxt, woff, gi128, frac = [int(v) for v in values]
            if framed:
                woff_entries[seq % 4] = woff
            track.report(framed, seq, index, nxt, gi128, frac)
        elif tag == "first":
            if last_pass is not None:
                cpe_previous = last_pass[1]
            pass_seq = int(values[0])
            pass_woff, pass_frame = woff_entries[pass_seq % 4], track.previous_woff
            beats = []
        elif tag == "held":
            held_span = int(values[1]) if int(values[0]) else None
        elif tag == "beat":
            beats.append(tuple(int(v) for v in values))
        elif tag == "last":
            # the held carrier's beat is not stored unless it opens or closes the pass
            beats = [beat for n, beat in enumerate(beats)
                     if beat[0] != held_span or n in (0, len(beats) - 1)]
            state = []
            track.meas = (pass_seq,) + measure(beats, pass_woff, pass_frame,
                                               track.frame_pilots, cpe_previous,
                                               state) + (pass_woff,)
            last_pass = (pass_seq, state)
            coarse.append(track.meas[4:6])
            if track.meas[5] and pass_seq in plant_delay:
                late = woff_entries[pass_seq % 4] - plant_delay[pass_seq]
                coarse_error.append((pass_seq, 4.0 * track.meas[4] / track.meas[5] - late))
        elif tag == "int":
            track.integer(int(values[0]))
        elif tag == "decision":
            if int(values[1]) and last_pass is not None and last_pass[0] == int(values[0]):
                last_pass = None
            track.decision(*[int(v) for v in values])
            if int(values[1]):
                coarse_error = [e for e in coarse_error if e[0] != int(values[0])]
        elif tag == "post":
            design["posts"].append(tuple(int(v) for v in values))
        elif tag == "slip":
            late, count = int(values[0]), int(values[1])
            design["slips"].append(count if late else -count)
        elif tag == "plant":
            plant_delay[int(values[0])] = float(values[1])
        elif tag == "coarse":
            design["coarse"].append(tuple(int(v) for v in values))
        elif tag == "track":
            design["tracks"].append(tuple(int(v) for v in values))
        elif tag == "figure":
            figures[values[0]] = float(values[1])

    failed = track is None
    model = {"posts": track.posts, "slips": track.slips,
             "tracks": [t[:3] + t[4:] for t in track.tracks], "coarse": coarse} if track else {}
    for key in ("posts", "slips", "tracks", "coarse"):
        got, want = design[key], model.get(key, [])
        bad = [n for n in range(max(len(got), len(want)))
               if n >= len(got) or n >= len(want) or got[n] != want[n]]
        print("%s: design %d, model %d, mismatches %d" % (key, len(got), len(want), len(bad)))
        for n in bad[:5]:
            print("FAIL %s %d: design %s, model %s" % (
                key, n, got[n] if n < len(got) else "-", want[n] if n < len(want) else "-"))
        failed |= bool(bad)

    if coarse_error:
        figures["loop_coarse_error_peak"] = max(abs(e[1]) for e in coarse_error)
    if track and track.tracks:
        last = track.tracks[-1]
        figures.setdefault("loop_final_theta", last[1])
        figures.setdefault("loop_final_timing_error", last[2])
        figures["loop_final_step_corr"] = track.loop_step
        figures["loop_slips_late"] = sum(n for n in track.slips if n > 0)
        figures["loop_slips_early"] = -sum(n for n in track.slips if n < 0)
        figures["loop_position_steps"] = getattr(track, "steps_made", 0)
        figures["loop_jump_updates"] = getattr(track, "jumps_made", 0)
        figures["loop_theta_peak"] = max(abs(t[1]) for t in track.tracks)
        figures["loop_step_peak"] = getattr(track, "step_peak", 0)
        figures["loop_cpe_step_peak"] = getattr(track, "cpe_step_peak", 0)
        figures["loop_settled_symbol"] = getattr(track, "settled_at", -1)
        figures["loop_carrier_restarts"] = getattr(track, "restarts", 0)
        figures["loop_slope_turns"] = SLOPE_TURNS[0]
        for name in ("fast_rate", "settle_rate"):
            if hasattr(track, name):
                figures["loop_" + name] = getattr(track, name)
        for name in ("carrier", "clock"):
            figures["loop_%s_lock_symbol" % name] = track.first_lock.get(name, -1)
        bound = 2 * track.cfg["lock"]
        figures["loop_bound_violations"] = sum(
            1 for t in track.tracks if t[3] and abs(t[1]) > bound)
    for name in sorted(figures):
        print("FIGURE %s %g" % (name, figures[name]))
    for rule in opts.expect:
        name, _, span = rule.partition("=")
        low, _, high = span.partition(":")
        value = figures.get(name)
        if value is None or not float(low) <= value <= float(high):
            print("FAIL %s = %s outside %s:%s" % (name, value, low, high))
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
