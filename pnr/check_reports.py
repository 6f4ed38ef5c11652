#!/usr/bin/env python3
"""Read the layout reports of one unit, print its figures and judge them."""

import argparse
import pathlib
import re
import sys

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def number(pattern, text, source):
    match = re.search(pattern, text, re.MULTILINE)
    if match is None:
        raise ReportError(f"{source}: no line matches {pattern!r}")
    try:
        return float(match.group(1))
    except ValueError:
        raise ReportError(f"{source}: cannot read {match.group(1)!r}") from None


def corner_figures(path):
    text = read(path)
    known = re.compile(
        r"^(corner (WC|BC) (setup|hold) \S+|unrouted \S+|cells \S+|macros \S+|area \S+)$")
    lines = text.split("\nworst path ", 1)[0].splitlines()
    for line in lines:
        if line.strip() and not known.match(line):
            raise ReportError(f"{path}: cannot parse line {line!r}")
    figures = {}
    for corner in CORNERS:
        for check in ("setup", "hold"):
            figures[f"{check}_{corner}"] = number(
                rf"^corner {corner} {check} (\S+)$", text, path)
    for name in ("unrouted", "cells", "macros", "area"):
        figures[name] = number(rf"^{name} (\S+)$", text, path)
    for corner in CORNERS:
        for delay in ("max", "min"):
            if f"\nworst path {corner} {delay}\n" not in text:
                raise ReportError(f"{path}: no section for the {delay} path at {corner}")
    return figures


def worst_path(path, corner, delay):
    text = read(path)
    section = text.split(f"\nworst path {corner} {delay}\n", 1)[1]
    section = re.split(r"\n(?:worst path|clock latency) ", section, maxsplit=1)[0]
    start = re.search(r"^Startpoint: (\S+)", section, re.MULTILINE)
    end = re.search(r"^Endpoint: (\S+)", section, re.MULTILINE)
    if start is None or end is None:
        raise ReportError(f"{path}: no path in the {delay} section at {corner}")
    return start.group(1), end.group(1)


def clock_latency(path):
    """Earliest and latest clock arrival at the registers by corner, rising edge."""
    text = read(path)
    latency = {}
    for corner in CORNERS:
        parts = text.split(f"\nclock latency {corner}\n", 1)
        if len(parts) != 2:
            raise ReportError(f"{path}: no clock latency section at {corner}")
        section = parts[1].split("\nclock latency ", 1)[0]
        rise = section.split("rise -> rise\n", 1)
        if len(rise) != 2:
            raise ReportError(f"{path}: no rising edge in the clock latency at {corner}")
        match = re.search(r"^\s*(-?[\d.]+)\s+(-?[\d.]+) latency$", rise[1], re.MULTILINE)
        if match is None:
            raise ReportError(f"{path}: cannot read the clock latency at {corner}")
        latency[corner] = (float(match.group(1)), float(match.group(2)))
    return latency


def drc_count(route_log):
    text = read(route_log)
    counts = re.findall(r"Number of violations = (\d+)", text)
    if not counts:
        raise ReportError(f"{route_log}: no violation count")
    return int(counts[-1])


def peak_memory(folder, logs):
    """Largest resident set of synthesis and of any flow step, in GB."""
    synth = read(folder / "synth" / "results.txt")
    peaks = [number(r"^peak memory (\d+) MB$", synth, folder / "synth" / "results.txt") / 1024]
    step_logs = sorted(logs.glob("*.log"))
    if not step_logs:
        raise ReportError(f"{logs}: no step logs")
    for log in step_logs:
        for value in re.findall(r"Peak memory: (\d+)KB", log.read_text()):
            peaks.append(int(value) / 1024 / 1024)
    if len(peaks) == 1:
        raise ReportError(f"{logs}: no step gives its peak memory")
    return max(peaks)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit")
    parser.add_argument("folder", type=pathlib.Path, help="the unit's build folder")
    parser.add_argument("--header", action="store_true")
    args = parser.parse_args()

    flow = args.folder / "flow"
    reports = flow / "reports" / "asap7" / args.unit / "base"
    logs = flow / "logs" / "asap7" / args.unit / "base"
    corners = reports / "6_corners.rpt"

    failures = []
    try:
        figures = corner_figures(corners)
        latency = clock_latency(corners)
        drc = drc_count(logs / "5_2_route.log")
        seconds = number(r"^(\d+)$", read(args.folder / "seconds"), args.folder / "seconds")
        memory = peak_memory(args.folder, logs)
        equivalence = read(args.folder / "eq" / "exit_code").strip()
    except ReportError as error:
        print(f"{args.unit}: FAIL: {error}")
        return 1

    if figures["unrouted"] != 0:
        failures.append(f"{figures['unrouted']:.0f} unrouted nets")
    if drc != 0:
        failures.append(f"{drc} router DRC violations")
    for corner in CORNERS:
        for check, delay in (("setup", "max"), ("hold", "min")):
            slack = figures[f"{check}_{corner}"]
            if slack < 0:
                start, end = worst_path(corners, corner, delay)
                failures.append(f"{check} at {corner}: {start} -> {end}, slack {slack:.1f} ps")
    if equivalence != "0":
        failures.append(f"equivalence check exit {equivalence}")

    if args.header:
        print("unit             cells  macros      area  setup WC  hold WC  setup BC  hold BC"
              "  DRC  unrouted  minutes  peak GB  equivalence")
    print(f"{args.unit:<16} {figures['cells']:>6.0f} {figures['macros']:>7.0f}"
          f" {figures['area']:>9.1f} {figures['setup_WC']:>9.1f} {figures['hold_WC']:>8.1f}"
          f" {figures['setup_BC']:>9.1f} {figures['hold_BC']:>8.1f} {drc:>4d}"
          f" {figures['unrouted']:>9.0f} {seconds / 60:>8.1f} {memory:>8.1f}"
          f"  {'equal' if equivalence == '0' else 'exit ' + equivalence}")
    print(f"{args.unit}: clock latency (ps)" + "".join(
        f" {corner} {latency[corner][0]:.1f} to {latency[corner][1]:.1f}" for corner in CORNERS))
    for failure in failures:
        print(f"{args.unit}: FAIL: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
