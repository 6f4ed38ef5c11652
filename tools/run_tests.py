#!/usr/bin/env python3
import argparse
import collections
import fnmatch
import os
import queue
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
SIMULATORS = ("poppy", "verilator")
children = set()

# the cores this process may run on (its CPU affinity, as under taskset), not the machine's count
CORES = len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else os.cpu_count() or 1

# -O1 on the hot code builds the full-chip testbench much faster than the default -Os and runs it
# about as fast
VERILATOR = ["verilator", "--binary", "--assert", "--timing", "-Wno-fatal", "--top-module", "tb",
             "-o", "Vtb", "-MAKEFLAGS",
             "OPT_FAST=-O1" + (" OBJCACHE=ccache" if shutil.which("ccache") else "")]


# tests.txt holds the tests of make test and CI, long.txt beside it the long ones of make test-long
LISTINGS = ("tests.txt", "long.txt")


def read_tests(dv, listing_name="tests.txt"):
    tests = []
    folders = sorted({path.parent for name in LISTINGS for path in dv.rglob(name)})
    for folder in folders:
        directory = folder.relative_to(dv).as_posix()
        taken = {"cache", "obj.verilator", "build.log"}
        taken |= {path.name for path in folder.iterdir() if path.is_dir()}
        # the names of both listings of a folder are unique together, since they share its builds
        for listing in (folder / name for name in LISTINGS):
            if not listing.is_file():
                continue
            for number, line in enumerate(listing.read_text().splitlines(), 1):
                if not line.strip() or line.lstrip().startswith("#"):
                    continue
                name, plusargs, pre, post = ([part.strip() for part in line.split("|")]
                                             + [""] * 3)[:4]
                bad = (line.count("|") > 3 or name in taken
                       or not re.fullmatch(r"\w[\w.-]*", name, re.A)
                       or any(not arg.startswith("+") for arg in plusargs.split()))
                taken.add(name)
                if listing.name == listing_name:
                    tests.append(dict(directory=directory, name=name, key=f"{directory}/{name}",
                                      plusargs=plusargs.split(), pre=pre or "-", post=post or "-",
                                      error=f"{listing.name} line {number} not understood"
                                      if bad else ""))
    return tests


def chosen(test, patterns):
    for pattern in (pattern.removeprefix("dv/").rstrip("/") for pattern in patterns):
        if test["directory"].startswith(pattern + "/") or any(
                fnmatch.fnmatchcase(test[part], pattern) for part in ("key", "directory", "name")):
            return True
    return not patterns


