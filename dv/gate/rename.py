#!/usr/bin/env python3
"""Give every module of a synthesized netlist a suffix, with its instances.

Cells and macros are not defined in the netlist, so they keep their names.
"""
import argparse
import re
import sys

MODULE_RE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)", re.M)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("out")
    parser.add_argument("--suffix", required=True)
    args = parser.parse_args()

    with open(args.netlist) as handle:
        text = handle.read()
    names = MODULE_RE.findall(text)
    if not names:
        sys.exit(f"{args.netlist}: no module found")
    if any(name.startswith("\\") for name in names):
        sys.exit(f"{args.netlist}: escaped module names are not handled")

    # a module name is replaced where it opens a declaration or an instance
    pattern = re.compile(r"^(\s*(?:module\s+)?)(" + "|".join(map(re.escape, names)) + r")(?=[\s(#;])",
                         re.M)
    renamed = pattern.sub(lambda match: match.group(1) + match.group(2) + args.suffix, text)

    left = [name for name in MODULE_RE.findall(renamed) if not name.endswith(args.suffix)]
    if left:
        sys.exit(f"{args.netlist}: modules not renamed: {' '.join(left)}")
    with open(args.out, "w") as handle:
        handle.write(renamed)
    print(f"{len(names)} modules renamed with suffix {args.suffix}")


if __name__ == "__main__":
    main()
