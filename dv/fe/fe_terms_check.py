#!/usr/bin/env python3
# =============================================================================
# fe_terms_check.py : hold terms of each framed symbol against the model
# =============================================================================
"""Checks the dc.term_* pulses that tb_cpd_fe_terms logged in terms_log.txt.

Usage: python3 fe_terms_check.py [terms_log.txt]
"""
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import bt_fe  # noqa: E402

TERM_DELAY_MAX = 3

# Every symbol of the test has its full 8320 input samples, and the log holds fewer than 2^18
# in all, so the gears end within the first window that takes the loop at a last gear of 12
# or less, and never at 18 or more. The young flag of a symbol is taken at J of its own
# boundary, and the first symbol of a run keeps the flag of the reset or restart.
GEAR_ENDS_AT_ONCE = 12
GEAR_NEVER_ENDS = 18


def table_terms(word, bw6, window_start, gi128, young=None):
    """(h, k_h, delta, P_64, P_32, young) of a word under the configured guard, by the table
    of the front-end section, with young the flag y of the gears at J, or None for the first
    symbol of a run."""
    word %= 1 << 24
    if word >= 1 << 23:
        word -= 1 << 24
    offset = (word * 87381) >> 16 if bw6 else word
    centre = window_start + 1704
    e = (offset - 2048 * centre) % (1 << 18)
    p64, p32 = (130 * e) % (1 << 18), (129 * e) % (1 << 18)
    grid = 24 if gi128 else 12
    k_hi = (centre - (offset >> 11)) % (1 << 20)
    k_lo = (centre - ((offset + 2047) >> 11)) % (1 << 20)
    held = k_hi % grid == 0 or k_lo % grid == 0
    k_h = k_hi if k_hi % grid == 0 else k_lo
    delta = offset % 2048 if k_hi % grid == 0 else offset % 2048 - 2048
    step = p32 if gi128 else p64
    returns = step < 16384 or step > 245760 or step % 65536 < 4096 or step % 65536 > 61440
    stop = held and returns
    flag = 1 if young is None else int(young and not stop)
    return int(held), k_h, delta, p64, p32, flag


def main():
    path = sys.argv[1] if len(sys.argv) > 1 else "terms_log.txt"
    cfg = {}
    runs = [{"posts": [], "framed": []}]
    terms = []
    for line in open(path):
        fields = line.split()
        if not fields:
            continue
        tag, values = fields[0], fields[1:]
        if tag == "cfg":
            cfg[values[0]] = int(values[1])
        elif tag == "post":
            runs[-1]["posts"].append(tuple(int(v) for v in values))
        elif tag == "framed":
            runs[-1]["framed"].append(tuple(int(v) for v in values))
        elif tag == "restarted":
            runs.append({"posts": [], "framed": []})
        elif tag == "term":
            terms.append(tuple(int(v) for v in values))

    errors = 0
    bw6, window_start, gi128 = cfg.get("bw6", 0), cfg.get("window_start", 0), cfg.get("gi128", 0)
    last_gear = cfg.get("dc_shift", 12) + 8
    if last_gear > GEAR_ENDS_AT_ONCE and last_gear < GEAR_NEVER_ENDS:
        print("FAIL the check cannot tell where the gears end at DC_SHIFT %d" % (last_gear - 8))
        print("FIGURE fe_term_mismatches 1")
        return 1
    expected = []
    for run in runs:
        looped = False
        for number, (cycle, seq, index) in enumerate(run["framed"]):
            # the word in use before J of this boundary: the last post for an earlier output
            word = 0
            for posted, target, value in run["posts"]:
                if posted < cycle and target < index:
                    word = value
            if number == 0:
                young = None
            else:
                young = not (looped and last_gear <= GEAR_ENDS_AT_ONCE)
            want = table_terms(word, bw6, window_start, gi128, young)
            looped = looped or not bt_fe.dc_hold(word, bw6, window_start, bool(gi128))
            model = bt_fe.hold_terms(word, bw6, window_start, bool(gi128))
            if (want[0], want[1] if want[0] else None) + want[2:5] != \
                    (int(model[0] is not None), model[0]) + tuple(model[1:]):
                print("FAIL table %s and model %s differ for word %d" % (want, model, word))
                errors += 1
            expected.append((cycle, (seq - 1) % (1 << 16), word, want))

    held = sum(1 for _, _, _, want in expected if want[0])
    print("framed boundaries %d (%d held), term pulses %d, runs %d" % (
        len(expected), held, len(terms), len(runs)))
    if not expected or held in (0, len(expected)):
        print("FAIL the log holds no mix of held and free symbols")
        errors += 1
    pending = list(terms)
    for n, (cycle, seq, word, want) in enumerate(expected):
        following = expected[n + 1][0] if n + 1 < len(expected) else None
        found = [t for t in pending if cycle < t[0] <= cycle + TERM_DELAY_MAX and
                 (following is None or t[0] < following)]
        if len(found) != 1:
            print("FAIL boundary at cycle %d (term seq %d): %d term pulses within %d clocks" % (
                cycle, seq, len(found), TERM_DELAY_MAX))
            errors += 1
            continue
        pulse = found[0]
        pending.remove(pulse)
        got = pulse[1:]
        if got != (seq,) + want:
            print("FAIL term at cycle %d: design %s, model %s (word %d)" % (
                pulse[0], got, (seq,) + want, word))
            errors += 1
    for pulse in pending:
        print("FAIL term at cycle %d without a framed boundary before it" % pulse[0])
        errors += 1
    print("FIGURE fe_term_mismatches %d" % errors)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
