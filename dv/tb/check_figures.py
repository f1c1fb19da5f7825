#!/usr/bin/env python3
# =============================================================================
# check_figures.py : bounds on figures the simulation printed
# =============================================================================
import argparse
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", default="sim.log")
    parser.add_argument("--max", nargs=2, action="append", default=[], metavar=("NAME", "VALUE"),
                        help="the figure must be printed and at most VALUE")
    opts = parser.parse_args()

    seen = {}
    for line in open(opts.log, errors="replace"):
        fields = line.split()
        if len(fields) == 3 and fields[0] == "FIGURE":
            seen[fields[1]] = float(fields[2])

    errors = 0
    for name, bound in opts.max:
        if name not in seen:
            print("FAIL check_figures: %s not printed" % name)
            errors += 1
        elif seen[name] > float(bound):
            print("FAIL check_figures: %s is %g, at most %s" % (name, seen[name], bound))
            errors += 1
        else:
            print("check_figures: %s is %g, at most %s" % (name, seen[name], bound))
    if not opts.max:
        print("FAIL check_figures: no bound given")
        errors += 1
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
