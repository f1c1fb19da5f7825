#!/usr/bin/env python3
# =============================================================================
# fe_model.py : bit-true front-end model from the datapath section
# =============================================================================
"""Bit-true model of the front end, written from its datapath section. It
works on sample indices. The input strobes are given with their clock numbers
so that the rate check can be applied, and boundary pulses with theirs so that
word and step changes land on the right samples. Every other step is a
function of the accepted samples alone, with the configuration held constant
over one run."""
import math
import os
import re

ROOT = os.environ.get("CPD_ROOT", os.path.dirname(os.path.dirname(os.path.dirname(
    os.path.abspath(__file__)))))

STEP_FRAC = 28
NCO_W = 24
PI_Q = 51472
STEP_NOM_8 = 1 << 29
STEP_NOM_6 = 715827883
AGC_GEAR_SHIFT = 4
AGC_GEAR_STEP = 2
AGC_GEAR_OUTPUTS = 1024
AGC_GEARS = 4
AGC_BLOCK = 1024


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sine_table():
    return [min(65535, int(math.floor(math.sin((a + 0.5) * math.pi / 512) * 65536 + 0.5)))
            for a in range(256)]


def farrow_table(path=None):
    """Branch taps B[m][k-1] read from the generated ROM."""
    path = path or os.path.join(ROOT, "rtl", "fe", "cpd_fe_farrow_rom.sv")
    table = {}
    for line in open(path):
        found = re.match(r"\s*2'd(\d):\s*\{tap_1.*\}\s*=\s*\{(.*)\};", line)
        if found:
            values = [int(v.replace(" ", "").replace("18'sd", "")) for v in
                      found.group(2).split(",")]
            table[int(found.group(1))] = values
    return [table[m] for m in range(4)]


def share_table(name):
    """Entries of a generated DC share ROM, index -> (I, Q)."""
    path = os.path.join(ROOT, "rtl", "fe", name)
    table = {}
    code = None
    for line in open(path):
        found = re.match(r"\s*\d+'d(\d+): begin", line)
        if found:
            code = int(found.group(1))
            table[code] = [0, 0]
            continue
        found = re.match(r"\s*value_([iq]) = (-?)16'sd(\d+);", line)
        if found and code is not None:
            value = int(found.group(3))
            table[code]["iq".index(found.group(1))] = -value if found.group(2) else value
    return {code: tuple(value) for code, value in table.items()}


DC_MEAN_SHIFT = 10
DC_FILL_MIN = 1 << 22
DC_RATIO_MAX = (1 << 19) - 1
DC_LEAD = (4, 8)
ACC_LIMIT = 1 << 39


def rnd14(value):
    return (value + (1 << 13)) >> 14


