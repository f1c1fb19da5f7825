# =============================================================================
# bt_seq.py : bit-true automatic acquisition and tracking
# =============================================================================

import numpy as np

from . import bt_acq
from . import bt_chain
from . import bt_fe
from . import bt_fft
from . import bt_loop
from . import bt_pilot
from . import bt_ts
from . import c2

STATES = ("IDLE", "AGC", "TIMING", "CFO", "FRAME", "PULLIN", "FILL", "LOCKED")
CLOSED = ("PULLIN", "FILL", "LOCKED")
NCO_LEAD = 16
AGC_BLOCK = 1024

# Preamble run above which a preamble is bad for the frame detector
PREAMBLE_RUN_LIMIT = 16

# Register reset values, used where the configuration leaves a field out
DEFAULTS = {
    "guard_threshold": 39322,
    "lock_threshold":  0x0400,
    "lock_count":      3,
    "loss_count":      4,
    "timeout_agc":     4,
    "timeout_timing":  6,
    "timeout_cfo":     8,
    "timeout_frame":   8,
    "timeout_pullin":  32,
    "timeout_fill":    12,
    "release_hold":    0,
    "cl_kp_shift":     4,
    "cl_ki_shift":     10,
    "sl_kp_shift":     6,
    "sl_ki_shift":     12,
    "agc_target":      4096,
}


def _later_or_same(seq, first):
    return ((seq - first) & 0xFFFF) < 0x8000


# -----------------------------------------------------------------------------
# Lock detector
# -----------------------------------------------------------------------------
class LockDetector:
    def __init__(self, lock_count, loss_count):
        self.lock_count = max(1, lock_count)
        self.loss_count = max(1, loss_count)
        self.good = 0
        self.bad = 0
        self.locked = False

    def judge(self, verdict):
        """verdict True (good), False (bad) or None (neutral)."""
        if verdict is None:
            return
        if verdict:
            self.good += 1
            self.bad = 0
        else:
            self.bad += 1
            self.good = 0
        if self.good >= self.lock_count:
            self.locked = True
        if self.bad >= self.loss_count:
            self.locked = False