def run(command, log, deadline, env=None, cpu=None):
    """runs command into log until deadline; adds its CPU seconds, and those of the descendants
    it waited for, to cpu[0]"""
    with open(log, "a") as handle:
        handle.write(f"$ {command if isinstance(command, str) else shlex.join(command)}\n")
        handle.flush()
        process = subprocess.Popen(command, cwd=ROOT, env=env, shell=isinstance(command, str),
                                   stdin=subprocess.DEVNULL, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        children.add(process)
        try:
            while not (waited := os.wait4(process.pid, os.WNOHANG))[0]:
                if time.monotonic() > deadline:
                    os.killpg(process.pid, signal.SIGKILL)
                    waited = os.wait4(process.pid, 0)
                    break
                time.sleep(0.05)
        finally:
            children.discard(process)
        process.returncode = code = os.waitstatus_to_exitcode(waited[1])
        if cpu is not None:
            cpu[0] += waited[2].ru_utime + waited[2].ru_stime
        if time.monotonic() > deadline and code:
            return "time-out"
    return f"killed by signal {-code}" if code < 0 else f"exit {code}" if code else ""


def run_test(test, sim, args, leader, cpu):
    folder = args.build / sim / test["directory"] / test["name"]
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    log = folder / "test.log"
    log.write_text("")
    values = dict(arg.partition("=")[::2] for arg in test["plusargs"])
    rand_init = values.get("+rand_init")
    if sim == "verilator":
        obj = args.build / "verilator" / test["directory"] / "obj.verilator"
        command = [str(obj / "Vtb"), f"+verilator+coverage+file+{folder / 'coverage.dat'}"]
        if rand_init:
            command += ["+verilator+rand+reset+2", f"+verilator+seed+{rand_init}"]

        # every build compiles the same runtime library, which ccache then takes from the first
        if leader:
            build_log = obj.parent / "build.log"
            obj.mkdir(parents=True, exist_ok=True)
            build_log.write_text("")
            build = VERILATOR + ["-f", f"dv/{test['directory']}/sim.f", "-Mdir", str(obj),
                                 "--build-jobs", str(args.build_jobs)]
            env = dict(os.environ)
            env.setdefault("CCACHE_DIR", str(ROOT / "build/ccache"))
            outcome = run(build + ["--coverage-line", "--coverage-user"] * args.coverage, build_log,
                          time.monotonic() + args.build_timeout, env, cpu)
            args.builds[test["directory"]] = outcome and (
                f"verilator build {outcome}, see {os.path.relpath(build_log)}")
            # the precompiled headers and objects are some hundreds of megabytes per build and
            # are not read again once the executable is linked (a full run filled the disk)
            for stale in [*obj.glob("*.gch"), *obj.glob("*.o"), *obj.glob("*.a")]:
                stale.unlink(missing_ok=True)
            args.ready["verilator", test["directory"]].set()
        if failure := args.builds.get(test["directory"], "no verilator build"):
            return failure, 0
    else:
        # poppy rewrites its cache on every run, so the first test of a folder fills the shared
        # one and the others start from copies of it
        shared = args.build / "poppy" / test["directory"] / "cache"
        cache = shared if leader else folder / "cache"
        if leader:
            shutil.rmtree(shared, ignore_errors=True)
            shared.mkdir(parents=True)
        elif shared.is_dir():
            shutil.copytree(shared, cache)
        command = ["poppy", "sim", "-f", f"dv/{test['directory']}/sim.f", "--top", "tb",
                   "--seed", values.get("+seed", "1"), "--cache", str(cache)]

        # the scope option, unlike the module one, refuses a name that is not in the design
        if rand_init:
            command.append(f"--two-state=random:{rand_init}")
            for scope in values.get("+rand_init_scope", "tb.u_dut").split(","):
                command += ["--two-state-scope", scope]

    env = dict(os.environ, BUILD=str(folder))
    deadline = time.monotonic() + args.timeout
    if test["pre"] != "-" and (outcome := run(test["pre"], log, deadline, env, cpu)):
        return f"pre {outcome}", 0
    start = log.stat().st_size
    plusargs = test["plusargs"] + [f"+name={test['name']}", f"+build={folder}"]
    if outcome := run(command + plusargs, log, deadline, env, cpu):
        return f"simulation {outcome}", 0
    text = log.read_bytes()[start:].decode(errors="replace")
    passed = re.search(rf"(?m)^\s*PASS {re.escape(test['name'])} checks=(\d+)\b", text)
    if re.search(rf"(?m)(^|\s)FAIL {re.escape(test['name'])}(\s|$)", text):
        return "FAIL line", 0
    if not passed or int(passed.group(1)) == 0:
        return "PASS line with checks=0" if passed else "no PASS line", 0
    if test["post"] != "-" and (outcome := run(test["post"], log, deadline, env, cpu)):
        return f"post {outcome}", 0
    return "", int(passed.group(1))


def main():
    parser = argparse.ArgumentParser(description="Run the testbenches under dv/.")
    parser.add_argument("patterns", nargs="*", help="dir, dir/test or glob, relative to dv/")
    parser.add_argument("--sim", choices=("poppy", "verilator", "both"), default="both")
    parser.add_argument("-j", "--jobs", type=int, default=CORES,
                        help="tests at a time, by default the cores the process may use")
    parser.add_argument("--timeout", type=float, default=300.0, help="seconds a test")
    parser.add_argument("--build-timeout", type=float, default=900.0, help="seconds a build")
    parser.add_argument("--coverage", action="store_true",
                        help="Verilator builds with line, branch and user coverage")
    parser.add_argument("--build", type=Path, default=ROOT / "build/tests", help="build folder")
    parser.add_argument("--long", action="store_true",
                        help="the tests of the long.txt files instead of those of tests.txt")
    parser.add_argument("--skip", action="append", default=[], metavar="SIM:PATTERN",
                        help="leave the tests that PATTERN matches out of simulator SIM's run")
    parser.add_argument("--list", action="store_true", help="list the tests and stop")
    args = parser.parse_args()
    args.build, args.jobs, args.builds = args.build.resolve(), max(1, args.jobs), {}
    # a build's compiler jobs: half the cores the process may use, at least two where there are
    # two, so that a build left alone at the end of a run does not hold one core only
    args.build_jobs = min(CORES, max(2, CORES // 2))
    tests = [test for test in read_tests(ROOT / "dv", LISTINGS[args.long])
             if chosen(test, args.patterns)]
    if not tests or args.list:
        print("\n".join(test["key"] for test in tests) or "no test found")
        return 0 if tests else 1
    sims = SIMULATORS if args.sim == "both" else (args.sim,)
    skips = [skip.partition(":")[::2] for skip in args.skip]
    if any(sim not in SIMULATORS or not pattern for sim, pattern in skips):
        sys.exit(f"--skip takes SIM:PATTERN with SIM one of {', '.join(SIMULATORS)}")

    # Verilator's runs first, since its builds are the longest jobs and should not be left to the
    # end of the run
    runs = [(test, sim) for sim in sorted(sims, key=lambda sim: sim != "verilator")
            for test in tests if not any(sim == skipped and chosen(test, [pattern])
                                         for skipped, pattern in skips)]
    known = {}
    for number, line in enumerate((ROOT / "dv/known_issues.txt").read_text().splitlines(), 1):
        parts = line.split(None, 2)
        if parts and not parts[0].startswith("#"):
            if len(parts) < 3 or parts[1] not in SIMULATORS + ("*",):
                sys.exit(f"dv/known_issues.txt line {number} not understood: {line}")
            known[parts[0].removeprefix("dv/"), parts[1]] = parts[2]

    # the first test of a folder builds or fills the cache, and the others wait for it before
    # they take a slot
    slots = threading.Semaphore(args.jobs)
    first = {}
    for test, sim in runs:
        if not test["error"]:
            first.setdefault((sim, test["directory"]), test)
    ready = args.ready = {(sim, test["directory"]): threading.Event() for test, sim in runs}
    results = queue.Queue()

    def job(test, sim):
        leader = first.get((sim, test["directory"])) is test
        if not leader and not test["error"]:
            ready[sim, test["directory"]].wait()
        with slots:
            start, detail, checks, cpu = time.monotonic(), test["error"], 0, [0.0]
            try:
                if not detail:
                    detail, checks = run_test(test, sim, args, leader, cpu)
            except Exception as error:
                detail = f"runner error: {error!r}"
            if sim == "poppy" and not leader:
                # a copied cache is some tens of megabytes and is not read again
                shutil.rmtree(args.build / sim / test["key"] / "cache", ignore_errors=True)
            ready[sim, test["directory"]].set()
        results.put((test, sim, detail, checks, time.monotonic() - start, cpu[0]))

    for test, sim in runs:
        threading.Thread(target=job, args=(test, sim), daemon=True).start()

    counts = collections.Counter()
    try:
        for _ in runs:
            test, sim, detail, checks, seconds, cpu = results.get()
            log = os.path.relpath(args.build / sim / test["key"] / "test.log")
            listed = known.get((test["key"], sim)) or known.get((test["key"], "*"))
            word = ("KNOWN" if listed else "FAIL") if detail else ("FIXED" if listed else "PASS")
            counts[word] += 1
            text = {"PASS": f"checks={checks}", "KNOWN": f"{detail}; listed: {listed}",
                    "FIXED": f"passes but is listed as a known issue ({listed})",
                    "FAIL": detail if test["error"] else f"{detail} ({log})"}[word]
            # wall time, and the CPU time of the test's commands (with the build for the first
            # Verilator test of a folder)
            print(f"{word:<6} {sim:<9} {test['key']}  {text}  [{seconds:.1f} s, cpu {cpu:.1f} s]",
                  flush=True)
    except KeyboardInterrupt:
        for process in list(children):
            os.killpg(process.pid, signal.SIGKILL)
        os._exit(130)
    print(f"known issues: {counts['KNOWN']} failed as listed, {counts['FIXED']} listed but passed")
    print(f"{counts['PASS'] + counts['FIXED']} passed, {counts['FAIL']} failed")
    return 1 if counts["FAIL"] else 0


if __name__ == "__main__":
    sys.exit(main())
