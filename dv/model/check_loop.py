#!/usr/bin/env python3
# =============================================================================
# check_loop.py : dumped loop passes against the bit-true CPE
# =============================================================================
"""Compares the CPE of every pass in loop_dump.txt of a loop unit test with the
bit-true model. A pass line is "pass <kind> <phase> <latency> <cpe> <n>"
followed by n triples "i q sign" of the beats in arrival order. Exits nonzero
on any difference."""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import bt_loop       # noqa: E402

FIELDS = 6


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dump", default="loop_dump.txt")
    parser.add_argument("--label", default="loop")
    args = parser.parse_args()
    passes = 0
    differing = 0
    for number, line in enumerate(open(args.dump), 1):
        parts = line.split()
        if not parts or parts[0] != "pass":
            continue
        cpe = int(parts[4])
        count = int(parts[5])
        values = [int(v) for v in parts[FIELDS:]]
        if len(values) != 3 * count:
            print("FAIL line %d holds %d values for %d beats" % (number, len(values), count))
            sys.exit(1)
        beats = [tuple(values[3 * j:3 * j + 3]) for j in range(count)]
        model = bt_loop.cpe(beats)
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