# -----------------------------------------------------------------------------
# One run of units 2, 3, 6 and 7 from a reset or restart
# -----------------------------------------------------------------------------
class Run:
    def __init__(self, chain, index, start):
        cfg = chain.cfg
        self.chain = chain
        self.cfg = cfg
        self.index = index
        self.start = start
        self.fe = bt_fe.Stream(chain.in_i[start:], chain.in_q[start:], cfg, 0,
                               bt_fe.NOMINAL_STEP[bool(cfg["bw6"])])
        self.ts = bt_ts.TimeSync(cfg["guard_auto"], cfg["gi128"], cfg["guard_threshold"])
        self.period = c2.FFT_N + c2.guard_len(cfg["gi128"])
        self.next_tick = self.period
        self.framer = None
        self.ng = None
        self.frac = 0
        self.placed = {}
        self.last_placed = None

        # sequencer
        self.state = "AGC"
        self.count = 0
        self.release_from = None
        self.drain_from = None
        self.pullin_at = None
        self.fill_at = None

        # acquisition, loops and lock detectors
        self.acq = bt_acq.Descriptors(False, 0)
        self.search = bt_acq.IntSearch()
        self.loops = bt_loop.Loops(cfg)
        self.post = None                 # (boundary seq, word, step correction, position step)
        self.in_use = (0, 0)
        self.locks = {name: LockDetector(cfg["lock_count"], cfg["loss_count"])
                      for name in ("timing", "freq", "frame")}
        self.freq_ref = None
        self.preamble_run = 0

    # -------------------------------------------------------------------------
    # Helpers
    # -------------------------------------------------------------------------
    def input_of(self, n):
        """Absolute input sample of the position of elementary sample n (n <= produced)."""
        pos = self.fe.next_pos if n == self.fe.produced else int(self.fe.pos[n])
        return self.start + (pos >> bt_fe.STEP_FRAC)

    def log(self, event, n, seq=None, **extra):
        entry = {"event": event, "run": self.index, "n": n, "input": self.input_of(n),
                 "seq": seq, "state": self.state}
        entry.update(extra)
        self.chain.events.append(entry)

    def enter(self, state, n, seq=None):
        old = self.state
        self.state = state
        self.count = 0
        self.log("STATE", n, seq, previous=old)

    def agc_settled(self, n):
        """Flag of the last 1024-output block that ended before sample n."""
        blocks = n // AGC_BLOCK
        if blocks == 0:
            return False
        lo = (blocks - 1) * AGC_BLOCK
        o_i = self.fe.o_i[lo:lo + AGC_BLOCK]
        o_q = self.fe.o_q[lo:lo + AGC_BLOCK]
        mean = int(np.sum(o_i * o_i + o_q * o_q)) >> 10
        target = self.cfg["agc_target"] ** 2
        return target - (target >> 2) <= mean <= target + (target >> 2)

    def locked(self, *names):
        return all(self.locks[name].locked for name in names)

    # -------------------------------------------------------------------------
    # Main step: advance to the next window end, period tick or boundary
    # -------------------------------------------------------------------------
    def step(self):
        """None, ("end",) or ("restart", input sample J, reason, action sample, seq)."""
        targets = [self.ts.next_end()[0] + 1, self.next_tick]
        if self.framer is not None:
            targets.append(self.framer.next_boundary())
        target = min(targets)
        if self.fe.produce(target) < target:
            return ("end",)
        n = target

        for result in self.ts.advance(self.fe.o_i, self.fe.o_q, n):
            if result["acquired"]:
                self.on_guard(result)

        tick = n == self.next_tick
        if tick:
            self.next_tick += self.period
        boundary = self.framer is not None and n == self.framer.next_boundary()
        if not tick and not boundary:
            return None

        # a boundary or mark is reported after the strobe of its own sample, so it waits for
        # sample n itself, whose advance the correction at this boundary sets
        if not self.fe.next_formed():
            return ("end",)

        seq = self.framer.next_seq if boundary else None
        reason = self.sequencer(n, tick, boundary, seq)
        if reason is not None:
            return ("restart", self.start + (self.fe.next_pos >> bt_fe.STEP_FRAC) + NCO_LEAD,
                    reason, n, seq)
        if boundary:
            self.on_boundary(n)
        return None

    # -------------------------------------------------------------------------
    # Guard found: framing starts
    # -------------------------------------------------------------------------
    def on_guard(self, result):
        status = result["status"]
        self.ng = 32 if status["gi128"] else 64
        self.frac = status["frac_cfo"]
        self.log("GUARD", result["end"], ratio=result["R"], timing=status["timing"],
                 frac_cfo=status["frac_cfo"], gi128=status["gi128"])
        backoff = self.ng // 16
        earliest = result["end"] + 1 + self.ng // 2
        first = bt_ts.first_guard(earliest, status["timing"] - backoff, self.ng)
        self.framer = bt_ts.Framer(self.ng, first + self.ng + backoff, backoff)

    # -------------------------------------------------------------------------
    # Sequencer at an action point
    # -------------------------------------------------------------------------
    def sequencer(self, n, tick, boundary, seq):
        """State walk at sample n; returns the restart reason or None."""
        cfg = self.cfg
        state = self.state
        if state == "AGC":
            if not tick:
                return None
            if self.agc_settled(n):
                self.enter("TIMING", n)
                return None
            return self.expire(n, cfg["timeout_agc"], seq)
        if state == "TIMING":
            if boundary:
                self.enter("CFO", n, seq)
                return None
            return self.expire(n, cfg["timeout_timing"], seq)
        if not boundary:
            return None
        k = seq
        if state == "CFO":
            if self.search.valid:
                self.release_from = seq
                self.enter("FRAME", n, seq)
                return None
            return self.expire(n, cfg["timeout_cfo"], seq)
        if state == "FRAME":
            if self.locked("frame"):
                self.pullin_at = k
                self.enter("PULLIN", n, seq)
                return None
            return self.expire(n, cfg["timeout_frame"], seq)
        if state == "PULLIN":
            if k >= self.pullin_at + 2 and self.locked("timing") and self.loops.pullin_done:
                self.fill_at = k
                self.drain_from = (k + cfg["release_hold"]) & 0xFFFF
                self.enter("FILL", n, seq)
                return None
            return self.expire(n, cfg["timeout_pullin"], seq)
        if state == "FILL":
            if k >= self.fill_at + 4 and self.locked("timing", "freq", "frame"):
                self.enter("LOCKED", n, seq)
                self.log("LOCK", n, seq)
                return None
            if not self.locked("timing", "frame"):
                self.log("LOCK_LOST", n, seq)
                return "LOCK_LOST"
            return self.expire(n, cfg["timeout_fill"], seq)
        if state == "LOCKED" and not self.locked("timing", "freq", "frame"):
            self.log("LOCK_LOST", n, seq)
            return "LOCK_LOST"
        return None

    def expire(self, n, timeout, seq):
        self.count += 1
        if timeout and self.count >= timeout:
            self.log("TIMEOUT", n, seq)
            return "TIMEOUT"
        return None

    # -------------------------------------------------------------------------
    # Boundary: correction, placement and the decision of the previous symbol
    # -------------------------------------------------------------------------
    def on_boundary(self, n):
        seq = self.framer.next_seq
        self.fe.dc_boundary(seq, (self.fe.next_pos >> bt_fe.STEP_FRAC) + NCO_LEAD,
                            self.ng == 32)
        window_word = self.in_use[0]
        if self.post is not None and self.post[0] == seq:
            _, word, corr, jump = self.post
            self.post = None
            self.fe.set_step(n, bt_fe.NOMINAL_STEP[bool(self.cfg["bw6"])] + corr, jump)
            self.fe.set_word((self.fe.next_pos >> bt_fe.STEP_FRAC) + NCO_LEAD, word)
            self.in_use = (word, corr)
        place = self.framer.take()
        place["run"] = self.index
        place["ng"] = self.ng
        if place["slip"]:
            self.log("SLIP", n, seq, late=place["slip"] > 0, woff=place["woff"])
        self.placed[seq] = place
        previous = self.last_placed
        self.last_placed = place

        # the fractional offset enters the word at the first boundary, the step stays
        if previous is None:
            self.loops.frac = self.frac
            word = self.loops.word()
            self.fe.set_word((self.fe.next_pos >> bt_fe.STEP_FRAC) + NCO_LEAD, word)
            self.in_use = (word, self.in_use[1])
        else:
            self.decide(self.locate(previous), window_word)

    def decide(self, place, window_word=None):
        """Decision of one framed symbol, unless an FFT overrun lost it.

        window_word is the word that advanced the symbol's window, None when the boundary
        after it is never reported.
        """
        if place["seq"] in self.chain.drop_seqs:
            place["decided"] = True
            self.chain.lost.append(place["seq"])
            return
        self.probe_pass(place, window_word)

    def locate(self, place):
        pos = int(self.fe.pos[place["useful"]])
        place["input_start"] = self.start + (pos >> bt_fe.STEP_FRAC)
        place["input_position"] = self.start + pos / float(1 << bt_fe.STEP_FRAC)
        return place

    def samples(self, place):
        return bt_ts.window(self.fe.o_i, self.fe.o_q, place)

    def probe_pass(self, place, window_word=None):
        """Probe pass, release decision, loop update and lock report of one symbol."""
        cfg = self.cfg
        chain = self.chain
        seq = place["seq"]
        place["decided"] = True
        gi128 = place["ng"] == 32
        sym_i, sym_q = self.samples(place)
        mant_r, mant_i, exponent, _ = bt_fft.transform(sym_i, sym_q)
        pre, _, _ = bt_acq.preamble_vote(mant_r, mant_i, chain.cps, cfg["preamble_threshold"])
        comb = None if pre else bt_acq.comb_check(mant_r, mant_i, cfg, gi128)[0]
        # the loop's pass takes the live hold of the word in use from J of the boundary after
        # the symbol, which has been set at this point, and the core the terms of the word
        # that advanced the symbol's own window
        live_terms = bt_fe.hold_terms(self.in_use[0], self.fe.bw6, self.fe.window_start, gi128)
        loop_cps, loop_signs = bt_chain.loop_pilots(chain.cps, chain.cp_signs,
                                                    bt_chain.held_cell(cfg, live_terms[0]))
        held_terms = None if window_word is None else \
            bt_fe.hold_terms(window_word, self.fe.bw6, self.fe.window_start, gi128)
        held_at = None if held_terms is None else bt_chain.held_cell(cfg, held_terms[0])
        # q and the entry flag change only at J and J - 1, and the mixer stands between J of the symbol's own boundary
        # and J of the next one here, while the window's last output can lie past the latter
        zone = None if window_word is None else \
            bt_fe.zone_terms(self.fe.age_at(self.fe.mixed - 1), window_word, self.fe.bw6,
                             self.fe.window_start, gi128, self.fe.entered_at(self.fe.mixed - 1))
        pilots = bt_loop.measure(mant_r, mant_i, loop_cps, loop_signs, place["woff"],
                                 self.loops.frame_woff, self.loops.frame_pilots,
                                 chain.cpe_previous)

        # a pass released as a preamble never serves the consistency test of the next one
        if not pre:
            chain.cpe_previous = pilots["state"]

        # integer offset search
        m_star, confirmed = self.search.symbol(seq, mant_r, mant_i, chain.cps,
                                               cfg["preamble_threshold"])
        if confirmed:
            self.loops.int_cfo = self.search.int_cfo
            self.log("INT_CFO", self.fe.produced, seq, int_cfo=self.search.int_cfo)

        # judged from F, drained from R unless the symbol's own ratio is low
        judged = (self.release_from is not None and
                  _later_or_same(seq, self.release_from))
        held = judged and not (self.drain_from is not None and
                               _later_or_same(seq, self.drain_from))
        report = self.ratio_report(place, gi128) if judged else None
        ratio = None if report is None else report[0]
        ratio_low = judged and not held and ratio is not None and \
            ratio < cfg["guard_threshold"]
        released = judged and not held and not ratio_low
        if not judged:
            outcome = "unjudged"
        elif held:
            outcome = "held"
        elif ratio_low:
            outcome = "ratio"
        else:
            outcome = "drained"
        cpe = pilots["cpe"]
        desc = self.acq.release(seq, pre, cfg["rc_enable"], gi128, exponent,
                                cpe=cpe or 0, woff=place["woff"], comb=comb,
                                drop=not released, remeasure=not judged or ratio_low)
        record = {"seq": seq, "run": place["run"], "preamble": pre, "desc": desc,
                  "exponent": exponent, "mant": (mant_r, mant_i), "comb": comb,
                  "int_vote": m_star, "cpe": cpe, "slope": pilots["slope"],
                  "slope_framed": pilots["slope_framed"],
                  "woff": place["woff"], "boundary": place["boundary"],
                  "useful": place["useful"], "input_start": place["input_start"],
                  "input_position": place["input_position"], "released": released,
                  "judged": judged, "outcome": outcome, "state": self.state}
        chain.probed.append(record)
        if judged:
            chain.judged.append(record)
            self.judge(record, report, gi128)
        if released:
            chain.released.append(record)
            record["held_cell"] = held_at
            record["held_terms"] = held_terms
            record["zone"] = zone
            for owner, report, run in chain.back.symbol(record):
                # the reports of an earlier run arrive before this run frames a symbol
                if run == self.index:
                    self.fe.dc_report(owner, *report)

        # loops, and the post of every decision for b_(s+2)
        if self.last_placed is None or self.last_placed["seq"] != ((seq + 1) & 0xFFFF):
            return
        jump = 0
        closed = self.state in CLOSED or (self.state == "FRAME" and
                                          _later_or_same(seq, self.release_from))
        if not closed:
            self.loops.open()
        elif not pre and cpe is not None:
            slip = self.loops.update(seq, cpe, pilots["slope"], place["woff"],
                                     c2.guard_len(gi128), pilots["coarse"],
                                     pilots["slope_framed"], pilots["drift"],
                                     pilots["pilots"])
            if slip:
                self.framer.request_slip(slip > 0, abs(slip))
            jump = self.loops.step_jump
            record["loop"] = dict(self.loops.last)
        self.post = ((seq + 2) & 0xFFFF, self.loops.word(), self.loops.step_corr, jump)

    def ratio_report(self, place, gi128):
        """(ratio, peak offset) of a framed symbol, or None when its input stops first.

        The ratio is taken at the last useful sample, past the window by the back-off.
        """
        last = place["useful"] + c2.FFT_N - 1
        if self.fe.produce(last + 3) > last + 2:
            return bt_ts.symbol_report(self.fe.o_i, self.fe.o_q, c2.guard_len(gi128), last)
        return None

    def judge(self, record, report, gi128):
        cfg = self.cfg
        ng = c2.guard_len(gi128)
        r = None if report is None else report[0]
        self.locks["timing"].judge(None if r is None else r >= cfg["guard_threshold"])
        record["ratio"] = r
        record["peak_offset"] = None if report is None else report[1]

        if record["preamble"]:
            self.preamble_run += 1
            self.locks["freq"].judge(None)
            self.locks["frame"].judge(False if self.preamble_run > PREAMBLE_RUN_LIMIT else None)
            record["preamble_run"] = self.preamble_run
            record["locks"] = {name: det.locked for name, det in self.locks.items()}
            return
        self.preamble_run = 0

        cpe = record["cpe"]
        verdict = None
        if cpe is not None and self.freq_ref is not None:
            prev_seq, prev_cpe = self.freq_ref
            eps = bt_loop.expected_step(cfg["window_start"], ng)
            e = (cpe - prev_cpe - ((record["seq"] - prev_seq) & 0xFFFF) * eps) % (1 << 16)
            e = e - (1 << 16) if e >= 1 << 15 else e
            record["phase_error"] = e
            verdict = abs(e) <= cfg["lock_threshold"]
        if cpe is not None:
            self.freq_ref = (record["seq"], cpe)
        self.locks["freq"].judge(verdict)
        comb = record["comb"]
        self.locks["frame"].judge(None if comb is None else comb == record["desc"]["lidx"] % 4)
        record["locks"] = {name: det.locked for name, det in self.locks.items()}


