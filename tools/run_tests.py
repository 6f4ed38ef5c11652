#!/usr/bin/env python3
import argparse
import fnmatch
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DV = ROOT / "dv"
BUILD_ROOT = ROOT / "build" / "tests"
SIMULATORS = ("poppy", "verilator")
NAME_RE = re.compile(r"^[A-Za-z0-9_][A-Za-z0-9_.-]*$")
DEFAULT_SCOPE = "tb.u_dut"
RESERVED = ("cache", "obj.verilator", "build.log")
# -O1 on the hot code builds the full-chip testbench much faster than the default -Os and runs it
# about as fast
VERILATOR_FLAGS = ["--binary", "--assert", "--timing", "-Wno-fatal", "-MAKEFLAGS", "OPT_FAST=-O1"]

running = set()
running_lock = threading.Lock()


@dataclass
class Test:
    directory: str
    name: str
    plusargs: list
    pre: str
    post: str
    error: str = ""

    @property
    def key(self):
        return f"{self.directory}/{self.name}"


@dataclass
class Result:
    test: Test
    sim: str
    ok: bool
    detail: str
    seconds: float
    log: Path
    known: str = ""
    checks: int = 0


@dataclass
class Build:
    ok: bool = False
    detail: str = ""
    done: threading.Event = field(default_factory=threading.Event)


def parse_tests(path):
    directory = path.parent.relative_to(DV).as_posix()
    tests = []
    names = set()
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = [part.strip() for part in line.split("|")]
        name = fields[0]
        test = Test(directory, name, [], "-", "-")
        if len(fields) > 4 or not NAME_RE.match(name):
            test.name = name if NAME_RE.match(name) else f"line{number}"
            test.error = f"tests.txt line {number} not understood"
        elif name in names:
            test.error = f"tests.txt line {number} repeats the name"
        elif name in RESERVED or (path.parent / name).is_dir():
            test.error = f"tests.txt line {number}: {name} would share a build folder"
        else:
            try:
                test.plusargs = shlex.split(fields[1]) if len(fields) > 1 else []
            except ValueError as error:
                test.error = f"tests.txt line {number}: {error}"
            bad = [arg for arg in test.plusargs if not arg.startswith("+")]
            if bad:
                test.error = f"tests.txt line {number}: not a plusarg: {bad[0]}"
            test.pre = fields[2] if len(fields) > 2 and fields[2] else "-"
            test.post = fields[3] if len(fields) > 3 and fields[3] else "-"
        names.add(test.name)
        tests.append(test)
    if not (path.parent / "sim.f").is_file():
        for test in tests:
            test.error = test.error or f"{sim_file(directory)} is missing"
    return tests


def parse_known_issues():
    known = {}
    path = DV / "known_issues.txt"
    if not path.is_file():
        return known
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3 or parts[1] not in SIMULATORS + ("*",):
            sys.exit(f"{path} line {number} not understood: {line}")
        key = parts[0].removeprefix("dv/")
        known[(key, parts[1])] = parts[2]
    return known


def selected(test, patterns):
    if not patterns:
        return True
    for pattern in patterns:
        pattern = pattern.removeprefix("dv/").rstrip("/")
        if fnmatch.fnmatchcase(test.key, pattern) or fnmatch.fnmatchcase(test.directory, pattern):
            return True
        if test.directory.startswith(pattern + "/") or fnmatch.fnmatchcase(test.name, pattern):
            return True
    return False


def sim_file(directory):
    return os.path.relpath(DV / directory / "sim.f", ROOT)


def plusarg_value(plusargs, name):
    for arg in plusargs:
        if arg.startswith(f"+{name}="):
            return arg.split("=", 1)[1]
    return None


