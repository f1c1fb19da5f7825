#!/usr/bin/env python3
# =============================================================================
# pilot_model.py : reference model and checker for the pilot generator
# =============================================================================
"""Checks a pilot testbench dump against pilot positions, classes and r_k."""
import sys

import numpy as np

# -----------------------------------------------------------------------------
# Geometry
# -----------------------------------------------------------------------------
KL1 = 3408
S0_BITS = 8 * KL1
MARGIN = 96
SPAN = KL1 + 2 * MARGIN
STEP = 6
DY = 4
NUM_NOTCH = 8
CP_INDEX = (96, 216, 306, 390, 450, 486, 780, 804, 924, 1026, 1224, 1422,
            1554, 1620, 1680, 1902, 1956, 2016, 2142, 2220, 2310, 2424, 2466,
            2736, 3048, 3126, 3156, 3228, 3294, 3366)
MARGIN_C, NULL_C, EDGE_C, CP_C, SP_C, RESERVED_C, DATA_C = range(7)
NAMES = ("MARGIN", "NULL", "EDGE", "CP", "SP", "RESERVED", "DATA")


# -----------------------------------------------------------------------------
# Sequences of (21.47)
# -----------------------------------------------------------------------------
def lfsr(length, taps, count):
    """Sequence s_n = s_(n-a) xor s_(n-b) for taps (a, b), from 'length' ones."""
    seq = [1] * length
    a, b = taps
    while len(seq) < count:
        n = len(seq)
        seq.append(seq[n - a] ^ seq[n - b])
    return np.array(seq[:count], dtype=np.uint8)


