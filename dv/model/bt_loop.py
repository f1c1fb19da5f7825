# =============================================================================
# bt_loop.py : bit-true tracking loop
# =============================================================================

import math

from . import bt_est

STORE_SLOTS = 32
ANGLE_BITS = 22
ITERATIONS = 18
PHASE_BITS = 16
KEEP_FACTOR = 4
ANGLES = tuple(int(math.floor((1 << ANGLE_BITS) * math.atan(2.0 ** -i) / (2 * math.pi) + 0.5))
               for i in range(ITERATIONS))


def atan_turns(x, y):
    """Normalized vectoring CORDIC: phase of (x, y) in turns * 2^16, signed."""
    x = int(x)
    y = int(y)
    z = 0
    if x < 0:
        x, y, z = -x, -y, 1 << (ANGLE_BITS - 1)
    if x == 0 and y == 0:
        return 0

    # normalize the larger part into [2^22, 2^23)
    top = (x | abs(y)).bit_length() - 1
    x <<= ANGLE_BITS - top
    y <<= ANGLE_BITS - top

    for i in range(ITERATIONS):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ANGLES[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ANGLES[i]
    z %= 1 << ANGLE_BITS
    cpe = ((z + 32) >> (ANGLE_BITS - PHASE_BITS)) % (1 << PHASE_BITS)
    return cpe - (1 << PHASE_BITS) if cpe >= (1 << (PHASE_BITS - 1)) else cpe


CHANGE_SHIFT = 18
CLOSE_FACTOR = 4                # neighbours within about 14 degrees are close
APART_SHARE = 4                 # the test acts while at most n/4 pairs are not close


def inconsistent(values, spans, previous):
    """Slots whose change since the previous pass disagrees with every neighbour's.

    values are the received pilot values with the sign removed, previous the (spans, values)
    of the unit's previous pass or None. Returns no slot when more than n/4 neighbouring
    pairs are not close.
    """
    if previous is None:
        return set()
    old_spans, old_values = previous[0], previous[1]
    n = len(values)
    change = [None] * n
    for j in range(n):
        # the partner is the lowest of the three nearest slots of the previous pass with the
        # same span index
        partner = [i for i in (j - 1, j, j + 1) if 0 <= i < len(old_spans) and
                   old_spans[i] == spans[j]]
        if partner:
            (a, b), (c, d) = values[j], old_values[partner[0]]
            change[j] = ((a * c + b * d) >> CHANGE_SHIFT, (b * c - a * d) >> CHANGE_SHIFT)

    def relation(j, k):
        (a, b), (c, d) = change[j], change[k]
        real = a * c + b * d
        imag = abs(b * c - a * d)
        return real > 0 and imag <= real, real > 0 and CLOSE_FACTOR * imag <= real

    apart = sum(1 for j in range(1, n) if change[j] is not None and change[j - 1] is not None
                and not relation(j, j - 1)[1])
    if APART_SHARE * apart > n:
        return set()
    out = set()
    for j in range(n):
        if change[j] is None:
            continue
        near = [k for k in (j - 1, j + 1) if 0 <= k < n and change[k] is not None]
        if near and not any(relation(j, k)[0] for k in near):
            out.add(j)
    return out


SCREEN_PARTNERS = (-3, -2, 2, 3)  # pairs that share no pilot with pair j
BAD_MOST = 4
LOOSE_MOST = 8
TIMING_LIMIT = 511              # just under eight samples in 1/64 sample


def screen(phases, spans, kept):
    """(slots left out of the sum, pairs left out of the ramp sums) of a manual pass.

    Pair j joins slots j - 1 and j. Both sets are empty when the screen does not act.
    """
    n = len(phases)
    used = {}
    for j in range(1, n):
        delta = spans[j] - spans[j - 1]
        if 1 <= delta <= PAIR_LIMIT and kept[j] and kept[j - 1]:
            used[j] = (_signed(phases[j] - phases[j - 1], 10), delta)

    def differ(j, k):
        (psi_j, delta_j), (psi_k, delta_k) = used[j], used[k]
        return (4 * abs(psi_j * delta_k - psi_k * delta_j) >
                delta_j * delta_k + 32 * (delta_j + delta_k))

    loose = set()
    bad = set()
    for j in used:
        verdicts = [differ(j, j + offset) for offset in SCREEN_PARTNERS if j + offset in used]
        if any(verdicts):
            loose.add(j)
        if len(verdicts) >= 2 and all(verdicts):
            bad.add(j)
    if len(bad) > BAD_MOST or len(loose) > LOOSE_MOST:
        return set(), set()
    out = set()
    for k in range(n):
        pairs = [j for j in (k, k + 1) if j in used]
        if pairs and all(j in bad for j in pairs):
            out.add(k)
    return out, bad


def manual_timing(phases, spans, summed, dropped=()):
    """q, the timing of the summed pilots in 1/64 sample, rounded and held within 8 samples.

    dropped holds the pairs that the screen leaves out.
    """
    a = 0
    b = 0
    for j in range(1, len(phases)):
        delta = spans[j] - spans[j - 1]
        if 1 <= delta <= PAIR_LIMIT and summed[j] and summed[j - 1] and j not in dropped:
            a += _signed(phases[j] - phases[j - 1], 10) * delta
            b += delta * delta
    if b == 0:
        return 0
    magnitude = min(((abs(a) << 9) + b) // (2 * b), TIMING_LIMIT)
    return -magnitude if a < 0 else magnitude


TIMING_FINE = 4                 # q_f and q_p in 1/1024 sample
TIMING_FILTER = 2


def filtered_timing(timing, filtered):
    """q_p from the pass's q and q_f of the previous pass, None when there is none."""
    fine = timing << TIMING_FINE
    return fine if filtered is None else filtered + ((fine - filtered) >> TIMING_FILTER)


def cpe(beats, spans, previous=None):
    """CPE of one manual probe pass from its (I, Q, sign) beats in arrival order."""
    return manual_pass(beats, spans, previous)["cpe"]


def manual_pass(beats, spans, previous=None):
    """CPE and pass state of one manual probe pass from its (I, Q, sign) beats.

    The received values are the framed ones. previous is the state of the unit's previous
    pass, or None for a first pass: its spans and values for the consistency test and its
    filtered timing q_f. Every pass is also screened by its own pair slopes. The pilots
    are rotated back by the ramp of the filtered coarse timing of the summed pilots. The
    CPE is None for a pass without beats, which leaves cpe_valid low and no state.
    """
    beats = [(int(i), int(q), int(sign)) for i, q, sign in list(beats)[:STORE_SLOTS]]
    spans = [int(s) for s in spans][:STORE_SLOTS]
    n = len(beats)
    if n == 0:
        return {"cpe": None, "state": previous}
    values = _values(beats)
    power = [i * i + q * q for i, q, _ in beats]
    total = sum(power)
    kept = [(n + 3) * p <= KEEP_FACTOR * total for p in power]
    phases = [short_atan(v_i, v_q) for v_i, v_q in values]
    out, dropped = screen(phases, spans, kept)
    out |= inconsistent(values, spans, previous)
    summed = [keep and j not in out for j, keep in enumerate(kept)]

    # the ramp of the summed pilots' filtered timing taken off every pilot
    timing = filtered_timing(manual_timing(phases, spans, summed, dropped),
                             None if previous is None else previous[2])
    turned = _values(unramp(beats, spans, timing << 20))
    return {"cpe": atan_turns(sum(v[0] for v, keep in zip(turned, summed) if keep),
                              sum(v[1] for v, keep in zip(turned, summed) if keep)),
            "timing": timing, "state": (spans, values, timing)}


def pass_state(beats, spans, timing=None):
    """(spans, values, q_f) of a pass for the consistency test and timing filter of the next."""
    beats = list(beats)[:STORE_SLOTS]
    return ([int(s) for s in spans][:STORE_SLOTS],
            [((-int(i), -int(q)) if sign else (int(i), int(q))) for i, q, sign in beats],
            timing)


def pass_beats(mant_r, mant_i, cp_spans, cp_signs):
    """Beats of the probe pass: the pilot bins of the CP list as the FFT holds them."""
    beats = []
    for span, sign in zip(cp_spans, cp_signs):
        b = (int(span) + 2296) % 4096
        beats.append((int(mant_r[b]), int(mant_i[b]), int(sign)))
    return beats


# -----------------------------------------------------------------------------
# Pass measurement: CPE and phase slope
# -----------------------------------------------------------------------------
HALF_SPAN = 1800
DRIFT_SHIFT = 17
RAMP_GAIN = 39383               # round(2^26 / 1704)


def ramp_phase(offset, span):
    """Rotator phase that removes the ramp of a window offset on the bin of a span index."""
    return (-16 * ((offset * (span - HALF_SPAN)) % 4096)) % (1 << 16)


def derotate(beats, spans, offset):
    """Beats rotated by the ramp phase of a window offset, as the estimator's rotator."""
    if offset == 0:
        return list(beats)
    out = []
    for (i, q, sign), span in zip(beats, spans):
        y_i, y_q = bt_est.rotate(i, q, ramp_phase(offset, span))
        out.append((int(y_i), int(y_q), sign))
    return out


def _values(beats):
    return [((-i, -q) if sign else (i, q)) for i, q, sign in beats]


def _half_slope(values, kept, spans):
    """Slope of the kept values between the two halves of the span, None when invalid."""
    x_low = y_low = x_high = y_high = 0
    low = high = 0
    for (v_i, v_q), keep, span in zip(values, kept, spans):
        if not keep:
            continue
        if span < HALF_SPAN:
            x_low += v_i
            y_low += v_q
            low += 1
        else:
            x_high += v_i
            y_high += v_q
            high += 1
    if not (low and high):
        return None
    return _signed(atan_turns(x_high, y_high) - atan_turns(x_low, y_low), PHASE_BITS)


def measure(mant_r, mant_i, cp_spans, cp_signs, woff=0, frame_woff=0, frame_pilots=None,
            previous=None):
    """CPE, raw and framed slopes, pilot drift and coarse sums of one probe pass.

    The framed pilots are rotated by the ramp of woff - frame_woff, the window
    moves since the frame update. The CPE is taken on the framed pilots rotated
    back by the ramp of the framed slope on their own bins. The raw slope, powers
    and coarse sums are taken on the pilots as the FFT holds them. frame_pilots
    holds the (x, y, kept, span) of every slot of the frame update's pass, or None when
    there is none. A slope or the drift is None when a half of the span has no
    used pilot, and the CPE when the pass has no pilot. pilots holds this pass's
    (x, y, kept, span) for its frame. previous is the (spans, framed values) of the unit's
    previous pass for the consistency test of the CPE sum, and state that of this pass.
    The test compares received values, because the framed ones of two passes can refer to
    different frames.
    """
    spans = [int(s) for s in cp_spans][:STORE_SLOTS]
    if not spans:
        return {"cpe": None, "slope": None, "slope_framed": None,
                "drift": None, "pilots": [], "coarse": (0, 0), "state": ([], [])}
    signs = [int(s) for s in cp_signs][:STORE_SLOTS]
    beats = [(int(mant_r[(s + 2296) % 4096]), int(mant_i[(s + 2296) % 4096]), sign)
             for s, sign in zip(spans, signs)]
    raw = _values(beats)
    power = [i * i + q * q for i, q, _ in beats]
    n = len(beats)
    total = sum(power)
    kept = [(n + 3) * p <= KEEP_FACTOR * total for p in power]

    # framed pilots, slopes and drift
    framed_beats = derotate(beats, spans, woff - frame_woff)
    framed = _values(framed_beats)
    slope = _half_slope(raw, kept, spans)
    slope_framed = _half_slope(framed, kept, spans)
    drift = pilot_drift(framed, kept, spans, frame_pilots)

    # framed pilots rotated back by the ramp of the framed slope, its turn taken from the
    # coarse timing moved to the window of the frame
    coarse = coarse_sums(raw, power, spans)
    gain = 0
    if slope_framed is not None:
        gain = ramp_slope(slope_framed, coarse, woff - frame_woff) * RAMP_GAIN
    turned = _values(unramp(framed_beats, spans, gain))
    out = inconsistent(raw, spans, previous)
    summed = [keep and j not in out for j, keep in enumerate(kept)]
    cpe = atan_turns(sum(v[0] for v, keep in zip(turned, summed) if keep),
                     sum(v[1] for v, keep in zip(turned, summed) if keep))
    return {"cpe": cpe, "slope": slope, "slope_framed": slope_framed, "drift": drift,
            "pilots": [(v_i, v_q, keep, span)
                       for (v_i, v_q), keep, span in zip(raw, kept, spans)],
            "coarse": coarse, "state": (spans, raw)}


def ramp_slope(slope_framed, coarse, moved):
    """u*, the framed slope moved by a whole turn towards the coarse timing."""
    a, b = coarse
    slope = _signed(slope_framed, PHASE_BITS)
    if b == 0:
        return slope
    moved = _signed(moved % 4096, 12)
    gap = slope * b - 4 * a * SAMPLE_SLOPE + moved * SAMPLE_SLOPE * b
    if gap > (b << 15):
        return slope - (1 << 16)
    if gap < -(b << 15):
        return slope + (1 << 16)
    return slope


def pilot_ramp(gain, span):
    """t_j, the ramp phase of a ramp gain on the bin of a span index."""
    return ((gain * (span - HALF_SPAN) + (1 << 25)) >> 26) % (1 << PHASE_BITS)


def unramp(beats, spans, gain):
    """Beats rotated by the negated ramp phase of each pilot; a gain of 0 leaves them."""
    if gain == 0:
        return list(beats)
    out = []
    for (i, q, sign), span in zip(beats, spans):
        y_i, y_q = bt_est.rotate(i, q, -pilot_ramp(gain, span) % (1 << PHASE_BITS))
        out.append((int(y_i), int(y_q), sign))
    return out


def drift_partner(j, span, frame_pilots):
    """Frame slot paired with beat j: the lowest of j - 1, j and j + 1 kept with its span."""
    for i in (j - 1, j, j + 1):
        if 0 <= i < len(frame_pilots) and frame_pilots[i][2] and frame_pilots[i][3] == span:
            return i
    return None


def pilot_drift(framed, kept, spans, frame_pilots):
    """rho_p from the products of the framed values with the frame pilots, None when invalid."""
    if not frame_pilots:
        return None
    x_low = y_low = x_high = y_high = 0
    low = high = 0
    for j, ((x_f, y_f), keep, span) in enumerate(zip(framed, kept, spans)):
        i = drift_partner(j, span, frame_pilots) if keep else None
        if i is None:
            continue
        x_q, y_q = frame_pilots[i][0], frame_pilots[i][1]
        d_i = (x_f * x_q + y_f * y_q) >> DRIFT_SHIFT
        d_q = (y_f * x_q - x_f * y_q) >> DRIFT_SHIFT
        if span < HALF_SPAN:
            x_low += d_i
            y_low += d_q
            low += 1
        else:
            x_high += d_i
            y_high += d_q
            high += 1
    if not (low and high):
        return None
    return _signed(atan_turns(x_low, y_low) - atan_turns(x_high, y_high), PHASE_BITS)


# -----------------------------------------------------------------------------
# Coarse timing from adjacent pilot pairs
# -----------------------------------------------------------------------------
SHORT_BITS = 14
SHORT_ITERATIONS = 10
SHORT_ANGLES = tuple(int(math.floor((1 << SHORT_BITS) * math.atan(2.0 ** -i) / (2 * math.pi)
                                    + 0.5)) for i in range(SHORT_ITERATIONS))
PAIR_LIMIT = 224


def short_atan(x, y):
    """Pilot phase in turns * 2^10, 0 to 1023."""
    x = int(x)
    y = int(y)
    z = 0
    if x < 0:
        x, y, z = -x, -y, 1 << (SHORT_BITS - 1)
    if x == 0 and y == 0:
        return 0
    top = (x | abs(y)).bit_length() - 1
    x <<= 17 - top
    y <<= 17 - top
    for i in range(SHORT_ITERATIONS):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + SHORT_ANGLES[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - SHORT_ANGLES[i]
    z %= 1 << SHORT_BITS
    return ((z + 8) >> 4) % (1 << 10)


def coarse_sums(values, power, spans):
    """(A, B) of the used adjacent pairs; the window sits about 4A/B samples late."""
    n = len(values)
    total = sum(power)
    kept = [(n + 3) * p <= KEEP_FACTOR * total for p in power]
    phases = [short_atan(v_i, v_q) for v_i, v_q in values]
    a = 0
    b = 0
    for j in range(1, n):
        delta = spans[j] - spans[j - 1]
        if 1 <= delta <= PAIR_LIMIT and kept[j] and kept[j - 1]:
            a += _signed(phases[j] - phases[j - 1], 10) * delta
            b += delta * delta
    return a, b


# -----------------------------------------------------------------------------
# Carrier and clock loops
# -----------------------------------------------------------------------------
NCO_PER_CARRIER = {False: 2048, True: 1536}
SAMPLE_SLOPE = 27264             # slope of one sample of delay over a full window
SLIP_LIMIT = 20448
CLOCK_ERROR_BOUND = 6816
CLOCK_RATE_BOUND = 852
FAST_GAIN = {(False, False): 1212, (False, True): 1221, (True, False): 1616, (True, True): 1628}
FLAG_COUNT = 4
WALK_LIMIT = 8                   # largest walk slip in samples
WHOLE_LIMIT = 4                  # largest slip of the fast and settling updates
JUMP_LIMIT = 852                 # the rate bound of the clock flag
EARLY_START_LIMIT = 4096         # largest drift at the fast update for the early carrier start
SETTLE_STEP = 128                # largest carrier step of the pull-in flag
STEP_RECORDS = 2
FREQUENCY_GAIN = {(False, False): 32264, (False, True): 32514, (True, False): 24198,
                  (True, True): 24385}
JUMP_GAIN = {False: 5041041, True: 6721389}    # round(2^8 N / U)


def _signed(x, bits):
    x %= 1 << bits
    return x - (1 << bits) if x >= 1 << (bits - 1) else x


def _sat(x, bits):
    lo = -(1 << (bits - 1))
    hi = (1 << (bits - 1)) - 1
    return lo if x < lo else hi if x > hi else x


def slope_delay(slope, coarse):
    """Starting delay: -slope, unwrapped by a whole turn towards the coarse timing."""
    a, b = coarse
    gap = slope * b - 4 * a * SAMPLE_SLOPE
    if gap > (b << 15):
        slope -= 1 << 16
    elif gap < -(b << 15):
        slope += 1 << 16
    return -slope


def _whole_samples(position):
    """Position in slope units rounded to whole samples, at most WHOLE_LIMIT either way."""
    count = 0
    for k in range(1, WHOLE_LIMIT + 1):
        count += 2 * position > (2 * k - 1) * SAMPLE_SLOPE
        count -= 2 * position < -(2 * k - 1) * SAMPLE_SLOPE
    return count


def expected_step(window_start, ng):
    return (-16 * (window_start + 1704) * ng) % (1 << 16)


class Loops:
    """Carrier and clock loop state of one run, updated once per data symbol."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.bw6 = bool(cfg["bw6"])
        self.frac = 0
        self.int_cfo = 0
        self.integral_f = 0
        self.word_loop = 0
        self.integral_c = 0
        self.step_corr = 0
        self.reference = None            # (seq, cpe) of the last update
        self.clock_started = False       # tau taken since the reference
        self.frame_woff = 0              # w_q, u_q and the pilots of the last update
        self.frame_slope = None          # with a slope
        self.frame_pilots = None
        self.frame_seq = None
        self.fast_pending = False        # the fast update has not come since tau was set
        self.fast_seq = None             # symbol of the fast update
        self.hold_seq = None             # fast or settling update, holds follow it
        self.hold_settling = False       # hold_seq is the settling update
        self.need_reference = True
        self.walk_seq = None
        self.walk_slip = 0
        self.settle_pending = False      # the settling update has not come since the fast one
        self.settled = False             # a settling update came since the reference
        self.carrier_started = False     # the start update came since the reference
        self.carrier_seq = None          # symbol of the start or last restart update
        self.carrier_d = 0               # d taken by that update
        self.pullin_done = False         # pull-in flag, loop_status.settled
        self.steps = []                  # recorded position steps: (symbol, step)
        self.step_sum = 0                # Pi, the position steps since the reference
        self.step_jump = 0               # position step of the last update's post
        self.theta = 0
        self.tau = 0
        self.zero = 0                    # Z, the timing the loop holds
        self.jump_second = False         # the next update with a slope ends a jump
        self.slips = 0
        self.carrier_lock = False
        self.clock_lock = False
        self.runs = {"carrier": [0, 0], "clock": [0, 0]}
        self.last = {}

    def word(self):
        k = NCO_PER_CARRIER[self.bw6]
        w_frac = -((_signed(self.frac, 16) * k + (1 << 15)) >> 16)
        w_int = -self.int_cfo * k
        return (w_frac + w_int + self.word_loop) % (1 << 24)

    def open(self):
        self.need_reference = True
        self.pullin_done = False
        self.walk_seq = None
        self.walk_slip = 0
        self.fast_pending = False
        self.fast_seq = None
        self.hold_seq = None
        self.settle_pending = False
        self.settled = False
        self.carrier_started = False
        self.carrier_seq = None
        self.step_jump = 0

    def _frame(self, seq, slope, woff, pilots):
        """Every update with a valid slope makes its symbol the frame of the next passes."""
        if slope is not None:
            self.frame_woff = woff
            self.frame_slope = slope
            self.frame_seq = seq
            self.frame_pilots = None if pilots is None else list(pilots)

    def _flag(self, name, inside):
        run = self.runs[name]
        if inside:
            run[0] += 1
            run[1] = 0
        else:
            run[1] += 1
            run[0] = 0
        if run[0] >= FLAG_COUNT:
            setattr(self, name + "_lock", True)
        if run[1] >= FLAG_COUNT:
            setattr(self, name + "_lock", False)

    def walk(self, seq, slope, coarse):
        """Walk update before the reference: the signed slip it requests, or None for the reference.

        The slip is the window position after the pending slip rounded to whole
        samples and limited to WALK_LIMIT, positive for a late slip.
        """
        a, b = coarse
        pending = self.walk_slip if self.walk_seq == (seq - 1) % (1 << 16) else 0
        if abs(4 * a) <= b and (pending == 0 or slope is not None):
            return None
        twice = 2 * (4 * a + pending * b)
        slip = 0
        for k in range(1, WALK_LIMIT + 1):
            slip += (twice < -(2 * k - 1) * b) - (twice > (2 * k - 1) * b)
        self.walk_seq = seq
        self.walk_slip = slip
        self.last = {"walk": True, "coarse": (a, b), "pending": pending, "slip": slip}
        return slip

    def update(self, seq, cpe, slope, woff, ng, coarse=(0, 0), slope_framed=None,
               drift=None, pilots=None):
        """One loop update; returns the signed slip it requests, positive for a late one.

        cpe, slope_framed and drift are taken in the frame held when the pass
        opened, slope on the pilots as received. pilots are the pass's (x, y,
        kept) slots, kept as the frame pilots.
        """
        self.step_jump = 0
        slip = self._update(seq, cpe, slope, woff, ng, coarse, slope_framed, drift)
        self._frame(seq, slope, woff, pilots)
        return slip

    def _update(self, seq, cpe, slope, woff, ng, coarse, slope_framed, drift):
        cfg = self.cfg
        if self.need_reference:
            slip = self.walk(seq, slope, coarse)
            if slip is not None:
                return slip
            pending = self.walk_slip if self.walk_seq == (seq - 1) % (1 << 16) else 0
            self.walk_seq = None
            self.walk_slip = 0
            self.need_reference = False
            self.reference = (seq, cpe)
            self.theta = 0
            self.slips = pending
            self.clock_started = slope is not None
            self.fast_pending = slope is not None
            self.fast_seq = None
            self.hold_seq = None
            self.settle_pending = False
            self.settled = False
            self.carrier_started = False
            self.carrier_seq = None
            self.pullin_done = False
            self.steps = []
            self.step_sum = 0
            self.jump_second = False
            self.tau = 0 if slope is None else slope_delay(slope, coarse)
            self.zero = 0
            self.last = {"reference": True, "coarse": coarse, "pending": pending}
            return 0
        clock = self._clock(seq, slope, woff, ng, coarse, slope_framed, drift)
        self._carrier(seq, cpe, ng, clock)

        # lock flags
        rho, e = clock["rho"], clock["e"]
        self._flag("carrier", self.carrier_started and abs(self.theta) <= cfg["lock_threshold"])
        self._flag("clock", rho is not None and abs(e) <= CLOCK_ERROR_BOUND and
                   abs(rho) <= CLOCK_RATE_BOUND)
        self.last = dict(clock, theta=self.theta, tau=self.tau, carrier_lock=self.carrier_lock,
                         clock_lock=self.clock_lock, pullin_done=self.pullin_done)
        return clock["slip"]

    # -------------------------------------------------------------------------
    # Clock loop, slips and the position steps of jump updates
    # -------------------------------------------------------------------------
    def _clock(self, seq, slope, woff, ng, coarse, slope_framed, drift):
        cfg = self.cfg
        out = {"slip": 0, "rho": None, "sigma": None, "gamma": None, "e": None, "fast": False,
               "hold": False,
               "settling": False, "jump": False, "taken": False, "step": 0}
        hold = (self.hold_seq is not None and self.frame_seq is not None and
                (self.frame_seq - self.hold_seq) % (1 << 16) < 2)
        fast = (slope is not None and self.clock_started and self.fast_pending and
                self.frame_seq is not None and (seq - self.frame_seq) % (1 << 16) == 1)
        out["hold"] = hold
        out["fast"] = fast
        if fast:
            self.fast_pending = False
            self.fast_seq = seq
            self.hold_seq = seq
            self.hold_settling = False
            self.settle_pending = True
        if slope is None:
            return out
        if not self.clock_started:
            self.tau = slope_delay(slope, coarse)
            self.clock_started = True
            self.fast_pending = True
            return out

        # drift since the frame, from the slopes for tau and from the pilots where valid,
        # with the recorded steps that this window sees taken back
        sigma = _signed(self.frame_slope - slope_framed, 16)
        rho = sigma if drift is None else drift
        for record in list(self.steps):
            if (seq - record[0]) % (1 << 16) < (1 << 15):
                sigma += record[1]
                rho += record[1]
                self.steps.remove(record)
                out["taken"] = True
        gamma = _signed(slope - slope_framed - SAMPLE_SLOPE * (woff - self.frame_woff), 16)
        self.tau = _sat(self.tau + sigma - gamma, 24)

        # the settling slip moves the raw slope by gamma more than the U that Z counts
        if hold and self.hold_settling:
            self.zero -= gamma
        e = self.tau - SAMPLE_SLOPE * self.slips - self.step_sum - self.zero

        after_fast = None if self.fast_seq is None else (seq - self.fast_seq) % (1 << 16)
        settling = (self.settle_pending and not fast and after_fast is not None and
                    3 <= after_fast < (1 << 15) and
                    (seq - self.frame_seq) % (1 << 16) == 1)
        pullin = not self.settled or hold
        second = self.jump_second
        jump = second or (not settling and not fast and not hold and self.clock_lock and
                          abs(rho) > JUMP_LIMIT)
        self.jump_second = jump and not second
        gain = FAST_GAIN[(self.bw6, ng == 32)]
        slip = 0
        if settling:
            # the window is left where the signal is, but for whole samples
            self.settle_pending = False
            self.settled = True
            self.hold_seq = seq
            self.hold_settling = True
            target = self.tau - SAMPLE_SLOPE * self.slips - self.step_sum + 2 * rho
            slip = _whole_samples(target)
            self.slips += slip
            self.zero = target - slip * SAMPLE_SLOPE
            e = 0
            increment = (rho * gain) >> 8
        elif jump:
            # the whole error is stepped, because the next passes are framed to this window
            step = e
            self.step_sum += step
            self.steps.append(((seq + 2) % (1 << 16), step))
            e = 0
            increment = 0
            self.step_jump = (step * JUMP_GAIN[self.bw6] + (1 << 7)) >> 8
            out["step"] = step
        elif fast:
            slip = _whole_samples(e + 2 * rho)
            self.slips += slip
            e -= slip * SAMPLE_SLOPE
            increment = (rho * gain) >> 8
        elif hold:
            increment = 0
        else:
            if e > SLIP_LIMIT:
                slip = 1
            elif e < -SLIP_LIMIT:
                slip = -1
            self.slips += slip
            e -= slip * SAMPLE_SLOPE
            if pullin and self.fast_seq is None:
                increment = 0
            elif pullin:
                increment = (rho << 12) >> cfg["sl_ki_shift"]
            else:
                increment = ((rho << 12) + (e << 9)) >> cfg["sl_ki_shift"]
        if len(self.steps) > STEP_RECORDS:
            raise RuntimeError("more than %d position steps recorded" % STEP_RECORDS)
        self.integral_c = _sat(self.integral_c + increment, 28)
        damping = 0 if pullin or settling else (e << 4) >> cfg["sl_kp_shift"]
        self.step_corr = _sat(self.integral_c + damping, 28)
        out.update(slip=slip, rho=rho, sigma=sigma, drift=drift, gamma=gamma, e=e, settling=settling, jump=jump,
                   second=jump and second, pullin=pullin, zero=self.zero,
                   step_jump=self.step_jump)
        return out

    # -------------------------------------------------------------------------
    # Carrier loop
    # -------------------------------------------------------------------------
    def _take_frequency(self, seq, d, ng):
        """Start or restart update: the whole frequency of the step d at once."""
        self.carrier_seq = seq
        self.carrier_d = d
        self.theta = 0
        gain = FREQUENCY_GAIN[(self.bw6, ng == 32)]
        self.integral_f = _sat(self.integral_f + ((d * gain) >> 4), 40)
        self.word_loop = _sat(self.integral_f, 40) >> 16

    def _carrier(self, seq, cpe, ng, clock):
        cfg = self.cfg
        prev_seq, prev_cpe = self.reference
        m = (seq - prev_seq) % (1 << 16)
        d = _signed(cpe - prev_cpe - m * expected_step(cfg["window_start"], ng), 16)
        self.reference = (seq, cpe)
        clock["d"] = d

        # one start per reference: the fast update at a small drift, or the first free one
        # once the clock loop has settled
        after_start = self.carrier_started and 1 <= (seq - self.carrier_seq) % (1 << 16) <= 2
        stepped = clock["taken"] or clock["jump"]
        early = (clock["fast"] and m == 1 and abs(clock["rho"]) <= EARLY_START_LIMIT and
                 abs(d) <= EARLY_START_LIMIT)
        settled = self.settled and m == 1 and not stepped
        if not self.carrier_started and (early or settled):
            self.carrier_started = True
            self._take_frequency(seq, d, ng)
            clock["carrier"] = "early start" if early else "settled start"
            return
        if not self.carrier_started or after_start or stepped:
            # the symbol after a start, measured with the same word, can confirm it
            confirm = (self.carrier_started and not stepped and m == 1 and self.settled and
                       (seq - self.carrier_seq) % (1 << 16) == 1 and
                       abs(d - self.carrier_d) <= SETTLE_STEP)
            self.pullin_done = self.pullin_done or confirm
            clock["carrier"] = "hold"
            return
        if not self.pullin_done and m == 1 and abs(d) > SETTLE_STEP:
            self._take_frequency(seq, d, ng)
            clock["carrier"] = "restart"
            return
        self.pullin_done = self.pullin_done or (m == 1 and self.settled and
                                                abs(d) <= SETTLE_STEP)
        self.theta = _sat(self.theta + d, 20)
        self.integral_f = _sat(self.integral_f + ((self.theta << 16) >> cfg["cl_ki_shift"]), 40)
        self.word_loop = _sat(self.integral_f + ((self.theta << 13) >> cfg["cl_kp_shift"]),
                              40) >> 16
