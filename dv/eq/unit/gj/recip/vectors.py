"""Every pivot value and its reciprocal for the bcr_eq_gj_recip testbench.

The expected reciprocal is the formula of the interface specification (Elimination, step 3)
in Python integers, q = floor(2^(2 GJ_W - 3) / (d << (GJ_W - 1 - nb(d)))) for d > 0, and a
failed pivot for d <= 0, where the reference model gives nb = 0 and q = 0.
"""

import argparse
from pathlib import Path

GJ_W = 18


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=Path)
    args = parser.parse_args()
    lines = []
    for d in range(-(1 << (GJ_W - 1)), 1 << (GJ_W - 1)):
        if d > 0:
            bits = d.bit_length()
            q = (1 << (2 * GJ_W - 3)) // (d << (GJ_W - 1 - bits))
            lines.append(f"{d & ((1 << GJ_W) - 1):x} 1 {bits:x} {q:x}")
        else:
            lines.append(f"{d & ((1 << GJ_W) - 1):x} 0 0 0")
    args.out.write_text(f"{len(lines):x}\n" + "\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
