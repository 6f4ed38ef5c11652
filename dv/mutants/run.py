#!/usr/bin/env python3
import argparse
import csv
import re
import shlex
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "table.csv"
BUILD = ROOT / "build" / "mutants"

# units whose rows fail the target when their mutant is not killed
JOINED = ("bcr_ingress", "bcr_pow4", "bcr_xcorr", "bcr_solve", "bcr_nco", "bcr_cpe", "bcr_sync",
          "bcr_egress", "bcr_regs")

WAIVERS_ALLOWED = 2
EXPECTED = {"": "killed", "equivalent": "survived", "waived": "survived"}


@dataclass
class Outcome:
    row: dict
    result: str
    detail: str
    seconds: float


def rewrite_list(path, prefix):
    lines = []
    for raw in path.read_text().splitlines():
        words = raw.split()
        if not words or raw.lstrip().startswith("//"):
            lines.append(raw)
            continue
        lines.append(" ".join(f"{prefix}/{word}" if word.startswith("rtl/") else word
                              for word in words))
    path.write_text("\n".join(lines) + "\n")


def apply_mutant(row, copy):
    path = copy / "rtl" / row["file"]
    if not path.is_file():
        return f"{row['file']} is gone"
    lines = path.read_text().splitlines(keepends=True)
    recorded = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return f"line {row['line']} is gone from {row['file']}"
    # the line may have moved, so the match nearest its drawn place is taken
    index = min(matches, key=lambda match: (abs(match - recorded), match))
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    ending = "\n" if text.endswith("\n") else ""
    lines[index] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return ""


def prepare(row, copy):
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    problem = apply_mutant(row, copy)
    if problem:
        return problem

    prefix = copy.relative_to(ROOT).as_posix()
    for listing in (copy / "rtl").glob("*.f"):
        rewrite_list(listing, prefix)
    directory, name = row["test"].rsplit("/", 1)
    source = ROOT / "dv" / directory
    target = copy / "dv" / directory
    target.mkdir(parents=True)
    shutil.copy(source / "sim.f", target / "sim.f")
    rewrite_list(target / "sim.f", prefix)
    wanted = [line for line in (source / "tests.txt").read_text().splitlines()
              if line.split("|")[0].strip() == name]
    if len(wanted) != 1:
        return f"test {row['test']} not found in dv/{directory}/tests.txt"
    (target / "tests.txt").write_text(wanted[0] + "\n")
    return ""