def run_step(command, log, deadline, env, shell=False):
    remaining = deadline - time.monotonic()
    if remaining <= 0:
        return "time-out"
    with open(log, "a") as handle:
        handle.write(f"$ {command if shell else shlex.join(command)}\n")
        handle.flush()
        process = subprocess.Popen(command, cwd=ROOT, env=env, shell=shell, stdout=handle,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        with running_lock:
            running.add(process)
        try:
            code = process.wait(timeout=remaining)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            handle.write(f"\n[run_tests] killed after the {remaining:.0f} s left of the limit\n")
            return "time-out"
        finally:
            with running_lock:
                running.discard(process)
    if code < 0:
        return f"killed by signal {-code}"
    return f"exit {code}" if code else ""


def build_verilator(directory, build, jobs, limit, coverage):
    obj = BUILD_ROOT / "verilator" / directory / "obj.verilator"
    log = obj.parent / "build.log"
    command = ["verilator", *VERILATOR_FLAGS, "-f", sim_file(directory), "--top-module", "tb",
               "-Mdir", str(obj), "-o", "Vtb", "--build-jobs", str(jobs)]
    if coverage:
        command += ["--coverage-line", "--coverage-user"]
    env = os.environ.copy()

    # every build compiles the same runtime library, which ccache then takes from the first
    if shutil.which("ccache"):
        command[command.index("-MAKEFLAGS") + 1] += " OBJCACHE=ccache"
        env.setdefault("CCACHE_DIR", str(BUILD_ROOT.parent / "ccache"))
    try:
        obj.mkdir(parents=True, exist_ok=True)
        log.write_text("")
        outcome = run_step(command, log, time.monotonic() + limit, env)
        build.ok = not outcome
        if outcome:
            build.detail = f"verilator build {outcome}, see {log.relative_to(ROOT)}"
    except Exception as error:
        build.detail = f"verilator build could not run: {error!r}"
    finally:
        build.done.set()


def simulator_command(test, sim, build_dir, cache):
    plusargs = list(test.plusargs) + [f"+name={test.name}", f"+build={build_dir}"]
    seed = plusarg_value(test.plusargs, "seed") or "1"
    rand_init = plusarg_value(test.plusargs, "rand_init")
    if sim == "poppy":
        command = ["poppy", "sim", "-f", sim_file(test.directory), "--top", "tb",
                   "--seed", seed, "--cache", str(cache)]
        if rand_init is not None:
            # the scope option, unlike the module one, refuses a name that is not in the design
            scopes = plusarg_value(test.plusargs, "rand_init_scope") or DEFAULT_SCOPE
            command.append(f"--two-state=random:{rand_init}")
            for scope in scopes.split(","):
                command += ["--two-state-scope", scope]
        return command + plusargs
    binary = BUILD_ROOT / "verilator" / test.directory / "obj.verilator" / "Vtb"
    command = [str(binary), f"+verilator+coverage+file+{build_dir / 'coverage.dat'}"]
    if rand_init is not None:
        command += ["+verilator+rand+reset+2", f"+verilator+seed+{rand_init}"]
    return command + plusargs


def run_test(test, sim, build, warm, limit):
    start = time.monotonic()
    build_dir = BUILD_ROOT / sim / test.directory / test.name
    log = build_dir / "test.log"
    result = Result(test, sim, False, "", 0.0, None if test.error else log)

    def finish(detail):
        result.detail = detail
        result.ok = not detail
        result.seconds = time.monotonic() - start
        return result

    if test.error:
        return finish(test.error)
    shutil.rmtree(build_dir, ignore_errors=True)
    build_dir.mkdir(parents=True)
    log.write_text("")

    # the directory's shared build
    shared_cache = BUILD_ROOT / "poppy" / test.directory / "cache"
    cache = build_dir / "cache"
    if sim == "verilator":
        build.done.wait()
        if not build.ok:
            return finish(build.detail)
    elif warm is None:
        shutil.rmtree(shared_cache, ignore_errors=True)
        shared_cache.mkdir(parents=True)
        cache = shared_cache
    else:
        # poppy rewrites its cache on every run, so each later test takes a copy of its own
        warm.done.wait()
        if shared_cache.is_dir():
            shutil.copytree(shared_cache, cache)

    env = dict(os.environ, BUILD=str(build_dir))
    start = time.monotonic()
    deadline = start + limit
    if test.pre != "-":
        outcome = run_step(test.pre, log, deadline, env, shell=True)
        if outcome:
            return finish(f"pre {outcome}")

    sim_log = build_dir / "sim.log"
    sim_log.write_text("")
    outcome = run_step(simulator_command(test, sim, build_dir, cache), sim_log, deadline, env)
    with open(log, "a") as handle:
        handle.write(sim_log.read_text())
    if outcome:
        return finish(f"simulation {outcome}")
    text = sim_log.read_text(errors="replace")
    if re.search(rf"(?m)^\s*FAIL {re.escape(test.name)}(\s|$)", text):
        return finish("FAIL line")
    match = re.search(rf"(?m)^\s*PASS {re.escape(test.name)} checks=(\d+)\b", text)
    if not match:
        return finish("no PASS line")
    result.checks = int(match.group(1))
    if result.checks == 0:
        return finish("PASS line with checks=0")

    if test.post != "-":
        outcome = run_step(test.post, log, deadline, env, shell=True)
        if outcome:
            return finish(f"post {outcome}")
    return finish("")


def run_guarded(test, sim, build, warm, limit):
    try:
        return run_test(test, sim, build, warm, limit)
    except Exception as error:
        return Result(test, sim, False, f"runner error: {error!r}", 0.0, None)


def report(result):
    where = f"{result.sim:<9} {result.test.key}"
    if result.ok and result.known:
        line = f"FIXED  {where}  passes but is listed as a known issue ({result.known})"
    elif result.ok:
        line = f"PASS   {where}  checks={result.checks}"
    elif result.known:
        line = f"KNOWN  {where}  {result.detail}; listed: {result.known}"
    else:
        line = f"FAIL   {where}  {result.detail}"
        if result.log:
            line += f" ({result.log.relative_to(ROOT)})"
    print(f"{line}  [{result.seconds:.1f} s]", flush=True)


def main():
    global DV, BUILD_ROOT
    parser = argparse.ArgumentParser(description="Run the testbenches under dv/.")
    parser.add_argument("patterns", nargs="*", help="dir, dir/test or glob, relative to dv/")
    parser.add_argument("--sim", choices=("poppy", "verilator", "both"), default="both")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=300.0, help="seconds a test")
    parser.add_argument("--build-timeout", type=float, default=900.0, help="seconds a build")
    parser.add_argument("--list", action="store_true", help="list the tests and stop")
    parser.add_argument("--coverage", action="store_true",
                        help="build Verilator with line, branch and user coverage")
    parser.add_argument("--dv", type=Path, default=DV, help="folder searched for tests.txt")
    parser.add_argument("--build", type=Path, default=BUILD_ROOT, help="folder for the test builds")
    args = parser.parse_args()
    DV = args.dv.resolve()
    BUILD_ROOT = args.build.resolve()

    tests = []
    for path in sorted(DV.rglob("tests.txt")):
        tests += [test for test in parse_tests(path) if selected(test, args.patterns)]
    if not tests:
        sys.exit("no test found" + (f" for {' '.join(args.patterns)}" if args.patterns else ""))
    if args.list:
        for test in tests:
            print(test.key)
        return 0
    known = parse_known_issues()
    sims = SIMULATORS if args.sim == "both" else (args.sim,)
    directories = sorted({test.directory for test in tests})

    builds = {directory: Build() for directory in directories}
    build_jobs = max(1, args.jobs // 2)
    results = []
    pool = ThreadPoolExecutor(max_workers=max(1, args.jobs))
    futures = []
    try:
        if "verilator" in sims:
            for directory in directories:
                futures.append(pool.submit(build_verilator, directory, builds[directory],
                                           build_jobs, args.build_timeout, args.coverage))

        # the first poppy test of a directory fills its cache, the rest start from copies
        first = {}
        for sim in sims:
            for test in tests:
                warm = None
                if sim == "poppy" and test.directory in first:
                    warm = first[test.directory]
                future = pool.submit(run_guarded, test, sim, builds[test.directory], warm,
                                     args.timeout)
                if sim == "poppy" and warm is None:
                    event = first[test.directory] = Build()
                    future.add_done_callback(lambda done, event=event: event.done.set())
                futures.append(future)

        for future in as_completed(futures):
            outcome = future.result()
            if isinstance(outcome, Result):
                outcome.known = known.get((outcome.test.key, outcome.sim)) or known.get(
                    (outcome.test.key, "*"), "")
                report(outcome)
                results.append(outcome)
    except KeyboardInterrupt:
        with running_lock:
            for process in running:
                os.killpg(process.pid, signal.SIGKILL)
        os._exit(130)
    pool.shutdown()

    passed = sum(result.ok for result in results)
    failed = sum(not result.ok and not result.known for result in results)
    known_failed = sum(not result.ok and bool(result.known) for result in results)
    known_passed = sum(result.ok and bool(result.known) for result in results)
    keys = {(result.test.key, result.sim) for result in results}
    if not args.patterns:
        for key, sim in known:
            runs = [(key, name) for name in sims] if sim == "*" else [(key, sim)]
            if sim in sims + ("*",) and not any(run in keys for run in runs):
                print(f"note: known issue {key} {sim} matches no test")
    print(f"known issues: {known_failed} failed as listed, {known_passed} listed but passed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
