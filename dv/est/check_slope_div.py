#!/usr/bin/env python3
# =============================================================================
# check_slope_div.py : short-segment slope divider against its definition
# =============================================================================
"""Checks every division of the dump against sgn(phi) * floor(abs(phi) * 2^22 / D),
which is 0 for D <= 0, and prints the largest latency."""

import sys

RECIP_FRAC = 22


def expected(angle, distance):
    if distance <= 0:
        return 0
    magnitude = (abs(angle) << RECIP_FRAC) // distance
    return -magnitude if angle < 0 else magnitude


def main():
    path = sys.argv[1] if len(sys.argv) > 1 else "slope_div_dump.txt"
    count = 0
    errors = 0
    latency = 0
    for line in open(path):
        fields = line.split()
        if not fields or fields[0] != "DIV":
            continue
        angle, distance, slope, clocks = (int(v) for v in fields[1:5])
        count += 1
        latency = max(latency, clocks)
        want = expected(angle, distance)
        if slope != want:
            errors += 1
            if errors <= 10:
                print("FAIL angle %d distance %d: got %d, expected %d"
                      % (angle, distance, slope, want))
    print("compared %d divisions, %d mismatches" % (count, errors))
    print("FIGURE est_slope_div_latency_clocks %d" % latency)
    return 0 if count > 0 and errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
