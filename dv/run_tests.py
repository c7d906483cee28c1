#!/usr/bin/env python3
import argparse
import concurrent.futures
import hashlib
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path

PASSED_LINE = re.compile(r"^\s*TEST PASSED\s*$", re.MULTILINE)
FAILED_LINE = re.compile(r"^\s*TEST FAILED", re.MULTILINE)


@dataclass
class Test:
    name: str
    filelist: str
    top: str
    seed: int
    plusargs: list = field(default_factory=list)
    xfail: tuple = ()  # simulators in which the test is a known failure
    random_init: str = ""  # module started from random state in the simulator


@dataclass
class Outcome:
    verdict: str  # PASS, FAIL, XFAIL, XPASS
    reason: str
    seconds: float


def parse_list(path):
    tests = []
    errors = []
    names = set()
    for number, raw in enumerate(Path(path).read_text().splitlines(), start=1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        # "xfail" marks a known failure in both simulators, "xfail=verilator" in one only.
        xfail = ()
        if words[-1] == "xfail":
            xfail = ("sim", "verilator")
        elif words[-1].startswith("xfail="):
            xfail = tuple(words[-1].split("=", 1)[1].split(","))
            if any(name not in ("sim", "verilator") for name in xfail):
                errors.append(f"{path}:{number}: unknown simulator in '{words[-1]}'")
                continue
        if xfail:
            words = words[:-1]
        if len(words) < 4:
            errors.append(f"{path}:{number}: expected 'name filelist top seed [+plusargs] [xfail[=SIMULATOR]]'")
            continue
        name, filelist, top, seed = words[:4]
        plusargs = [word for word in words[4:] if not word.startswith("random_init=")]
        random_init = next((word.split("=", 1)[1] for word in words[4:]
                            if word.startswith("random_init=")), "")
        if not seed.isdigit():
            errors.append(f"{path}:{number}: seed '{seed}' is not a number")
            continue
        if any(not word.startswith("+") for word in plusargs):
            errors.append(f"{path}:{number}: plusargs must start with '+' (or be random_init=MODULE)")
            continue
        if name in names:
            errors.append(f"{path}:{number}: test name '{name}' used twice")
            continue
        if not Path(filelist).is_file():
            errors.append(f"{path}:{number}: file list {filelist} not found")
            continue
        names.add(name)
        plusargs.append(f"+SEED={seed}")
        tests.append(Test(name, filelist, top, int(seed), plusargs, xfail, random_init))
    return tests, errors


def build_key(test):
    digest = hashlib.sha1(f"{test.filelist}:{test.top}".encode()).hexdigest()[:8]
    return f"{test.top}_{digest}"


def run_command(command, log_path, timeout, cwd):
    """Run one command in its own process group; returns (exit code or None on time-out, output)."""
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            output, _ = process.communicate(timeout=timeout)
            code = process.returncode
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            output, _ = process.communicate()
            code = None
        text = output.decode(errors="replace")
        log.write(text)
        if code is None:
            log.write(f"\n*** killed after {timeout} s\n")
    return code, text, time.monotonic() - start


def judge(test, code, text, seconds, simulator):
    if code is None:
        passed, reason = False, "time-out"
    elif code != 0:
        passed, reason = False, f"exit code {code}"
    elif FAILED_LINE.search(text):
        passed, reason = False, "printed TEST FAILED"
    elif not PASSED_LINE.search(text):
        passed, reason = False, "no TEST PASSED line"
    else:
        passed, reason = True, ""
    if simulator in test.xfail:
        return Outcome("XPASS" if passed else "XFAIL", reason if not passed else "known failure passed",
                       seconds)
    return Outcome("PASS" if passed else "FAIL", reason, seconds)


class Runner:
    def __init__(self, args):
        self.args = args
        self.root = Path.cwd()
        self.build = Path(args.build).resolve()
        self.logs = self.build / "logs"
        self.logs.mkdir(parents=True, exist_ok=True)
        self.print_lock = threading.Lock()
        self.results = []

    def report(self, test, simulator, outcome):
        with self.print_lock:
            self.results.append((test, simulator, outcome))
            detail = f"  ({outcome.reason})" if outcome.reason else ""
            print(f"{outcome.verdict:<6} {test.name:<32} {simulator:<10} {outcome.seconds:7.1f} s{detail}",
                  flush=True)

    # SIMULATOR
    def simulator_command(self, test):
        cache = self.build / "sim" / build_key(test)
        cache.mkdir(parents=True, exist_ok=True)
        template = self.args.sim_command
        words = []
        for word in shlex.split(template):
            if word == "{plusargs}":
                words.extend(test.plusargs)
                if test.random_init:
                    words.extend(word.format(seed=test.seed, module=test.random_init)
                                 for word in shlex.split(self.args.sim_random_init))
            else:
                words.append(word.format(filelist=test.filelist, top=test.top, seed=test.seed,
                                         cache=str(cache)))
        return words

    def run_simulator(self, test):
        log = self.logs / f"{test.name}.sim.log"
        code, text, seconds = run_command(self.simulator_command(test), log, self.args.timeout,
                                          self.root)
        self.report(test, "sim", judge(test, code, text, seconds, "sim"))

    def simulator_group(self, tests, pool):
        # The first run fills the build cache and later seeds reuse it.
        self.run_simulator(tests[0])
        return [pool.submit(self.run_simulator, test) for test in tests[1:]]

    # VERILATOR
    def verilator_build(self, test, jobs):
        directory = self.build / "verilator" / build_key(test)
        directory.mkdir(parents=True, exist_ok=True)
        command = [self.args.verilator, *shlex.split(self.args.verilator_flags),
                   "--build-jobs", str(jobs), "-Mdir", str(directory), "-o", "simulation",
                   "--top-module", test.top, *self.args.waivers, "-f", test.filelist]
        log = self.logs / f"{build_key(test)}.verilator_build.log"
        code, _, seconds = run_command(command, log, self.args.build_timeout, self.root)
        with self.print_lock:
            print(f"{'BUILD':<6} {build_key(test):<32} {'verilator':<10} {seconds:7.1f} s", flush=True)
        binary = directory / "simulation"
        if code == 0 and binary.is_file():
            return binary, ""
        reason = "build time-out" if code is None else f"build failed, see {log.relative_to(self.root)}"
        return None, reason

    def run_verilator(self, test, binary, build_reason):
        if binary is None:
            self.report(test, "verilator", Outcome("XFAIL" if "verilator" in test.xfail else "FAIL", build_reason, 0.0))
            return
        command = [str(binary), f"+verilator+seed+{test.seed}", "+verilator+rand+reset+2",
                   *test.plusargs]
        if self.args.coverage_dir:
            data = Path(self.args.coverage_dir).resolve() / f"{test.name}.dat"
            data.parent.mkdir(parents=True, exist_ok=True)
            data.unlink(missing_ok=True)  # a run that dies early must not leave older data behind
            command.append(f"+verilator+coverage+file+{data}")
        log = self.logs / f"{test.name}.verilator.log"
        code, text, seconds = run_command(command, log, self.args.timeout, self.root)
        self.report(test, "verilator", judge(test, code, text, seconds, "verilator"))

    def verilator_group(self, tests, pool, jobs):
        binary, reason = self.verilator_build(tests[0], jobs)
        return [pool.submit(self.run_verilator, test, binary, reason) for test in tests]

    # ALL
    def run(self, tests):
        groups = {}
        for test in tests:
            groups.setdefault(build_key(test), []).append(test)
        jobs = self.args.jobs
        # Each build may use every core. The small testbenches finish early, so the top-level build,
        # which takes longest, does not run on one core alone.
        build_jobs = jobs
        with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
            group_futures = []
            for group in groups.values():
                if "sim" in self.args.simulators:
                    group_futures.append(pool.submit(self.simulator_group, group, pool))
                if "verilator" in self.args.simulators:
                    group_futures.append(pool.submit(self.verilator_group, group, pool, build_jobs))
            run_futures = []
            for future in group_futures:
                run_futures.extend(future.result())
            for future in run_futures:
                future.result()


def main():
    parser = argparse.ArgumentParser(description="Run the test list in the simulator and Verilator.")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--sim-command", required=True,
                        help="template with {filelist} {top} {seed} {cache} {plusargs}")
    parser.add_argument("--sim-random-init", default="",
                        help="options that start {module} from random state, with {seed}")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--verilator-flags", default="--binary --timing --assert")
    parser.add_argument("--waivers", nargs="*", default=["rtl/lint_waivers.vlt"])
    parser.add_argument("--simulators", default="sim,verilator")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=300.0, help="seconds a run may take")
    parser.add_argument("--build-timeout", type=float, default=600.0)
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--coverage-dir", help="where Verilator runs write their coverage data")
    args = parser.parse_args()
    args.simulators = args.simulators.split(",")

    tests, errors = parse_list(args.list)
    for error in errors:
        print(error, file=sys.stderr)
    if args.only:
        tests = [test for test in tests if re.search(args.only, test.name)]
    for waiver in args.waivers:
        if not Path(waiver).is_file():
            errors.append(f"waiver file {waiver} not found")
            print(errors[-1], file=sys.stderr)

    runner = Runner(args)
    if not errors:
        runner.run(tests)

    passed = sum(1 for _, _, outcome in runner.results if outcome.verdict == "PASS")
    failed = sum(1 for _, _, outcome in runner.results if outcome.verdict in ("FAIL", "XPASS"))
    known = sum(1 for _, _, outcome in runner.results if outcome.verdict == "XFAIL")
    if errors:
        failed += max(1, len(errors))
    if not runner.results and not errors:
        print("no tests selected", file=sys.stderr)
        failed += 1
    if known:
        print(f"{known} known failures (XFAIL)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
