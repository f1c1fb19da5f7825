#!/usr/bin/env python3
# =============================================================================
# seq_model.py : sequencer walk scenarios and their expected states
# =============================================================================
import argparse
import random

IDLE, AGC, TIMING, CFO, FRAME, PULLIN, FILL, LOCKED = range(8)
NAMES = ["IDLE", "AGC", "TIMING", "CFO", "FRAME", "PULLIN", "FILL", "LOCKED"]
EV_TIMEOUT, EV_LOCK, EV_LOST = 6, 7, 8
CLOSED = (PULLIN, FILL, LOCKED)
NEXT = {TIMING: CFO, CFO: FRAME, FRAME: PULLIN, PULLIN: FILL, FILL: LOCKED}


# -----------------------------------------------------------------------------
# Sequencer rules
# -----------------------------------------------------------------------------
class Sequencer:
    def __init__(self):
        self.timeouts = dict(agc=4, timing=6, cfo=8, frame=8, pullin=8, fill=12)
        self.gi128 = False
        self.manual = False
        self.release_from = 0
        self.start()

    def start(self):
        self.state = LOCKED if self.manual else AGC
        self.run_start()
        self.release_open = False

    def run_start(self):
        self.sample = 0
        self.dwell = 0
        self.boundaries = 0

    def period(self):
        return 4096 + (32 if self.gi128 else 64)

    def timeout_of(self, state):
        return {AGC: "agc", TIMING: "timing", CFO: "cfo", FRAME: "frame", PULLIN: "pullin",
                FILL: "fill"}.get(state)

    def expires(self, state):
        value = self.timeouts[self.timeout_of(state)]
        return value != 0 and self.dwell + 1 == value

    def boundary_outcome(self, status):
        """State after a boundary now, and whether it advances, times out or loses lock."""
        s = self.state
        all_locked = status["tl"] and status["fl"] and status["frl"]
        since = self.dwell + 1
        if s == LOCKED:
            return (AGC, False, False, True) if (not self.manual and not all_locked) else \
                (s, False, False, False)
        if s not in NEXT:
            return s, False, False, False
        advance = {TIMING: True,
                   CFO: status["int"],
                   FRAME: status["frl"],
                   PULLIN: since >= 2 and status["tl"] and status["ls"],
                   FILL: since >= 4 and all_locked}[s]
        if advance:
            return NEXT[s], True, False, False
        if s == FILL and not (status["tl"] and status["frl"]):
            return AGC, False, False, True
        if self.expires(s):
            return AGC, False, True, False
        return s, False, False, False

    def step(self, boundary, status):
        """One elementary sample. Returns (restart, events)."""
        events = set()
        restart = False
        tick = self.sample > 0 and self.sample % self.period() == 0
        if self.manual or self.state == IDLE:
            pass
        elif self.state == AGC:
            if tick:
                if status["settled"]:
                    self.state, self.dwell = TIMING, 0
                elif self.expires(AGC):
                    restart = True
                    events.add(EV_TIMEOUT)
                else:
                    self.dwell = min(self.dwell + 1, 255)
        elif boundary:
            new, advance, timeout, lost = self.boundary_outcome(status)
            if advance:
                if new == FRAME:
                    self.release_open = True
                    self.release_from = self.boundaries % 65536
                if new == LOCKED:
                    events.add(EV_LOCK)
                self.state, self.dwell = new, 0
            elif timeout or lost:
                restart = True
                events.add(EV_TIMEOUT if timeout else EV_LOST)
            else:
                self.dwell = min(self.dwell + 1, 255)
        elif tick and self.state == TIMING:
            if self.expires(TIMING):
                restart = True
                events.add(EV_TIMEOUT)
            else:
                self.dwell = min(self.dwell + 1, 255)
        if boundary:
            self.boundaries += 1
        self.action_index = self.sample
        self.sample += 1
        if restart:
            self.state = AGC
            self.release_open = False
            self.run_start()
        return restart, events

    def loops_open(self):
        return self.manual or not (self.state in CLOSED or (self.state == FRAME and self.dwell))



# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
def scenarios(rng):
    """Each scenario: settings and a list of (samples, boundary spacing, status) segments."""
    out = []

    def status(settled=0, integer=0, tl=0, fl=0, frl=0, ls=0):
        return dict(settled=settled, int=integer, tl=tl, fl=fl, frl=frl, ls=ls)

    # the whole walk, then lock lost after hysteresis
    out.append(dict(name="walk", gi128=False, timeouts=None, segments=[
        (9000, None, status()),
        (3000, None, status(settled=1)),
        (4160 * 2 + 100, 1000, status(settled=1)),
        (4160 * 3, 1000, status(settled=1, integer=1)),
        (4160 * 2, 1000, status(settled=1, integer=1, frl=1)),
        (4160 * 3, 1000, status(settled=1, integer=1, frl=1, tl=1, fl=1)),
        (4160 * 2, 1000, status(settled=1, integer=1, frl=1, tl=1, ls=1)),
        (4160 * 8, 4160, status(settled=1, integer=1, frl=1, tl=1, fl=1, ls=1)),
        (4160 * 2, 4160, status(settled=1, integer=1, frl=1, tl=1, fl=0, ls=1)),
        (4160 * 2, 4160, status()),
    ]))
    # every timeout, each from its own state
    out.append(dict(name="agc_timeout", gi128=True, timeouts=dict(agc=3), segments=[
        (4128 * 8 + 7, None, status()),
    ]))
    out.append(dict(name="timing_timeout", gi128=False, timeouts=dict(timing=2), segments=[
        (4160 * 6, None, status(settled=1)),
    ]))
    out.append(dict(name="cfo_timeout", gi128=False, timeouts=dict(cfo=3), segments=[
        (4160, None, status(settled=1)),
        (4160 * 10, 4160, status(settled=1)),
    ]))
    out.append(dict(name="frame_timeout", gi128=False, timeouts=dict(frame=2), segments=[
        (4160, None, status(settled=1)),
        (4160 * 10, 4160, status(settled=1, integer=1, tl=1, fl=1)),
    ]))
    out.append(dict(name="pullin_timeout", gi128=True, timeouts=dict(pullin=3), segments=[
        (4128, None, status(settled=1)),
        (4128 * 12, 4128, status(settled=1, integer=1, frl=1, tl=1)),
    ]))
    out.append(dict(name="fill_timeout", gi128=False, timeouts=dict(fill=5), segments=[
        (4160, None, status(settled=1)),
        (4160 * 6, 4160, status(settled=1, integer=1, frl=1, tl=1, fl=1, ls=1)),
        (4160 * 8, 4160, status(settled=1, integer=1, tl=1, fl=1, ls=1)),
    ]))
    # a timeout of 0 never expires, boundaries in AGC are ignored
    out.append(dict(name="no_timeout", gi128=False,
                    timeouts=dict(agc=0, timing=0, cfo=0, frame=0, pullin=0, fill=0),
                    segments=[
                        (4160 * 5, 777, status()),
                        (4160 * 4, None, status(settled=1)),
                        (4160 * 4, 2000, status(settled=1)),
                        (4160 * 4, 2000, status(settled=1, integer=1)),
                        (4160 * 4, 2000, status(settled=1, integer=1, tl=1, fl=1)),
                    ]))
    # boundary on a period tick in TIMING, and random statuses with short timeouts
    out.append(dict(name="tick_boundary", gi128=False, timeouts=dict(timing=1), segments=[
        (4160, None, status(settled=1)),
        (4160 * 3, 4160, status(settled=1)),
    ]))
    segments = []
    for _ in range(60):
        segments.append((rng.randint(500, 6000), rng.choice([None, 600, 1500, 4160]),
                         status(*[rng.random() < p for p in (0.7, 0.6, 0.8, 0.8, 0.8, 0.7)])))
    out.append(dict(name="random", gi128=False,
                    timeouts=dict(agc=2, timing=3, cfo=4, frame=3, pullin=5, fill=6),
                    segments=segments))
    return out


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--out", default="seq_cases.txt")
    ap.add_argument("--seed", type=int, default=7)
    opts = ap.parse_args()
    rng = random.Random(opts.seed)
    counts = dict(restarts=0, timeouts=0, locks=0, lost=0, states=set())
    with open(opts.out, "w") as fh:
        for case in scenarios(rng):
            seq = Sequencer()
            seq.gi128 = case["gi128"]
            if case["timeouts"]:
                seq.timeouts.update(case["timeouts"])
            t = seq.timeouts
            fh.write("R %d %d %d %d %d %d %d %s\n" % (
                int(seq.gi128), t["agc"], t["timing"], t["cfo"], t["frame"], t["pullin"],
                t["fill"], case["name"]))
            seq.start()
            for samples, spacing, st in case["segments"]:
                for index in range(samples):
                    boundary = spacing is not None and index % spacing == spacing // 3
                    restart, events = seq.step(boundary, st)
                    counts["states"].add(seq.state)
                    counts["restarts"] += restart
                    counts["timeouts"] += EV_TIMEOUT in events
                    counts["locks"] += EV_LOCK in events
                    counts["lost"] += EV_LOST in events
                    mask = sum(1 << e for e in events)
                    fh.write("S %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n" % (
                        int(boundary), st["settled"], st["int"], st["tl"], st["fl"], st["frl"],
                        seq.state, int(seq.loops_open()), seq.action_index,
                        int(restart), mask, int(seq.release_open), seq.release_from,
                        int(boundary or restart or bool(events)), int(seq.boundaries > 0),
                        int(st["ls"])))
    print("FIGURE seq_model_restarts %d" % counts["restarts"])
    print("FIGURE seq_model_timeouts %d" % counts["timeouts"])
    print("FIGURE seq_model_locks %d" % counts["locks"])
    print("FIGURE seq_model_lock_lost %d" % counts["lost"])
    missing = [NAMES[s] for s in range(1, 8) if s not in counts["states"]]
    if missing:
        print("FAIL states never reached: %s" % " ".join(missing))
        return 1
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
