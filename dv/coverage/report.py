#!/usr/bin/env python3
import argparse
import fnmatch
import functools
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COVER_KINDS = ("covergroup", "user")
PROPERTY_RE = re.compile(r"^\s*property\b.*?^\s*endproperty\b", re.M | re.S)


@functools.cache
def property_spans(name):
    path = ROOT / name
    text = path.read_text(errors="replace") if path.is_file() else ""
    spans = []
    for match in PROPERTY_RE.finditer(text):
        first = text.count("\n", 0, match.start()) + 1
        spans.append((first, first + match.group(0).count("\n")))
    return spans


def read_list(path, fields, needed):
    # entries in file order, each its parts or the problem it has
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        parts = raw.strip().split(None, fields - 1)
        if parts and not parts[0].startswith("#"):
            where = f"{path.name} line {number}"
            yield where, parts if len(parts) == fields else f"{where}: {needed} are needed"


def read_waivers(path):
    waivers = []
    problems = []
    for where, parts in read_list(path, 3, "a file, lines and a reason"):
        if isinstance(parts, str):
            problems.append(parts)
            continue
        name, lines, reason = parts
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", lines)
        if lines in ("*", "property"):
            first, last = 0, sys.maxsize
        elif match:
            first, last = int(match.group(1)), int(match.group(2) or match.group(1))
        else:
            problems.append(f"{where}: lines '{lines}' not understood")
            continue
        waivers.append({"file": name, "first": first, "last": last, "reason": reason,
                        "property": lines == "property", "where": where, "used": 0})
    return waivers, problems


def read_cover_waivers(path):
    waivers = []
    problems = []
    for where, parts in read_list(path, 2, "a point and a reason") if path.is_file() else ():
        if isinstance(parts, str):
            problems.append(parts)
        else:
            waivers.append({"point": parts[0], "reason": parts[1], "where": where, "used": 0})
    return waivers, problems


def span_lines(text, line):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {line}


def read_points(path):
    points = defaultdict(int)
    spans = {}
    cover = defaultdict(int)
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not raw.startswith("C "):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", raw)
        if not match:
            sys.exit(f"{path} line {number} not understood")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        if fields.get("t") in COVER_KINDS:
            cover[fields["h"]] += int(match.group(2))
            continue
        # a point is one place in the source, summed over every instance and parameter set
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("t", ""),
               fields.get("o", ""))
        points[key] += int(match.group(2))
        spans[key] = span_lines(fields.get("S", ""), key[1])
    return points, spans, cover


