#!/usr/bin/env python3
# =============================================================================
# check_loop.py : dumped loop passes against the bit-true CPE
# =============================================================================
"""Compares the CPE of every pass in loop_dump.txt of a loop unit test with the
bit-true model of the chain. A pass line is "pass <kind> <phase> <latency> <cpe> <n>"
followed by n groups "i q sign span" of the beats in arrival order. A line
"mode manual" selects the manual rule, and "reset" clears the previous pass.
Exits nonzero on any difference."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import bt_loop       # noqa: E402

FIELDS = 6
BEAT_FIELDS = 4
FFT_BINS = 4096
SPAN_TO_BIN = 2296


def automatic_cpe(beats, spans, previous):
    """CPE and pass state of bt_loop.measure with no window offset and no frame."""
    mant_r = np.zeros(FFT_BINS, dtype=np.int64)
    mant_i = np.zeros(FFT_BINS, dtype=np.int64)
    for (i, q, _), span in zip(beats, spans):
        mant_r[(span + SPAN_TO_BIN) % FFT_BINS] = i
        mant_i[(span + SPAN_TO_BIN) % FFT_BINS] = q
    result = bt_loop.measure(mant_r, mant_i, spans, [sign for _, _, sign in beats],
                             previous=previous)
    return result["cpe"], result["state"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dump", default="loop_dump.txt")
    parser.add_argument("--label", default="loop")
    args = parser.parse_args()
    passes = 0
    differing = 0
    manual = False
    previous = None
    for number, line in enumerate(open(args.dump), 1):
        parts = line.split()
        if parts[:2] == ["mode", "manual"]:
            manual = True
        if parts[:1] == ["reset"]:
            previous = None
        if not parts or parts[0] != "pass":
            continue
        cpe = int(parts[4])
        count = int(parts[5])
        values = [int(v) for v in parts[FIELDS:]]
        if len(values) != BEAT_FIELDS * count:
            print("FAIL line %d holds %d values for %d beats" % (number, len(values), count))
            sys.exit(1)
        beats = [tuple(values[BEAT_FIELDS * j:BEAT_FIELDS * j + 3]) for j in range(count)]
        spans = [values[BEAT_FIELDS * j + 3] for j in range(count)]
        if manual:
            result = bt_loop.manual_pass(beats, spans, previous)
            model, previous = result["cpe"], result["state"]
        else:
            model, previous = automatic_cpe(beats, spans, previous)
        model = 0 if model is None else model
        passes += 1
        if model != cpe:
            if differing < 5:
                print("FAIL line %d: CPE %d, model %d, %d beats" % (number, cpe, model, count))
            differing += 1
    print("FIGURE %s_bit_true_mismatches %d" % (args.label, differing))
    print("compared %d passes" % passes)
    if differing or not passes:
        print("FAIL %d passes differ from the bit-true model" % differing)
        sys.exit(1)


if __name__ == "__main__":
    main()