W = lfsr(10, (7, 10), KL1 // STEP)
W_PRIME = lfsr(11, (9, 11), 2047 + 20)


def check_starts():
    ok = list(W[:12]) == [1] * 10 + [0, 0]
    ok &= list(W_PRIME[:13]) == [1] * 11 + [0, 0]
    ok &= all(W_PRIME[2047:2047 + 20] == W_PRIME[:20])
    return ok


def r_block(block):
    """r over the multiples of 6 of one KL1 block."""
    out = np.zeros(KL1 // STEP, dtype=np.uint8)
    acc = 0
    for i in range(KL1 // STEP):
        k = block * KL1 + STEP * i
        wp = int(W_PRIME[k % 2047]) ^ int(W[i])
        acc = wp if i == 0 else acc ^ wp
        out[i] = acc
    return out


_BLOCKS = {}


def r_of(k):
    """r_k of any carrier, a non-multiple of 6 taking the one below."""
    base = (k // STEP) * STEP
    block = base // KL1
    if block not in _BLOCKS:
        _BLOCKS[block] = r_block(block)
    return int(_BLOCKS[block][(base % KL1) // STEP])


# -----------------------------------------------------------------------------
# Cell classes
# -----------------------------------------------------------------------------
def classes(cfg, s0_bits, lmod, gi128, rc):
    origin = cfg["ws"] - MARGIN
    span = np.arange(SPAN)
    k = origin + span
    dx = 24 if gi128 else 12
    margin = (span < MARGIN) | (span >= MARGIN + KL1)
    null = (k < cfg["kmin"]) | (k > cfg["kmax"])
    edge = (k == cfg["kmin"]) | (k == cfg["kmax"])
    for enable, start, stop in cfg["notch"]:
        if enable:
            null |= (k >= start) & (k <= stop)
            edge |= (k == start - 1) | (k == stop + 1)
    cp = np.isin(k % KL1, CP_INDEX)
    sp = (k % (dx * DY)) == dx * lmod
    if rc:
        entry = (k % S0_BITS) - dx * lmod
        reserved = (entry >= 0) & (s0_bits[np.maximum(entry, 0)] == 1)
    else:
        reserved = np.zeros(SPAN, dtype=bool)
    cls = np.full(SPAN, DATA_C)
    for mask, value in ((reserved, RESERVED_C), (sp, SP_C), (cp, CP_C), (edge, EDGE_C),
                        (null, NULL_C), (margin, MARGIN_C)):
        cls[mask] = value
    # A margin carrier carries r_k where it would be a pilot inside the window
    pilot = (cls == EDGE_C) | (cls == CP_C) | (cls == SP_C)
    pilot |= margin & ~null & (edge | cp | sp)
    sign = np.array([r_of(int(kk)) if p else 0 for kk, p in zip(k, pilot)], dtype=np.uint8)
    return cls, sign, null


def cp_list(cfg):
    origin = cfg["ws"] - MARGIN
    _, _, null = classes(cfg, None, 0, 0, 0)
    out = []
    for s in range(MARGIN, MARGIN + KL1):
        k = origin + s
        if k % KL1 in CP_INDEX and not null[s]:
            out.append((s, r_of(k)))
    return out


# -----------------------------------------------------------------------------
# Dump check
# -----------------------------------------------------------------------------
class Checker:
    def __init__(self):
        self.errors = 0
        self.entries = 0
        self.configs = 0
        self.lists_checked = 0
        self.aborts = 0
        self.rk_bits = 0
        self.class_count = np.zeros(7, dtype=np.int64)
        self.margin_signs = 0

    def fail(self, text):
        self.errors += 1
        if self.errors <= 20:
            print("FAIL", text)

    def run(self, path):
        self.cfg = None
        s0_bits = None
        self.expect = {0: [], 1: []}
        self.position = {0: 0, 1: 0}
        self.lists = []
        for line in open(path):
            f = line.split()
            if not f:
                continue
            tag = f[0]
            if tag == "CFG":
                self.finish_config()
                vals = [int(x) for x in f[1:]]
                self.cfg = {"ws": vals[0], "kmin": vals[1], "kmax": vals[2],
                            "notch": [tuple(vals[3 + 3 * n:6 + 3 * n])
                                      for n in range(NUM_NOTCH)]}
                self.configs += 1
            elif tag == "S0":
                words = [int(x, 16) for x in f[1:]]
                s0_bits = np.array([(w >> b) & 1 for w in words for b in range(32)],
                                   dtype=np.uint8)
            elif tag == "RK":
                self.check_table(f[2][::-1])
            elif tag == "REQ":
                stream, lmod, gi128, rc = (int(x) for x in f[1:])
                if self.position[stream] != len(self.expect[stream]):
                    self.fail("stream %d request before the previous one ended" % stream)
                cls, sign, _ = classes(self.cfg, s0_bits, lmod, gi128, rc)
                self.expect[stream] = [(s, int(cls[s]), int(sign[s]), int(s == SPAN - 1))
                                       for s in range(SPAN)]
                self.position[stream] = 0
            elif tag == "C":
                self.check_entry(int(f[1]), tuple(int(x) for x in f[2:]))
            elif tag == "ABORT":
                self.expect = {0: [], 1: []}
                self.position = {0: 0, 1: 0}
                self.aborts += 1
            elif tag == "LIST":
                self.lists.append([])
            elif tag == "L":
                self.lists[-1].append(tuple(int(x) for x in f[1:]))
        self.finish_config()

    def check_table(self, bits):
        base = (self.cfg["ws"] - MARGIN) // STEP
        for i, bit in enumerate(bits):
            if int(bit) != r_of(STEP * (base + i)):
                self.fail("r table bit %d of window %d" % (i, self.cfg["ws"]))
        self.rk_bits += len(bits)

    def check_entry(self, stream, got):
        if self.position[stream] >= len(self.expect[stream]):
            self.fail("stream %d entry with no request" % stream)
            return
        want = self.expect[stream][self.position[stream]]
        self.position[stream] += 1
        self.entries += 1
        self.class_count[min(got[1], 6)] += 1
        if got[1] == MARGIN_C and got[2]:
            self.margin_signs += 1
        if got != want:
            self.fail("window %d stream %d span %d: got %s, want %s (%s)" % (
                self.cfg["ws"], stream, want[0], got, want, NAMES[want[1]]))

    def finish_config(self):
        for stream in (0, 1):
            if self.position[stream] != len(self.expect[stream]):
                self.fail("stream %d ended after %d of %d entries" % (
                    stream, self.position[stream], len(self.expect[stream])))
        if self.cfg is not None:
            want = [(s, sign, int(i == len(cps) - 1), 0)
                    for cps in [cp_list(self.cfg)] for i, (s, sign) in enumerate(cps)]
            if not want:
                want = [(0, 0, 1, 1)]
            if not self.lists:
                self.fail("window %d has no list pass" % self.cfg["ws"])
            for got in self.lists:
                self.lists_checked += 1
                if got != want:
                    self.fail("window %d list: got %s, want %s" % (self.cfg["ws"], got, want))
        self.expect = {0: [], 1: []}
        self.position = {0: 0, 1: 0}
        self.lists = []


def main():
    if not check_starts():
        print("FAIL PRBS start or period")
        return 1
    checker = Checker()
    checker.run(sys.argv[1] if len(sys.argv) > 1 else "pilot_dump.txt")
    print("FIGURE pilot_model_configs %d" % checker.configs)
    print("FIGURE pilot_entries_checked %d" % checker.entries)
    print("FIGURE pilot_rk_bits_checked %d" % checker.rk_bits)
    print("FIGURE pilot_lists_checked %d" % checker.lists_checked)
    print("FIGURE pilot_resets_mid_stream %d" % checker.aborts)
    for c in range(7):
        print("FIGURE pilot_class_%s %d" % (NAMES[c].lower(), checker.class_count[c]))
    print("FIGURE pilot_margin_signs %d" % checker.margin_signs)
    print("FIGURE pilot_mismatches %d" % checker.errors)
    if checker.errors or checker.entries == 0:
        return 1
    print("pilot model check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
