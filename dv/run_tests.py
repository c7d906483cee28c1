#!/usr/bin/env python3
import argparse
import concurrent.futures
import hashlib
import heapq
import itertools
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

# Each Verilator build is compiled in at least this many C++ units, so that a unit of the top-level
# build stays at a few MB on two cores as on eight, and its compile can take every free job.
OUTPUT_GROUPS = 16

# Below this many jobs the runs wait while a Verilator build compiles.
HOLD_JOBS = 4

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


@dataclass
class Task:
    rank: tuple  # lower runs first
    action: object  # returns the tasks that it makes ready


class Tokens:
    """A jobserver in the form GNU make reads, one token for each job of the run. Every task holds
    one while it runs, and the make of a Verilator build takes more for its compile jobs, so the
    compile of a large build spreads over the cores that no test wants."""

    def __init__(self, count, directory):
        self.path = directory / "jobserver"
        self.path.unlink(missing_ok=True)
        os.mkfifo(self.path)
        self.fd = os.open(self.path, os.O_RDWR | os.O_NONBLOCK)
        os.write(self.fd, b"+" * count)

    def take(self):
        try:
            return os.read(self.fd, 1)
        except BlockingIOError:
            return None

    def give(self, token):
        os.write(self.fd, token)

    def environment(self):
        # make takes tokens only beside the one its caller holds for it.
        return {**os.environ, "MAKEFLAGS": f"-j --jobserver-auth=fifo:{self.path}"}

    def close(self):
        os.close(self.fd)
        self.path.unlink(missing_ok=True)


def source_weight(filelist, seen=None):
    """Bytes of SystemVerilog that a file list reads, with the lists it includes, as a stand-in for
    the cost of its build and runs."""
    seen = set() if seen is None else seen
    total = 0
    for raw in Path(filelist).read_text().splitlines():
        words = raw.split("//", 1)[0].split()
        if len(words) == 2 and words[0] in ("-f", "-F") and words[1] not in seen:
            seen.add(words[1])
            total += source_weight(words[1], seen)
        elif len(words) == 1 and words[0].startswith("+incdir+"):
            for include in Path(words[0][len("+incdir+"):]).glob("*.svh"):
                if str(include) not in seen:
                    seen.add(str(include))
                    total += include.stat().st_size
        elif len(words) == 1 and not words[0].startswith("+") and Path(words[0]).is_file():
            total += Path(words[0]).stat().st_size
    return total


def build_key(test):
    digest = hashlib.sha1(f"{test.filelist}:{test.top}".encode()).hexdigest()[:8]
    return f"{test.top}_{digest}"