def div(n, m):
    size = min(DC_RATIO_MAX, (abs(n) << 16) // m)
    return size if n >= 0 else -size


def rnd16(value):
    return (value + (1 << 15)) >> 16


def dc_turn(state, sigma, seq, turn):
    """Amplitude estimate (A_I, A_Q, N) of report sigma turned by the pilot's step into the
    symbol of report seq."""
    theta = (turn * ((seq - sigma) % (1 << 16))) % (1 << 18)
    quarter, index = theta >> 16, (theta >> 8) % 256
    table = sine_table()
    cos, sin = table[255 - index], table[index]
    c, s = [(cos, sin), (-sin, cos), (-cos, -sin), (sin, -cos)][quarter]
    amp_i, amp_q, weight = state
    return (sat(rnd16(c * amp_i - s * amp_q), 24), sat(rnd16(s * amp_i + c * amp_q), 24), weight)


def dc_entry(report, state, bw6, two_d, tables):
    """Entry (K0, K1, H, b, N_n) of a report (T_I, T_Q, V_I, V_Q, continual, distance,
    turn) against the amplitude estimate state = (A_I, A_Q, N), None when it is dropped."""
    t_i, t_q, v_i, v_q, continual, distance, turn = report
    power = v_i * v_i + v_q * v_q
    if power < DC_FILL_MIN:
        return None
    offsets, turns = tables
    w_i, w_q = offsets[(bw6 << 7) | ((abs(distance) + 16) >> 5)]
    if distance < 0:
        w_q = -w_q
    step = turn if continual else (4 * turn) % (1 << 18)
    g_i, g_q = turns[(((bw6 << 2) | (two_d << 1) | continual) << 7) | (((step + 1024) >> 11) % 128)]
    share_i = rnd14(w_i * g_i - w_q * g_q)
    share_q = rnd14(w_i * g_q + w_q * g_i)
    r_i, r_q = t_i - v_i, t_q - v_q
    s_i = div(r_i * v_i + r_q * v_q, power)
    s_q = div(r_q * v_i - r_i * v_q, power)
    c_i, c_q = s_i + 4 * share_i, s_q + 4 * share_q
    amp_i, amp_q, weight = state
    kept = weight - (weight >> 2)
    new_weight = kept + ((c_i * c_i + c_q * c_q) >> 16)
    if new_weight == 0:
        return None
    a = (kept << 16) // new_weight
    b = (div(c_i, new_weight), -div(c_q, new_weight))
    k1 = (sat(rnd16(s_i * b[0] - s_q * b[1]), 20), sat(rnd16(s_i * b[1] + s_q * b[0]), 20))
    h = (rnd16(a * amp_i), rnd16(a * amp_q))
    k0 = (sat(rnd16(h[0] * s_i - h[1] * s_q), 24), sat(rnd16(h[0] * s_q + h[1] * s_i), 24))
    return k0, k1, h, b, new_weight


def zone_width(bw6, age):
    """W = min(63, ceil(63 sqrt(S / 2^q))) with S = 8320 or 11093 input samples per symbol."""
    bound = -(-63 * 63 * (11093 if bw6 else 8320) >> age)
    return min(63, math.isqrt(bound - 1) + 1)


class Config:
    def __init__(self, **fields):
        self.bw6 = 0
        self.loops_open = 1
        self.man_nco = 0
        self.man_step = STEP_NOM_8
        self.nco_word = 0
        self.step_corr = 0
        self.dc_freeze = 0
        self.dc_override = 0
        self.iq_freeze = 0
        self.iq_override = 0
        self.agc_freeze = 0
        self.agc_override = 0
        self.dc_shift = 0
        self.iq_shift = 0
        self.agc_shift = 0
        self.dc_i_value = 0
        self.dc_q_value = 0
        self.iq_gain_value = 0
        self.iq_phase_value = 0
        self.agc_gain_value = 4096
        self.agc_target = 2048
        self.window_start = 0
        self.manual = 1
        self.gi128 = 0
        self.guard_auto = 0
        for key, value in fields.items():
            setattr(self, key, value)

    def first_guard(self):
        """Guard in use until the first framed boundary, None while both are judged."""
        return self.gi128 if self.manual or not self.guard_auto else None

    def centre_hold(self, word, guard):
        """(carrier given to the estimator, DC loop stopped) for a sample that advances the
        NCO by word under the guard in use (1 for GI 1/128, None for both)."""
        offset = (word * 87381) >> 16 if self.bw6 else word
        centre = self.window_start + 1704
        distance = (offset - 2048 * centre) % (1 << 18)
        above = (centre - (offset >> 11)) % (1 << 20)
        below = (centre - ((offset + 2047) >> 11)) % (1 << 20)

        def returning(step):
            turn = (step * distance) % (1 << 18)
            fine = turn % (1 << 16)
            return turn < 16384 or turn > 245760 or fine < 4096 or fine > 61440

        grid = 24 if guard else 12
        given = above % grid == 0 or below % grid == 0
        carrier = above if above % grid == 0 else below
        if guard is None:
            return given, given and (returning(130) or (carrier % 24 == 0 and returning(129)))
        return given, given and returning(129 if guard else 130)

    def zone(self, word, given, age, entered):
        """Half-width z of the zone near 0 Hz of a symbol advanced with word."""
        offset = (word * 87381) >> 16 if self.bw6 else word
        reach = min(1024, (13 * min(offset % 2048, 2048 - offset % 2048) + 7) >> 3)
        if given:
            return 0 if entered else (zone_width(self.bw6, 0) * reach + 1023) >> 10
        return max(1, (zone_width(self.bw6, age) * reach + 1023) >> 10)

    def word(self):
        return signed(self.man_nco if self.loops_open else self.nco_word, NCO_W)

    def step(self):
        if self.loops_open:
            value = self.man_step
        else:
            value = (STEP_NOM_6 if self.bw6 else STEP_NOM_8) + signed(self.step_corr, 32)
        return max(1 << STEP_FRAC, min((1 << 32) - 1, value))


def rate_check(strobes):
    """strobes: (clock, i, q) in clock order. Returns the accepted strobes
    and the number dropped."""
    accepted, drops, last = [], 0, None
    for clock, i, q in strobes:
        if last is not None and clock - last < 4:
            drops += 1
            continue
        last = clock
        accepted.append((clock, i, q))
    return accepted, drops


class FrontEnd:
    def __init__(self, cfg):
        self.cfg = cfg
        self.sine = sine_table()
        self.taps = farrow_table()
        self.dc_acc = [cfg.dc_i_value << 24, cfg.dc_q_value << 24]
        self.dc_mean = [cfg.dc_i_value << 24, cfg.dc_q_value << 24]
        self.dc_count = 0
        self.dc_gear_count = 1
        # sample J of the first framed boundary, where the gears start
        self.dc_gear_start = None
        # age q of L, a report step added to A in the run, and the word of the last sample
        self.dc_age = 0
        self.dc_entered = False
        self.dc_word = 0
        self.dc_latched = [cfg.dc_i_value, cfg.dc_q_value]
        self.dc_latch = set()
        self.dc_due = {}
        self.dc_amplitude = (0, 0, 0)
        self.dc_sigma = 0
        self.dc_reports = None
        self.guard = cfg.first_guard()
        self.guard_due = {}
        self.gain_acc = cfg.iq_gain_value << 23
        self.phase_acc = cfg.iq_phase_value << 23
        self.theta = 0
        self.agc_acc = cfg.agc_gain_value << 16
        self.line = [(0, 0)] * 8
        self.wait = 4
        self.frac = 0
        self.position = 0
        self.positions = []
        self.clips = 0
        self.block_count = 0
        self.block_sum = 0
        self.settled = 0
        self.outputs = []

        # gear start: output 0 of an automatic run, 1024 in manual mode after an unsettled block
        self.gear_start = None if cfg.manual else 0
        self.geared = 0

    # DC removal, with the report step of a ratio due at this sample (J - 1)
    def dc(self, sample, word):
        cfg = self.cfg
        if self.dc_count in self.guard_due:
            self.guard = self.guard_due.pop(self.dc_count)
        given, hold = cfg.centre_hold(word, self.guard)
        self.dc_word = word
        values = (cfg.dc_i_value, cfg.dc_q_value)
        if self.dc_count in self.dc_latch:
            self.dc_latch.discard(self.dc_count)
            if not cfg.dc_freeze and self.dc_count >= 1 << 13:
                self.dc_latched = [self.dc_acc[n] >> 24 for n in range(2)]
                self.dc_age = min(self.dc_gear_count.bit_length() - 1, cfg.dc_shift + 9)
        if cfg.dc_override:
            self.dc_latched = list(values)
        offsets = [values[n] if cfg.dc_override else self.dc_latched[n] for n in range(2)]
        step = None
        entry = self.dc_due.pop(self.dc_count, None)
        if entry is not None:
            entry, owner = entry
            d_i, d_q = [(self.dc_mean[n] >> 24) - offsets[n] for n in range(2)]
            k0, k1, h, b, weight = entry
            step = (k0[0] + ((d_i * k1[0] - d_q * k1[1]) >> 8),
                    k0[1] + ((d_i * k1[1] + d_q * k1[0]) >> 8))
            if hold and not (cfg.dc_freeze or cfg.dc_override):
                self.dc_amplitude = (sat(h[0] + ((d_i * b[0] - d_q * b[1]) >> 8), 24),
                                     sat(h[1] + ((d_i * b[1] + d_q * b[0]) >> 8), 24), weight)
                self.dc_sigma = owner
                self.dc_entered = True
                self.dc_reports.applied += 1
            else:
                # dropped where the loop runs, also when the carrier is given there
                step = None
                self.dc_reports.dropped += 1
        # before the first framed boundary and in a sample with h_j the gain is the last gear's
        geared = self.dc_gear_start is not None and self.dc_count >= self.dc_gear_start
        if geared and not given:
            gear = min(cfg.dc_shift + 8, self.dc_gear_count.bit_length() - 1)
        else:
            gear = cfg.dc_shift + 8
        looped = not (cfg.dc_override or cfg.dc_freeze or step is not None or hold)
        out = []
        for n in range(2):
            diff = sat(sample[n] * 8 - offsets[n], 16)
            if cfg.dc_override:
                self.dc_acc[n] = values[n] << 24
                self.dc_mean[n] = values[n] << 24
                out.append(diff)
                continue
            self.dc_mean[n] += sat(sample[n] * 8 - (self.dc_mean[n] >> 24), 16) << DC_MEAN_SHIFT
            if cfg.dc_freeze:
                pass
            elif step is not None:
                self.dc_acc[n] = max(-ACC_LIMIT, min(ACC_LIMIT - 1,
                                                     self.dc_acc[n] + (step[n] << 16)))
            elif not hold:
                error = sat(sample[n] * 8 - (self.dc_acc[n] >> 24), 16)
                self.dc_acc[n] += error << (24 - gear)
            out.append(diff)
        if cfg.dc_override:
            self.dc_gear_count = 1 << 23
        elif looped and geared and not given:
            self.dc_gear_count = min(1 << 23, self.dc_gear_count + 1)
        self.dc_count += 1
        return out

    def dc_status(self):
        cfg = self.cfg
        if cfg.dc_override:
            return cfg.dc_i_value, cfg.dc_q_value
        if self.dc_count in self.dc_latch and not cfg.dc_freeze and self.dc_count >= 1 << 13:
            return self.dc_acc[0] >> 24, self.dc_acc[1] >> 24
        return self.dc_latched[0], self.dc_latched[1]

    # IQ imbalance
    def iq(self, sample):
        cfg = self.cfg
        gain, phase = self.iq_status()
        in_i, in_q = sample
        out_q = sat(rnd(in_q * (32768 + gain) - in_i * phase, 15), 16)
        out_i = in_i
        if cfg.iq_override:
            self.gain_acc = cfg.iq_gain_value << 23
            self.phase_acc = cfg.iq_phase_value << 23
        elif not cfg.iq_freeze:
            self.gain_acc = sat(self.gain_acc + ((out_i * out_i - out_q * out_q) >> cfg.iq_shift), 39)
            self.phase_acc = sat(self.phase_acc + ((out_i * out_q) >> cfg.iq_shift), 39)
        return out_i, out_q

    def iq_status(self):
        cfg = self.cfg
        if cfg.iq_override:
            return cfg.iq_gain_value, cfg.iq_phase_value
        return self.gain_acc >> 23, self.phase_acc >> 23

    # NCO and mixer
    def sincos(self, theta):
        phase = theta >> 6
        quadrant = phase >> 16
        index = (phase >> 8) & 255
        delta = (phase & 255) - 128
        sine = self.sine[index]
        cosine = self.sine[255 - index]
        scaled = delta * PI_Q
        sin_a = sine + rnd(scaled * cosine, 31)
        cos_a = cosine - rnd(scaled * sine, 31)
        return [(cos_a, sin_a), (-sin_a, cos_a), (-cos_a, -sin_a), (sin_a, -cos_a)][quadrant]

    def mix(self, sample, word=None):
        cos_t, sin_t = self.sincos(self.theta)
        word = self.cfg.word() if word is None else word
        self.theta = (self.theta + word) % (1 << NCO_W)
        in_i, in_q = sample
        return (sat(rnd(in_i * cos_t + in_q * sin_t, 16), 16),
                sat(rnd(in_q * cos_t - in_i * sin_t, 16), 16))

    # Farrow resampler
    def farrow(self, sample, step=None):
        self.line = self.line[1:] + [sample]
        if self.wait:
            self.wait -= 1
            return None
        step = self.cfg.step() if step is None else step
        t = (self.frac >> 12) - 32768
        power = [65536, t, rnd(t * t, 16)]
        power.append(rnd(power[2] * t, 16))
        # line[7] is x[b+4], so x[b+k] is line[3+k] and x[b+1-k] is line[4-k]
        result = []
        for n in range(2):
            total = 0
            for m in range(4):
                acc = 0
                for k in range(1, 5):
                    near, far = self.line[3 + k][n], self.line[4 - k][n]
                    pair = near + far if m % 2 == 0 else near - far
                    acc += self.taps[m][k - 1] * pair
                total += rnd(acc, 12) * power[m]
            result.append(rnd(total, 16))
        self.positions.append(self.position)
        self.position += step
        advance = self.frac + step
        self.frac = advance & ((1 << STEP_FRAC) - 1)
        self.wait = (advance >> STEP_FRAC) - 1
        return result

    # AGC
    def agc(self, sample):
        cfg = self.cfg
        gain = cfg.agc_gain_value if cfg.agc_override else self.agc_acc >> 16
        out = []
        clipped = False
        for n in range(2):
            value = rnd(sample[n] * gain, 16)
            limited = sat(value, 16)
            clipped |= limited != value
            out.append(limited)
        self.clips += clipped
        power = out[0] * out[0] + out[1] * out[1]
        target = cfg.agc_target
        shift = 2 * (target.bit_length() - 1) if target else 0
        error = sat(((target * target - power) << 12) >> shift, 16)
        if cfg.agc_override:
            self.agc_acc = cfg.agc_gain_value << 16
        elif not cfg.agc_freeze:
            loop_shift = cfg.agc_shift
            n = len(self.outputs)
            if self.gear_start is not None and n >= self.gear_start:
                gear = (n - self.gear_start) // AGC_GEAR_OUTPUTS
                if gear < AGC_GEARS:
                    loop_shift = min(loop_shift, AGC_GEAR_SHIFT + AGC_GEAR_STEP * gear)
            self.agc_acc = max(1 << 16, min((1 << 32) - 1,
                                            self.agc_acc + ((gain * error) >> loop_shift)))
        self.block_sum += power
        self.block_count += 1
        if self.block_count == 1024:
            mean = self.block_sum >> 10
            square = target * target
            self.settled = int(square - (square >> 2) <= mean <= square + (square >> 2))
            self.block_count = 0
            self.block_sum = 0

            # manual mode: the gears follow a first block outside the band
            if (cfg.manual and len(self.outputs) == AGC_BLOCK - 1 and not self.settled and
                    not cfg.agc_freeze and not cfg.agc_override):
                self.gear_start = AGC_BLOCK
                self.geared = 1
        return out

    def agc_status(self):
        cfg = self.cfg
        return cfg.agc_gain_value if cfg.agc_override else self.agc_acc >> 16

    def push(self, sample, word=None, step=None):
        """One accepted 12-bit sample in, an elementary sample or None out.
        word and step override the configured values for this sample."""
        word = self.cfg.word() if word is None else word
        stage = self.dc(sample, word)
        stage = self.iq(stage)
        stage = self.mix(stage, word)
        stage = self.farrow(stage, step)
        if stage is None:
            return None
        out = self.agc(stage)
        self.outputs.append(out)
        return out

    def status(self):
        dc_i, dc_q = self.dc_status()
        gain, phase = self.iq_status()
        return {"dc_i": dc_i, "dc_q": dc_q, "iq_gain": gain, "iq_phase": phase,
                "agc_gain": self.agc_status(), "agc_settled": self.settled,
                "agc_geared": self.geared}


STEP_LATENCY = 5


class DcReports:
    """Entries of the DC reports, waiting for the framed boundary of sigma + L."""

    def __init__(self, cfg, two_d, tables):
        self.bw6 = int(cfg.bw6)
        self.two_d = int(two_d)
        self.lead = DC_LEAD[self.two_d]
        self.tables = tables
        self.waiting = {}
        self.first_framed = None
        self.last_boundary = None
        self.last_due = None
        self.dropped = 0
        self.stale = 0
        self.applied = 0
        # (term_seq, term_held, term_zone) of every framed boundary
        self.terms = []

    def report(self, model, seq, fields):
        # only a symbol framed in the run, from one before the first framed boundary
        first = self.first_framed
        if first is None or (seq - first + 1) % (1 << 16) > (self.last_boundary - first + 1) % (
                1 << 16):
            self.dropped += 1
            return
        # every report taken turns the estimate, also one whose entry is dropped
        model.dc_amplitude = dc_turn(model.dc_amplitude, model.dc_sigma, seq, fields[6])
        model.dc_sigma = seq % (1 << 16)
        ratio = dc_entry(fields, model.dc_amplitude, self.bw6, self.two_d, self.tables)
        if ratio is None:
            self.dropped += 1
            return
        passed = None if self.last_boundary is None else (self.last_boundary - seq) % (1 << 16)
        if (passed is not None and self.lead <= passed < 1 << 15) or len(self.waiting) >= 2:
            self.dropped += 1
            return
        self.waiting[seq % (1 << 16)] = ratio

    def boundary(self, model, seq, index, gi128=None):
        """Framed boundary naming output index: its guard applies from J on, and a waiting
        ratio becomes due at J - 1. The terms of the symbol before it are those of the last
        sample taken."""
        given, _ = model.cfg.centre_hold(model.dc_word, model.guard)
        self.terms.append(((seq - 1) % (1 << 16), int(given),
                           model.cfg.zone(model.dc_word, given, model.dc_age, model.dc_entered)))
        if gi128 is not None:
            model.guard_due[(model.positions[index] >> STEP_FRAC) + NCO_LEAD] = gi128
        model.dc_latch.add((model.positions[index] >> STEP_FRAC) + NCO_LEAD)
        if model.dc_gear_start is None:
            model.dc_gear_start = (model.positions[index] >> STEP_FRAC) + NCO_LEAD
        if self.first_framed is None:
            self.first_framed = seq % (1 << 16)
        self.last_boundary = seq % (1 << 16)
        owner = (seq - self.lead) % (1 << 16)
        ratio = self.waiting.pop(owner, None)
        if ratio is None:
            return
        if self.last_due is not None and (owner - self.last_due) % (1 << 16) >= 1 << 15:
            self.stale += 1
            return
        self.last_due = seq % (1 << 16)
        model.dc_due[(model.positions[index] >> STEP_FRAC) + NCO_LEAD - 1] = (ratio, owner)


def run(cfg, strobes, boundaries=(), dc_events=(), two_d=False):
    """boundaries: (clock, Config) pairs, the configuration seen at each
    boundary pulse. A new word applies to the phase step after every sample
    accepted at or after the pulse clock, a new step to every output fired
    by a sample accepted STEP_LATENCY clocks before the pulse or later.
    dc_events: ("boundary", clock, seq, (index, gi128)) and ("report", clock, seq, fields)
    in clock order, the framed boundaries and the DC reports."""
    accepted, drops = rate_check(strobes)
    model = FrontEnd(cfg)
    reports = None
    if dc_events:
        tables = (share_table("cpd_fe_dc_offset_rom.sv"), share_table("cpd_fe_dc_turn_rom.sv"))
        reports = DcReports(cfg, two_d, tables)
    model.dc_reports = reports
    events = list(dc_events)
    for clock, i, q in accepted:
        while events and events[0][1] < clock:
            kind, _, seq, value = events.pop(0)
            if kind == "boundary":
                reports.boundary(model, seq, *value)
            else:
                reports.report(model, seq, value)
        word, step = cfg.word(), cfg.step()
        for pulse, seen in boundaries:
            if pulse <= clock:
                word = seen.word()
            if pulse <= clock + STEP_LATENCY:
                step = seen.step()
        model.push((i, q), word, step)
    return model, drops


# -----------------------------------------------------------------------------
# Automatic mode
# -----------------------------------------------------------------------------
NCO_LEAD = 16


def run_auto(cfg, strobes, runs):
    """runs: one list per run of posts (index, word, step_corr, late, jump), each run
    but the last ended by the restart index that follows it. Corrections are
    applied by output index: the step from output e on unless the post was
    late, the word from input sample b_e + NCO_LEAD on."""
    accepted, drops = rate_check(strobes)
    nominal = STEP_NOM_6 if cfg.bw6 else STEP_NOM_8
    emitted = []
    clips = 0
    model = None
    run = -1
    restart_sample = 0
    for j_total, (_clock, i, q) in enumerate(accepted):
        if model is None or (restart_sample is not None and j_total == restart_sample):
            run += 1
            posts, restart_at = runs[run]
            model = FrontEnd(cfg)
            start, count, word, step = j_total, 0, 0, nominal
            word_changes = {}
            restart_sample = None
            stopped = False
        j = j_total - start
        post = None
        advance = None
        if model.wait == 0:
            for candidate in posts:
                if candidate[0] == count:
                    post = candidate
            if post is not None and not post[3]:
                step = max(1 << STEP_FRAC, min((1 << 32) - 1, nominal + post[2]))
                jump = post[4] if len(post) > 4 else 0
                advance = max(1 << STEP_FRAC, min((1 << 32) - 1, step + jump))
        base = model.position >> STEP_FRAC
        if j in word_changes:
            word = word_changes.pop(j)
        clips_before = model.clips
        out = model.push((i, q), word, step if advance is None else advance)
        if out is None:
            continue
        if post is not None:
            word_changes[base + NCO_LEAD] = signed(post[1], NCO_W)
        if restart_at is not None and count == restart_at:
            restart_sample = start + base + NCO_LEAD
        if not stopped:
            emitted.append(out)
            clips += model.clips - clips_before
        if restart_at is not None and count == restart_at:
            stopped = True
        count += 1
    model.outputs = emitted
    model.clips = clips
    return model, drops
