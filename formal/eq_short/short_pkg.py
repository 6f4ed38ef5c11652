#!/usr/bin/env python3
"""Write a copy of bcr_eq_pkg with the latencies of the arithmetic cut short.

The proofs that use it replace the correlator, the elimination and the taps with stand-ins that
answer within these latencies, so that a job, a set and a drop come within a short bound.
"""
import re
import sys

# constant, its value in the copy
SHORT = {
    "CORR_PAR": "64",
    "R_LAT": "1",
    "FOE_LAT": "1",
    "GJ_LAT": "2",
    "P_LAT": "1",
    "W_LAT": "3",
    "EQ_DELAY_MARGIN": "0",
}


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: short_pkg.py bcr_eq_pkg.sv OUT")
    with open(sys.argv[1]) as handle:
        text = handle.read()
    for name, value in SHORT.items():
        pattern = re.compile(r"^(\s*localparam int " + name + r" = )[^;]+;", re.M)
        text, count = pattern.subn(lambda match: match.group(1) + value + ";", text)
        if count != 1:
            sys.exit(f"{sys.argv[1]}: {name} defined {count} times, expected once")
    with open(sys.argv[2], "w") as handle:
        handle.write(text)


if __name__ == "__main__":
    main()