# -----------------------------------------------------------------------------
# Whole receiver over the input
# -----------------------------------------------------------------------------
class Chain:
    def __init__(self, in_i, in_q, cfg, drop_seqs=(), equalize=True):
        self.cfg = dict(DEFAULTS, **cfg)
        self.back = bt_chain.BackEnd(self.cfg, equalize)
        self.drop_seqs = set(drop_seqs)
        self.lost = []
        self.in_i = np.asarray(in_i, dtype=np.int64)
        self.in_q = np.asarray(in_q, dtype=np.int64)
        self.cps, self.cp_signs = bt_pilot.cp_list(self.cfg)
        self.cpe_previous = None         # previous pass of the CPE consistency test
        self.events = []
        self.probed = []
        self.judged = []
        self.released = []
        self.clips = 0
        self.runs = []

    def go(self, n_symbols=None):
        run = self.new_run(0, "IDLE")
        while n_symbols is None or len(self.released) < n_symbols:
            outcome = run.step()
            if outcome is None:
                continue
            if outcome[0] == "end":
                last = run.last_placed
                if last is not None and not last.get("decided") and \
                        bt_ts.window_end(last) <= run.fe.produced:
                    run.decide(run.locate(last))
                self.clips += run.fe.clips
                break
            _, start, reason, n, _ = outcome
            run.fe.produce(n + 1)
            self.clips += run.fe.clips

            # a symbol framed whole before the action point is dropped and changes nothing,
            # but its pass opens after the loop's restart and serves the first pass of the
            # new run in the CPE consistency test
            self.cpe_previous = None
            last = run.last_placed
            if last is not None and not last.get("decided") and \
                    bt_ts.window_end(last) <= n:
                last["decided"] = True
                self.probed.append({"seq": last["seq"], "run": run.index, "released": False,
                                    "judged": False, "outcome": "stale", "old_run": True})
                self.cpe_previous = self.stale_pass(run, last)
            previous = run.state
            run = self.new_run(start, previous)
            run.log("RESTART", 0, reason=reason)
        return self

    def stale_pass(self, run, place):
        """Consistency state of the pass of a stale symbol, whose beats meet the hold decision
        of the restarted front end: word 0 and the guard in use before the first framed
        boundary."""
        cfg = self.cfg
        sym_i, sym_q = run.samples(place)
        mant_r, mant_i, _, _ = bt_fft.transform(sym_i, sym_q)
        terms = bt_fe.hold_terms(0, cfg["bw6"], cfg["window_start"], bt_fe.initial_guard(cfg))
        spans, signs = bt_chain.loop_pilots(self.cps, self.cp_signs,
                                            bt_chain.held_cell(cfg, terms[0]))
        return bt_loop.pass_state(bt_loop.pass_beats(mant_r, mant_i, spans, signs), spans)

    def new_run(self, start, previous):
        run = Run(self, len(self.runs), start)
        self.runs.append(run)
        run.log("STATE", 0, previous=previous)
        return run