def run_command(command, log_path, timeout, cwd, environment=None):
    """Run one command in its own process group; returns (exit code or None on time-out, output)."""
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE, env=environment,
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
        self.build_seconds = {}
        self.builds = []  # Verilator builds not yet started, the largest first
        self.compiles = 0  # compiles waiting or running
        self.compile_lock = threading.Lock()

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
        return []

    def simulator_group(self, tests):
        # The first run fills the build cache and later seeds reuse it.
        self.run_simulator(tests[0])
        weight = source_weight(tests[0].filelist)
        return [Task((2, -weight, index), lambda test=test: self.run_simulator(test))
                for index, test in enumerate(tests[1:], start=1)]

    # VERILATOR
    # A build is split so that the single-threaded Verilation holds one job and the C++ compile as
    # many as are free.
    def verilate(self, group):
        test = group[0]
        directory = self.build / "verilator" / build_key(test)
        directory.mkdir(parents=True, exist_ok=True)
        command = [self.args.verilator, *shlex.split(self.args.verilator_flags),
                   "--output-groups", str(max(self.args.jobs, OUTPUT_GROUPS)), "-Mdir", str(directory),
                   "-o", "simulation",
                   "--top-module", test.top, *self.args.waivers, "-f", test.filelist]
        log = self.logs / f"{build_key(test)}.verilator_build.log"
        code, _, seconds = run_command(command, log, self.args.build_timeout, self.root)
        self.build_seconds[build_key(test)] = seconds
        if code != 0:
            reason = "build time-out" if code is None else f"build failed, see {log.relative_to(self.root)}"
            self.report_build(test, seconds, None, reason)
            return self.verilator_runs(group, None, reason) + self.next_build()
        with self.compile_lock:
            self.compiles += 1
        return [Task((0, 0, -source_weight(test.filelist)), lambda: self.compile(group, directory))]

    def body_makefile(self, directory, top):
        """A makefile that compiles the C++ units holding only test bodies with the options of
        --body-make-options, and every other unit as the build's own makefile does.

        A test body is an initial block with timing, which Verilator makes one coroutine with every
        task inlined. It runs once a test, so its units, most of the top-level build, need no
        optimization, while the units of the RTL's evaluation keep it.
        """
        makefile = f"V{top}.mk"
        settings = [word.split("=", 1) for word in shlex.split(self.args.body_make_options)]
        if not settings:
            return makefile
        definition = re.compile(r"^(?:VlCoroutine|void|\w[\w<>:, ]*) (\w+)\(.*\) \{$", re.M)
        # A testbench module that is not inlined into the top, such as one holding a class, puts its
        # name between the two parts.
        body = re.compile(r"_eval_initial__TOP__(\w+__)?Vtiming")
        # A testbench class named tests, or with a name ending in _tests, holds test bodies as static
        # tasks, and Verilator writes each class into files of its own.
        test_class = re.compile(r"__03a__03a(?:\w+_)?tests__Vclpkg__\d+\.cpp$")
        # An initial block that loops forever, such as a BFM or a monitor, runs every cycle, so its
        # unit keeps the build's level.
        forever = re.compile(r"^    while \(true\) \{$", re.M)
        # A file too large for a group is compiled as a unit of its own and is listed beside the
        # groups, so the units are taken from the fast list rather than from the group files.
        classes_file = directory / f"V{top}_classes.mk"
        classes = classes_file.read_text() if classes_file.is_file() else ""
        fast = re.search(r"^VM_CLASSES_FAST \+= \\\n((?:  \S+ \\\n)*)", classes, re.M)
        bodies = []
        for stem in sorted(fast.group(1).split()[::2] if fast else []):
            unit = directory / f"{stem}.cpp"
            parts = re.findall(r'^#include "([^"]+\.cpp)"', unit.read_text(), re.M) or [unit.name]
            names = []
            classes = False
            endless = False
            for part in parts:
                text = (directory / part).read_text(errors="replace")
                if test_class.search(part):
                    classes = True
                else:
                    names.extend(definition.findall(text))
                endless = endless or forever.search(text) is not None
            if (names or classes) and not endless and all(body.search(name) for name in names):
                bodies.append(unit.with_suffix(".o").name)
        if not bodies:
            return makefile
        lines = [f"include {makefile}"]
        lines += [f"{' '.join(bodies)}: private override {name} := {value}" for name, value in settings]
        # The precompiled header holds the build's own options, which the compiler refuses at
        # another optimization level, so these units read the headers themselves.
        lines.append(f"{' '.join(bodies)}: private override VK_PCH_I_FAST :=")
        (directory / "test_bodies.mk").write_text("\n".join(lines) + "\n")
        return "test_bodies.mk"

    def compile(self, group, directory):
        test = group[0]
        log = self.logs / f"{build_key(test)}.verilator_compile.log"
        verilation = self.build_seconds[build_key(test)]
        remaining = self.args.build_timeout - verilation
        try:
            command = ["make", "-C", str(directory), "-f", self.body_makefile(directory, test.top),
                       *shlex.split(self.args.make_options)]
            code, _, seconds = run_command(command, log, max(remaining, 1.0), self.root,
                                           self.tokens.environment())
        finally:
            with self.compile_lock:
                self.compiles -= 1
        binary = directory / "simulation"
        if code == 0 and binary.is_file():
            self.report_build(test, verilation, seconds, "")
            return self.verilator_runs(group, binary, "") + self.next_build()
        reason = "build time-out" if code is None else f"build failed, see {log.relative_to(self.root)}"
        self.report_build(test, verilation, seconds, reason)
        return self.verilator_runs(group, None, reason) + self.next_build()

    def next_build(self):
        if not self.builds:
            return []
        group = self.builds.pop(0)
        return [Task((0, 1, -source_weight(group[0].filelist)), lambda: self.verilate(group))]

    def report_build(self, test, verilation, compile_seconds, reason):
        total = verilation + (compile_seconds or 0.0)
        parts = f"Verilation {verilation:.1f} s"
        if compile_seconds is not None:
            parts += f", compile {compile_seconds:.1f} s"
        detail = f"  ({parts}{', ' + reason if reason else ''})"
        with self.print_lock:
            print(f"{'BUILD':<6} {build_key(test):<32} {'verilator':<10} {total:7.1f} s{detail}", flush=True)

    def verilator_runs(self, group, binary, reason):
        weight = source_weight(group[0].filelist)
        return [Task((2, -weight, index), lambda test=test: self.run_verilator(test, binary, reason))
                for index, test in enumerate(group)]

    def run_verilator(self, test, binary, build_reason):
        if binary is None:
            self.report(test, "verilator", Outcome("XFAIL" if "verilator" in test.xfail else "FAIL", build_reason, 0.0))
            return []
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
        return []

    # ALL
    def run(self, tests):
        """Runs every task once its inputs exist and a job is free.

        The queue is ordered by kind, then by the size of the testbench's sources: Verilator builds
        first, because the top-level one is the longest chain of the run, then the first run of
        each simulator group, which fills its build cache, then the other runs, those of the largest
        testbenches first.

        The Verilator builds run one at a time, the largest first. On fewer than four jobs no run
        starts while a compile is going, so that each build has every job that its compile can
        use, because two top-level builds side by side, each sharing its jobs with the runs, would
        take nearly twice as long each. On more jobs the runs go on beside a compile, because a
        build whose largest unit compiles alone would otherwise leave the other jobs idle.
        """
        groups = {}
        for test in tests:
            groups.setdefault(build_key(test), []).append(test)
        queue = []
        order = itertools.count()

        def push(task):
            heapq.heappush(queue, (task.rank, next(order), task.action))

        for group in groups.values():
            weight = source_weight(group[0].filelist)
            if "sim" in self.args.simulators:
                push(Task((1, -weight), lambda group=group: self.simulator_group(group)))
        if "verilator" in self.args.simulators:
            self.builds = sorted(groups.values(), key=lambda group: -source_weight(group[0].filelist))
            for task in self.next_build():
                push(task)

        self.tokens = Tokens(self.args.jobs, self.build)
        running = {}
        try:
            with concurrent.futures.ThreadPoolExecutor(max_workers=self.args.jobs) as pool:
                while queue or running:
                    while queue:
                        if self.compiles and self.args.jobs < HOLD_JOBS and queue[0][0][0] != 0:
                            break
                        token = self.tokens.take()
                        if token is None:
                            break
                        running[pool.submit(heapq.heappop(queue)[2])] = token
                    # A token that a compile gives back wakes no one, so a waiting queue polls.
                    done, _ = concurrent.futures.wait(running, timeout=0.5 if queue else None,
                                                      return_when=concurrent.futures.FIRST_COMPLETED)
                    for future in done:
                        self.tokens.give(running.pop(future))
                        for task in future.result():
                            push(task)
        finally:
            self.tokens.close()


def main():
    parser = argparse.ArgumentParser(description="Run the test list in the simulator and Verilator.")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--sim-command", required=True,
                        help="template with {filelist} {top} {seed} {cache} {plusargs}")
    parser.add_argument("--sim-random-init", default="",
                        help="options that start {module} from random state, with {seed}")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--verilator-flags", default="--main --exe --timing --assert",
                        help="Verilation options without --build, which the runner does itself")
    parser.add_argument("--make-options", default="",
                        help="variables for the make that compiles each Verilator build, such as OPT_FAST=-O1")
    parser.add_argument("--body-make-options", default="",
                        help="variables for the C++ units that hold only test bodies, such as OPT_FAST=-O0")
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