def run_mutant(row, args):
    start = time.monotonic()
    copy = BUILD / row["id"]

    def done(result, detail=""):
        return Outcome(row, result, detail, time.monotonic() - start)

    problem = prepare(row, copy)
    if problem:
        return done("gone" if "gone" in problem else "error", problem)
    directory, name = row["test"].rsplit("/", 1)
    sim_f = (copy / "dv" / directory / "sim.f").relative_to(ROOT).as_posix()

    # a mutant that does not elaborate is no kill
    elab_log = copy / "elab.log"
    command = shlex.split(args.elab) + [sim_f]
    try:
        with open(elab_log, "w") as handle:
            code = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=args.timeout).returncode
    except subprocess.TimeoutExpired:
        return done("time-out", "elaboration")
    if code:
        return done("no-build", f"see {elab_log.relative_to(ROOT)}")

    run_log = copy / "run.log"
    command = [sys.executable, str(ROOT / "tools" / "run_tests.py"), "--sim", args.sim, "-j", "1",
               "--timeout", str(args.timeout), "--dv", str(copy / "dv"),
               "--build", str(copy / "tests"), row["test"]]
    with open(run_log, "w") as handle:
        subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    report = run_log.read_text(errors="replace")
    line = re.search(rf"^(PASS|FAIL|KNOWN)\s+{re.escape(args.sim)}\s+{re.escape(row['test'])}"
                     rf"\s+(.*)$", report, re.M)
    if not line:
        return done("error", f"no result, see {run_log.relative_to(ROOT)}")
    if line.group(1) == "PASS":
        return done("survived")
    detail = line.group(2)
    if "time-out" in detail:
        return done("time-out", detail)
    sim_log = copy / "tests" / args.sim / directory / name / "sim.log"
    text = sim_log.read_text(errors="replace") if sim_log.is_file() else ""
    if re.search(rf"^\s*(\S+\s+)?FAIL {re.escape(name)}\b", text, re.M):
        return done("killed", "testbench check")
    if args.assert_pattern and re.search(args.assert_pattern, text, re.M):
        return done("killed", "assertion")
    return done("error", f"{detail}, no testbench failure in {sim_log.relative_to(ROOT)}")


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the table.")
    parser.add_argument("ids", nargs="*", help="rows to run, all joined rows by default")
    parser.add_argument("--all", action="store_true", help="run the rows of every unit")
    parser.add_argument("--sim", required=True, help="simulator name for tools/run_tests.py")
    parser.add_argument("--elab", required=True, help="elaboration command, given the file list")
    parser.add_argument("--assert-pattern", default="", help="a failed assertion's log line")
    parser.add_argument("--timeout", type=float, default=300.0, help="seconds a mutant")
    parser.add_argument("-j", "--jobs", type=int, default=3)
    parser.add_argument("--table", type=Path, default=TABLE)
    args = parser.parse_args()

    with open(args.table, newline="") as handle:
        rows = list(csv.DictReader(handle))
    problems = []
    for row in rows:
        if row["status"] not in EXPECTED:
            problems.append(f"{row['id']}: status '{row['status']}' not understood")
        elif row["status"] and not row["reason"].strip():
            problems.append(f"{row['id']}: {row['status']} without a reason")
    waived = [row["id"] for row in rows if row["status"] == "waived"]
    if len(waived) > WAIVERS_ALLOWED:
        problems.append(f"{len(waived)} rows waived ({', '.join(waived)}), "
                        f"at most {WAIVERS_ALLOWED} may be")

    chosen = [row for row in rows if (row["id"] in args.ids if args.ids
                                      else args.all or row["unit"] in JOINED)]
    if args.ids and len(chosen) != len(set(args.ids)):
        problems.append("unknown row in " + " ".join(args.ids))
    BUILD.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        outcomes = list(pool.map(lambda row: run_mutant(row, args), chosen))

    failed = passed = 0
    print(f"{'row':4} {'unit':12} {'kind':8} {'test':24} {'result':9} {'expected':9} seconds")
    for outcome in outcomes:
        row = outcome.row
        expected = EXPECTED.get(row["status"], "killed")
        joined = row["unit"] in JOINED
        met = outcome.result == expected
        if joined:
            passed += met
            failed += not met
        mark = "" if met else ("  << fails" if joined else "  (unit not joined)")
        note = f"  {outcome.detail}" if outcome.detail else ""
        print(f"{row['id']:4} {row['unit']:12} {row['kind']:8} {row['test']:24} "
              f"{outcome.result:9} {expected:9} {outcome.seconds:7.1f}{note}{mark}", flush=True)

    with open(BUILD / "results.csv", "w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(("id", "unit", "test", "result", "expected", "seconds", "detail"))
        for outcome in outcomes:
            writer.writerow((outcome.row["id"], outcome.row["unit"], outcome.row["test"],
                             outcome.result, EXPECTED.get(outcome.row["status"], "killed"),
                             f"{outcome.seconds:.1f}", outcome.detail))

    skipped = [row["id"] for row in rows if row not in chosen]
    if skipped:
        print(f"not run: {' '.join(skipped)}")
    for problem in problems:
        print(f"table: {problem}")
    counts = {}
    for outcome in outcomes:
        counts[outcome.result] = counts.get(outcome.result, 0) + 1
    print("mutants: " + ", ".join(f"{count} {result}" for result, count in sorted(counts.items()))
          + f" in {time.monotonic() - start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or problems or not outcomes else 0


if __name__ == "__main__":
    sys.exit(main())