def run(in_i, in_q, cfg, n_symbols=None, equalize=True, events=None, drop_seqs=(),
        probed=None):
    """Automatic-mode bit-true receiver from input sample 0 (the end of the datapath reset).

    Runs until the input ends or n_symbols symbols have been released. Returns
    (symbols, beats, clips) like the manual chain. symbols holds the drained
    symbols in release order, each a dict with seq, preamble, desc (the release
    descriptor), exponent, mant, comb, cpe, slope, woff, run (index of the run
    that framed it), boundary and useful (elementary indices within that run),
    input_start (absolute input sample at the start of its useful part) and
    input_position (the same with the Farrow fraction), state (sequencer state
    at its decision), judged, outcome (unjudged, held, ratio or drained),
    int_vote (integer search result), ratio, peak_offset, phase_error,
    preamble_run and locks (lock detector inputs and flags after it), loop
    (loop state after its update, when it made one, with walk or reference set
    for the updates before the clock reference), and after the back end cls,
    est, i, q and weight. useful is the useful start u_s, and the
    window runs from u_s - B with the back-off B = Ng/16, rotated by B.
    beats are the formatter beats of the released symbols and clips the AGC
    clip count of every run.

    drop_seqs names sequence numbers (in every run) that an FFT overrun loses:
    such a symbol is framed but never reaches the probe pass, so it is neither
    released nor dropped by the acquisition unit and leaves a gap in seq.

    When events is a list, the event log is appended to it in order. Each entry
    is a dict with event (STATE, GUARD, INT_CFO, SLIP, TIMEOUT, LOCK, LOCK_LOST or
    RESTART), run, n (elementary index within the run), input (absolute input
    sample of n), seq (symbol of the boundary, or None), state (after the event)
    and event fields: previous (STATE), ratio, timing, frac_cfo and gi128 (GUARD),
    int_cfo (INT_CFO), late and woff (SLIP), reason (RESTART).

    When probed is a list, every symbol that reached the probe pass is appended
    to it in pass order, drained or dropped. A symbol of an earlier run that a
    restart dropped has outcome stale and only seq and run.
    """
    chain = Chain(in_i, in_q, cfg, drop_seqs, equalize).go(n_symbols)
    if events is not None:
        events.extend(chain.events)
    if probed is not None:
        probed.extend(chain.probed)
    symbols = chain.released
    beats = chain.back.finish(symbols)
    return symbols, beats, chain.clips
