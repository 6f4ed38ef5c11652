#!/usr/bin/env python3
import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RANGE_RE = re.compile(r"^(\d+)(?:-(\d+))?$")
COVER_KINDS = ("covergroup", "user")
PROPERTY_RE = re.compile(r"^\s*property\b.*?^\s*endproperty\b", re.M | re.S)


def property_spans(name):
    path = ROOT / name
    if not path.is_file():
        return []
    text = path.read_text(errors="replace")
    spans = []
    for match in PROPERTY_RE.finditer(text):
        first = text.count("\n", 0, match.start()) + 1
        spans.append((first, first + match.group(0).count("\n")))
    return spans


def read_waivers(path):
    waivers = []
    problems = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3:
            problems.append(f"{path.name} line {number}: a file, lines and a reason are needed")
            continue
        name, lines, reason = parts
        if lines in ("*", "property"):
            first, last = 0, sys.maxsize
        else:
            match = RANGE_RE.match(lines)
            if not match:
                problems.append(f"{path.name} line {number}: lines '{lines}' not understood")
                continue
            first = int(match.group(1))
            last = int(match.group(2) or first)
        waivers.append({"file": name, "first": first, "last": last, "reason": reason,
                        "property": lines == "property",
                        "where": f"{path.name} line {number}", "used": 0})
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


def read_cover_waivers(path):
    waivers = []
    problems = []
    if not path.is_file():
        return waivers, problems
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            problems.append(f"{path.name} line {number}: a point and a reason are needed")
            continue
        waivers.append({"point": parts[0], "reason": parts[1], "where": f"{path.name} line {number}",
                        "used": 0})
    return waivers, problems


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
    for item in waivers:
        if not item["used"]:
            problems.append(f"{item['where']}: matches no cover point")
    (out / "cover_points.txt").write_text("\n".join(rows) + "\n")
    print(f"{'cover point':52} {'hits':>10}")
    for row in rows:
        print(row)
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
    spans = {}

    def waived_by(name, line):
        for item in waivers:
            if not fnmatch.fnmatchcase(name, item["file"]):
                continue
            if item["property"]:
                if name not in spans:
                    spans[name] = property_spans(name)
                if any(first <= line <= last for first, last in spans[name]):
                    return item
            elif item["first"] <= line <= item["last"]:
                return item
        return None

    lines = defaultdict(int)
    branches = {}
    waived = defaultdict(int)
    points, point_lines, cover = read_points(merged)
    for key, count in points.items():
        name, line, column, kind, label = key
        if not name.startswith(args.rtl):
            continue
        waiver = waived_by(name, line)
        if waiver:
            waiver["used"] += 1
            if waiver["property"] and count:
                problems.append(f"{name}:{line} is waived as a property but was hit")
            waived[name] += 1
            continue
        # a block's count stands for every source line it spans
        for number in point_lines[key]:
            lines[(name, number)] = max(lines[(name, number)], count)
        if kind == "branch":
            branches[(name, line, column, label)] = count
    for waiver in waivers:
        if not waiver["used"]:
            problems.append(f"{waiver['where']}: matches no coverage point")

    files = sorted({name for name, _ in lines} | set(waived))
    table = []
    totals = [0, 0, 0, 0]
    for name in files:
        line_total = sum(1 for key in lines if key[0] == name)
        line_hit = sum(1 for key, count in lines.items() if key[0] == name and count)
        branch_total = sum(1 for key in branches if key[0] == name)
        branch_hit = sum(1 for key, count in branches.items() if key[0] == name and count)
        table.append((name, line_hit, line_total, branch_hit, branch_total, waived[name]))
        for index, value in enumerate((line_hit, line_total, branch_hit, branch_total)):
            totals[index] += value

    print(f"coverage of {args.rtl} from {len(inputs)} test runs")
    print(f"{'file':34} {'lines':>15} {'branches':>15} {'waived':>6}")
    for name, line_hit, line_total, branch_hit, branch_total, count in table:
        print(f"{name:34} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}% "
              f"{branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}% "
              f"{count:6}")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"{'total':34} {totals[0]:5}/{totals[1]:<5} {line_percent:5.1f}% "
          f"{totals[2]:5}/{totals[3]:<5} {branch_percent:5.1f}%")

    # rtl sources with no point at all hold no procedural code or were never built
    for path in sorted((ROOT / args.rtl).glob("*.sv")):
        name = path.relative_to(ROOT).as_posix()
        if name not in files:
            print(f"no coverage point: {name}")

    with open(args.out / "uncovered.txt", "w") as handle:
        for name, line in sorted(key for key, count in lines.items() if not count):
            arms = sorted(label for key, label in ((key, key[3]) for key, count in
                                                   branches.items() if not count)
                          if key[0] == name and key[1] == line)
            handle.write(f"{name}:{line} {' '.join(arms) or 'line'}\n")
        for name, line, _, label in sorted(key for key, count in branches.items() if not count):
            if lines[(name, line)]:
                handle.write(f"{name}:{line} {label} (line hit)\n")
    print(f"uncovered lines and branches: {(args.out / 'uncovered.txt').relative_to(ROOT)}")

    cover_waivers, cover_problems = read_cover_waivers(args.cover_waivers)
    if cover:
        unhit, more = report_cover(cover, cover_waivers, args.out)
        cover_problems += more
    else:
        unhit = []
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
    for what, value in (("lines", line_percent), ("branches", branch_percent)):
        if value < args.min:
            print(f"FAIL coverage: {what} {value:.1f}% is under {args.min:.0f}%")
            line_status = 1
    if not line_status:
        print(f"PASS coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%")
    return status or line_status


if __name__ == "__main__":
    sys.exit(main())