def report_cover(cover, waivers, out):
    # every bin of the testbench covergroups, summed over every test and build
    problems = []
    unhit = []
    rows = []
    for name in sorted(cover):
        count = cover[name]
        matched = [item for item in waivers if fnmatch.fnmatchcase(name, item["point"])]
        for item in matched:
            item["used"] += 1
            if count:
                problems.append(f"{item['where']}: {name} is waived but was hit {count} times")
        note = f"waived: {matched[0]['reason']}" if matched and not count else ""
        if not count and not matched:
            unhit.append(name)
            note = "not hit"
        rows.append(f"{name:52} {count:10}  {note}".rstrip())
    problems += [f"{item['where']}: matches no cover point" for item in waivers if not item["used"]]
    (out / "cover_points.txt").write_text("\n".join(rows) + "\n")
    print(f"{'cover point':52} {'hits':>10}")
    print("\n".join(rows))
    return unhit, problems


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Merge and report Verilator RTL coverage.")
    parser.add_argument("--data", type=Path, default=ROOT / "build" / "tests" / "verilator")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "coverage")
    parser.add_argument("--waivers", type=Path, default=ROOT / "lint" / "coverage_waivers.txt")
    parser.add_argument("--cover-waivers", type=Path,
                        default=ROOT / "lint" / "cover_point_waivers.txt")
    parser.add_argument("--rtl", default="rtl/")
    parser.add_argument("--min", type=float, default=90.0, help="percent, lines and branches")
    args = parser.parse_args()
    args.out = args.out.resolve()

    inputs = sorted(args.data.rglob("coverage.dat"))
    if not inputs:
        sys.exit(f"no coverage.dat under {args.data}; run make test first")
    args.out.mkdir(parents=True, exist_ok=True)
    merged = args.out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, inputs)],
                   cwd=ROOT, check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(args.out / "merged.info"),
                    str(merged)], cwd=ROOT, check=True)

    waivers, problems = read_waivers(args.waivers)

    def waived_by(name, line):
        for item in waivers:
            if not fnmatch.fnmatchcase(name, item["file"]):
                continue
            if item["property"]:
                if any(first <= line <= last for first, last in property_spans(name)):
                    return item
            elif item["first"] <= line <= item["last"]:
                return item
        return None

    # a block's count stands for every source line it spans
    lines = defaultdict(int)
    branches = {}
    waived = defaultdict(int)
    points, point_lines, cover = read_points(merged)
    for (name, line, column, kind, label), count in points.items():
        if not name.startswith(args.rtl):
            continue
        waiver = waived_by(name, line)
        if waiver:
            waiver["used"] += 1
            if waiver["property"] and count:
                problems.append(f"{name}:{line} is waived as a property but was hit")
            waived[name] += 1
            continue
        for number in point_lines[name, line, column, kind, label]:
            lines[name, number] = max(lines[name, number], count)
        if kind == "branch":
            branches[name, line, column, label] = count
    problems += [f"{item['where']}: matches no coverage point" for item in waivers
                 if not item["used"]]

    files = sorted({name for name, _ in lines} | set(waived))
    totals = [0, 0, 0, 0]
    print(f"coverage of {args.rtl} from {len(inputs)} test runs")
    print(f"{'file':34} {'lines':>15} {'branches':>15} {'waived':>6}")
    for name in files:
        counts = [count for key, count in lines.items() if key[0] == name]
        arms = [count for key, count in branches.items() if key[0] == name]
        row = (sum(map(bool, counts)), len(counts), sum(map(bool, arms)), len(arms))
        totals = [total + value for total, value in zip(totals, row)]
        print(f"{name:34} {row[0]:5}/{row[1]:<5} {percent(row[0], row[1]):5.1f}% "
              f"{row[2]:5}/{row[3]:<5} {percent(row[2], row[3]):5.1f}% {waived[name]:6}")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"{'total':34} {totals[0]:5}/{totals[1]:<5} {line_percent:5.1f}% "
          f"{totals[2]:5}/{totals[3]:<5} {branch_percent:5.1f}%")

    # a package or a module of instances and continuous assignments holds no point, and any
    # other module without one was never built by a test
    unbuilt = []
    for path in sorted((ROOT / args.rtl).glob("*.sv")):
        name = path.relative_to(ROOT).as_posix()
        if name in files:
            continue
        text = path.read_text()
        if re.search(r"^\s*module\b", text, re.MULTILINE) and re.search(r"\balways", text):
            unbuilt.append(name)
        else:
            print(f"no coverage point: {name}")

    missed = sorted(key for key, count in branches.items() if not count)
    with open(args.out / "uncovered.txt", "w") as handle:
        for name, line in sorted(key for key, count in lines.items() if not count):
            arms = sorted(label for key_name, key_line, _, label in missed
                          if (key_name, key_line) == (name, line))
            handle.write(f"{name}:{line} {' '.join(arms) or 'line'}\n")
        for name, line, _, label in missed:
            if lines.get((name, line)):
                handle.write(f"{name}:{line} {label} (line hit)\n")
    print(f"uncovered lines and branches: {(args.out / 'uncovered.txt').relative_to(ROOT)}")

    cover_waivers, cover_problems = read_cover_waivers(args.cover_waivers)
    unhit = []
    if cover:
        unhit, more = report_cover(cover, cover_waivers, args.out)
        cover_problems += more
    else:
        cover_problems.append("no cover point in the coverage data; the top-level tests must run "
                              "in Verilator with coverage")

    status = 0
    for problem in cover_problems:
        print(f"cover points: {problem}")
        status = 1
    if unhit:
        print(f"FAIL cover points: {len(unhit)} of {len(cover)} not hit and not waived: "
              + " ".join(unhit))
        status = 1
    elif cover and not cover_problems:
        hit = sum(1 for count in cover.values() if count)
        print(f"PASS cover points: {hit} of {len(cover)} hit, the rest waived")

    line_status = 0
    for problem in problems:
        print(f"waivers: {problem}")
        line_status = 1
    for name in unbuilt:
        print(f"FAIL coverage: {name} has no coverage point, so no test built it")
        line_status = 1
    for what, value in (("lines", line_percent), ("branches", branch_percent)):
        if value < args.min:
            print(f"FAIL coverage: {what} {value:.1f}% is under {args.min:.0f}%")
            line_status = 1
    if not line_status:
        print(f"PASS coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%")
    return status or line_status


if __name__ == "__main__":
    sys.exit(main())
