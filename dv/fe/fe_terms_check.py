#!/usr/bin/env python3
# =============================================================================
# fe_terms_check.py : hold terms of each framed symbol against the model
# =============================================================================
"""Checks the dc.term_* pulses that tb_cpd_fe_terms logged in terms_log.txt.

Usage: python3 fe_terms_check.py [terms_log.txt]
"""
import math
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import bt_fe  # noqa: E402

TERM_DELAY_MAX = 3
STEP_FRAC = 28
STEP_NOMINAL = (1 << 29, 715827883)
NCO_LEAD = 16
LATCH_FIRST = 1 << 13
COUNT_MAX = 1 << 23
SYMBOL_SAMPLES = (8320, 11093)


def zone_width(bw6, age):
    """W = min(63, ceil(63 sqrt(S / 2^q))): the smallest n with n^2 >= ceil(63^2 S / 2^q)."""
    bound = -(-63 * 63 * SYMBOL_SAMPLES[bw6] >> age)
    return min(63, math.isqrt(bound - 1) + 1)


def table_terms(word, bw6, window_start, gi128, age):
    """(h, k_h, delta, P_64, P_32, z) of a word under the configured guard, by the tables
    of the front-end section, with age the q kept with the symbol's correction. The test
    sends no DC report, so no entry is ever added to A and a held zone keeps q = 0."""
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
    delta = offset % 2048 if k_hi % grid == 0 else -(-offset % 2048)
    near = min(offset % 2048, 2048 - offset % 2048)
    reach = min(1024, (13 * near + 7) >> 3)
    if held:
        zone = (zone_width(bw6, 0) * reach + 1023) >> 10
    else:
        zone = max(1, (zone_width(bw6, age) * reach + 1023) >> 10)
    return int(held), k_h, delta, p64, p32, zone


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
    age_limit = cfg.get("dc_shift", 12) + 9
    freeze, override = cfg.get("dc_freeze", 0), cfg.get("dc_override", 0)
    expected = []
    ages = []
    for run in runs:
        # The gears start at J of the first framed boundary. The word changes only at J, so
        # every sample of a window counts, or none when its carrier is given (h).
        age, count, last_latch = 0, COUNT_MAX if override else 1, None
        for cycle, seq, index in run["framed"]:
            latch = ((index * STEP_NOMINAL[bw6]) >> STEP_FRAC) + NCO_LEAD
            # the word in use before J of this boundary: the last post for an earlier output
            word = 0
            for posted, target, value in run["posts"]:
                if posted < cycle and target < index:
                    word = value
            age_in_use = age
            want = table_terms(word, bw6, window_start, gi128, age_in_use)
            if last_latch is not None and not want[0] and not freeze:
                count = min(COUNT_MAX, count + latch - last_latch)
            if latch >= LATCH_FIRST and not freeze:
                age = min(count.bit_length() - 1, age_limit)
            last_latch = latch
            ages.append(age)
            model = bt_fe.hold_terms(word, bw6, window_start, bool(gi128))
            model += (bt_fe.zone_width(age_in_use, word, bw6, model[0] is not None, False),)
            if (want[0], want[1] if want[0] else None) + want[2:] != \
                    (int(model[0] is not None), model[0]) + tuple(model[1:]):
                print("FAIL table %s and model %s differ for word %d" % (want, model, word))
                errors += 1
            expected.append((cycle, (seq - 1) % (1 << 16), word, want))

    held = sum(1 for _, _, _, want in expected if want[0])
    print("framed boundaries %d (%d held), term pulses %d, runs %d, ages %s" % (
        len(expected), held, len(terms), len(runs), " ".join(str(age) for age in ages)))
    print("FIGURE fe_term_zones %s" % " ".join(str(want[5]) for _, _, _, want in expected))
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
