#!/usr/bin/env python3
# =============================================================================
# lock_model.py : lock detector cases and their expected flags
# =============================================================================
import argparse
import random

PREAMBLE_RUN_MAX = 16


def signed16(value):
    value %= 65536
    return value - 65536 if value >= 32768 else value


class Detector:
    def __init__(self):
        self.good = self.bad = 0
        self.locked = False

    def judge(self, verdict, lock_count, loss_count):
        if verdict == "good":
            self.good, self.bad = min(self.good + 1, 15), 0
            if self.good >= max(lock_count, 1):
                self.locked = True
        elif verdict == "bad":
            self.bad, self.good = min(self.bad + 1, 15), 0
            if self.bad >= max(loss_count, 1):
                self.locked = False


class Lock:
    def __init__(self, cfg):
        self.cfg = cfg
        self.clear()

    def clear(self):
        self.ratio = None
        self.previous = None
        self.preamble_run = 0
        self.phase_error = 0
        self.timing, self.freq, self.frame = Detector(), Detector(), Detector()

    def step(self, sym):
        cfg = self.cfg
        t = "neutral"
        if self.ratio is not None and self.ratio[0] == sym["seq"]:
            t = "good" if self.ratio[1] >= cfg["guard"] else "bad"
        f = "neutral"
        q = "neutral"
        if sym["preamble"]:
            self.preamble_run = min(self.preamble_run + 1, 31)
            if self.preamble_run > PREAMBLE_RUN_MAX:
                f = "bad"
        else:
            self.preamble_run = 0
            if sym["decided"]:
                f = "good" if sym["agree"] else "bad"
            if sym["cpe_valid"]:
                if self.previous is not None:
                    ng = 32 if sym["gi128"] else 64
                    step = (-16 * (cfg["window_start"] + 1704) * ng) % 65536
                    distance = (sym["seq"] - self.previous[1]) % 65536
                    error = signed16(sym["cpe"] - self.previous[0] - distance * step)
                    self.phase_error = error
                    q = "good" if abs(error) <= cfg["lock"] else "bad"
                self.previous = (sym["cpe"], sym["seq"])
        for det, verdict in ((self.timing, t), (self.freq, q), (self.frame, f)):
            det.judge(verdict, cfg["lock_count"], cfg["loss_count"])
        return f == "bad" and sym["preamble"]


def build(rng, cases):
    lines = []
    run_bad = 0
    run_losses = 0
    for case in range(cases):
        cfg = dict(window_start=rng.randint(96, 1045072), guard=rng.randint(20000, 50000),
                   lock=rng.choice([64, 400, 1024, 4000]), lock_count=rng.randint(0, 6),
                   loss_count=rng.randint(0, 8))
        lines.append("C %d %d %d %d %d" % (cfg["window_start"], cfg["guard"], cfg["lock"],
                                            cfg["lock_count"], cfg["loss_count"]))
        model = Lock(cfg)
        seq = rng.randint(0, 65535)
        gi128 = rng.randint(0, 1)
        cpe = rng.randint(0, 65535)
        ng = 32 if gi128 else 64
        step = (-16 * (cfg["window_start"] + 1704) * ng) % 65536
        # quality drifts in runs so that the flags both lock and unlock
        quality = 0.9
        burst = 0
        for n in range(rng.randint(60, 160)):
            if rng.random() < 0.08:
                quality = rng.choice([0.05, 0.5, 0.95, 1.0])
            # preamble runs around the limit, as a lost signal or a jump gives
            if burst == 0 and rng.random() < 0.04:
                burst = rng.choice([rng.randint(1, 8), rng.randint(14, 19), rng.randint(20, 40)])
            if rng.random() < 0.02:
                lines.append("X")
                model.clear()
            advance = 1 if rng.random() < 0.9 else rng.randint(2, 5)
            seq = (seq + advance) % 65536
            good = rng.random() < quality
            error = rng.randint(-cfg["lock"], cfg["lock"]) if good else \
                rng.choice([-1, 1]) * rng.randint(cfg["lock"] + 1, 32767)
            cpe = (cpe + advance * step + error) % 65536
            ratio_seq = seq if rng.random() < 0.9 else (seq + 1) % 65536
            ratio = rng.randint(cfg["guard"], 65535) if good else rng.randint(0, cfg["guard"] - 1)
            if rng.random() < 0.95:
                lines.append("T %d %d" % (ratio_seq, ratio))
                model.ratio = (ratio_seq, ratio)
            preamble = burst > 0 or rng.random() < 0.05
            burst = max(burst - 1, 0)
            sym = dict(seq=seq, preamble=preamble, gi128=gi128,
                       cpe_valid=rng.random() < 0.93, cpe=cpe,
                       decided=rng.random() < 0.9, agree=good)
            frame_before = model.frame.locked
            run_bad += model.step(sym)
            if sym["preamble"] and frame_before and not model.frame.locked:
                run_losses += 1
            lines.append("S %d %d %d %d %d %d %d %d %d %d %d" % (
                sym["seq"], int(sym["preamble"]), sym["gi128"], int(sym["cpe_valid"]),
                sym["cpe"], int(sym["decided"]), int(sym["agree"]), int(model.timing.locked),
                int(model.freq.locked), int(model.frame.locked), model.phase_error % 65536))
    return lines, run_bad, run_losses


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--out", default="lock_cases.txt")
    ap.add_argument("--seed", type=int, default=10)
    ap.add_argument("--cases", type=int, default=40)
    opts = ap.parse_args()
    lines, run_bad, run_losses = build(random.Random(opts.seed), opts.cases)
    with open(opts.out, "w") as fh:
        fh.write("\n".join(lines) + "\n")
    flags = [l.split()[8:11] for l in lines if l.startswith("S")]
    changes = sum(1 for a, b in zip(flags, flags[1:]) if a != b)
    print("FIGURE lock_model_symbols %d" % len(flags))
    print("FIGURE lock_model_flag_changes %d" % changes)
    print("FIGURE lock_model_long_run_preambles %d" % run_bad)
    print("FIGURE lock_model_frame_losses_in_runs %d" % run_losses)
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
