#!/usr/bin/env python3
import argparse
import collections
import csv
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "mutants"
EXPECTED = {"": "killed", "equivalent": "survived", "waived": "survived"}

# units whose rows fail the target when their mutant is not killed
JOINED = ("bcr_ingress", "bcr_pow4", "bcr_xcorr", "bcr_solve", "bcr_nco", "bcr_cpe", "bcr_sync",
          "bcr_egress", "bcr_regs", "bcr_eq_ingress", "bcr_eq_foe", "bcr_eq_cov", "bcr_eq_gj",
          "bcr_eq_taps", "bcr_eq_solve", "bcr_eq_fir", "bcr_eq_regs", "bcr_tr_ingress",
          "bcr_tr_detect", "bcr_tr_timing", "bcr_tr_interp", "bcr_tr_egress", "bcr_tr_regs")


def mutate(row, args):
    copy = BUILD / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    for folder in ("rtl", "dv", "formal", "tools"):
        shutil.copytree(ROOT / folder, copy / folder)

    # the line may have moved since the draw, so the match nearest its recorded place is taken
    path = copy / "rtl" / row["file"]
    lines = path.read_text().splitlines(keepends=True) if path.is_file() else []
    places = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not places:
        return "gone", f"the old text is not in {row['file']}"
    index = min(places, key=lambda place: abs(place + 1 - int(row["line"])))
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))

    # a copy that does not elaborate is no kill
    directory, name = row["test"].rsplit("/", 1)
    log = copy / "mutant.log"
    try:
        elab = subprocess.run(shlex.split(args.elab) + [f"dv/{directory}/sim.f"], cwd=copy,
                              capture_output=True, text=True, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        return "time-out", "elaboration"
    log.write_text(elab.stdout + elab.stderr)
    if elab.returncode:
        return "no-build", f"see {log.relative_to(ROOT)}"

    # only a testbench check or an assertion counts as a kill
    run = subprocess.run([sys.executable, "tools/run_tests.py", "--sim", args.sim, "-j", "1",
                          "--timeout", str(args.timeout), row["test"]],
                         cwd=copy, capture_output=True, text=True)
    log.write_text(log.read_text() + run.stdout + run.stderr)
    result = re.search(rf"(?m)^(PASS|FAIL)\s+{args.sim}\s+{re.escape(row['test'])}\s+(.*?)"
                       rf"\s+\[[\d.]+ s[^]]*\]$", run.stdout)
    if not result:
        return "error", f"no result, see {log.relative_to(ROOT)}"
    test_log = copy / "build/tests" / args.sim / directory / name / "test.log"
    text = test_log.read_text(errors="replace") if test_log.is_file() else ""
    if result.group(1) == "PASS":
        return "survived", ""
    if "time-out" in result.group(2):
        return "time-out", result.group(2)
    if re.search(rf"(?m)(^|\s)FAIL {re.escape(name)}(\s|$)", text):
        return "killed", "testbench check"
    if args.assert_pattern and re.search(args.assert_pattern, text, re.M):
        return "killed", "assertion"
    return "error", f"{result.group(2)}, no testbench failure"


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the table.")
    parser.add_argument("ids", nargs="*", help="rows to run, all joined rows by default")
    parser.add_argument("--all", action="store_true", help="run the rows of every unit")
    parser.add_argument("--sim", required=True, help="simulator name for tools/run_tests.py")
    parser.add_argument("--elab", required=True, help="elaboration command, given the file list")
    parser.add_argument("--assert-pattern", default="", help="a failed assertion's log line")
    parser.add_argument("--timeout", type=float, default=300.0, help="seconds a step")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="rows at a time, by default the cores the process may use")
    args = parser.parse_args()
    with open(Path(__file__).with_name("table.csv"), newline="") as handle:
        rows = list(csv.DictReader(handle))
    problems = [f"{row['id']}: status '{row['status']}' not understood or without a reason"
                for row in rows
                if row["status"] not in EXPECTED or row["status"] and not row["reason"]]
    if sum(row["status"] == "waived" for row in rows) > 2:
        problems.append("more than two rows are waived")
    problems += [f"no row {name}" for name in set(args.ids) - {row["id"] for row in rows}]
    chosen = [row for row in rows
              if (row["id"] in args.ids if args.ids else args.all or row["unit"] in JOINED)]

    def timed(row):
        start = time.monotonic()
        try:
            return row, *mutate(row, args), time.monotonic() - start
        except Exception as error:
            return row, "error", f"runner error: {error!r}", time.monotonic() - start

    BUILD.mkdir(parents=True, exist_ok=True)
    start, outcomes = time.monotonic(), []
    print(f"{'row':4} {'unit':12} {'kind':8} {'test':24} {'result':9} {'expected':9} seconds")
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row, result, detail, seconds in pool.map(timed, chosen):
            expected, joined = EXPECTED.get(row["status"], "killed"), row["unit"] in JOINED
            mark = "" if result == expected else "  << fails" if joined else "  (unit not joined)"
            print(f"{row['id']:4} {row['unit']:12} {row['kind']:8} {row['test']:24} {result:9} "
                  f"{expected:9} {seconds:7.1f}  {detail}{mark}", flush=True)
            outcomes.append((result, expected, joined))

    skipped = [row["id"] for row in rows if row not in chosen]
    print(f"not run: {' '.join(skipped)}" if skipped else f"all {len(rows)} rows run")
    for problem in problems:
        print(f"table: {problem}")
    counts = collections.Counter(result for result, _, _ in outcomes)
    print(", ".join(f"{count} {result}" for result, count in sorted(counts.items()))
          + f" in {time.monotonic() - start:.0f} s")
    passed = sum(result == expected for result, expected, joined in outcomes if joined)
    failed = sum(result != expected for result, expected, joined in outcomes if joined)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or problems or not chosen else 0


if __name__ == "__main__":
    sys.exit(main())
