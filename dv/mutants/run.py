#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "result"]
PASSED_LINE = re.compile(r"^\s*TEST PASSED\s*$", re.MULTILINE)
FAILED_LINE = re.compile(r"^\s*TEST FAILED", re.MULTILINE)

# Mutant runs end at the test's first error, because the kill is decided there and a failing
# top-level test would otherwise run on to its end or its watchdog. Baselines run in full.
STOP_AT_ERROR = "+STOP_AT_ERROR"

# Results that a run keeps: a survivor's killing test, an equivalence proof and a line that is gone.
KILLED_BY = "killed by "
EQUIVALENT = "equivalent"
LINE_GONE = "line gone"


def read_table(path):
    """Rows of a table, which may open with comment lines before its header."""
    lines = Path(path).read_text().splitlines()
    while lines and lines[0].startswith("#"):
        lines.pop(0)
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"run: {path} does not start with the header {' '.join(COLUMNS)}")
    rows = []
    for line in lines[1:]:
        if line.strip():
            values = line.split("\t")
            rows.append(dict(zip(COLUMNS, values + [""] * (len(COLUMNS) - len(values)))))
    return rows


def write_table(path, rows):
    comments = [line for line in Path(path).read_text().splitlines() if line.startswith("#")]
    text = "".join(line + "\n" for line in comments)
    text += "\t".join(COLUMNS) + "\n"
    text += "".join("\t".join(row[column] for column in COLUMNS) + "\n" for row in rows)
    Path(path).write_text(text)


def read_tests(path):
    tests = {}
    for raw in Path(path).read_text().splitlines():
        words = raw.split("#", 1)[0].split()
        if len(words) >= 4:
            if words[-1] == "xfail" or words[-1].startswith("xfail="):
                words = words[:-1]
            tests[words[0]] = {"filelist": words[1], "top": words[2], "seed": words[3],
                               "plusargs": words[4:]}
    return tests


def command_from(template, test, cache):
    words = []
    for word in shlex.split(template):
        if word == "{plusargs}":
            words.extend(test["plusargs"])
        else:
            words.append(word.format(filelist=test["filelist"], top=test["top"], seed=test["seed"],
                                     cache=cache))
    return words


# Output goes straight to the log, because a mutant that makes a checker fire every cycle writes
# gigabytes before the time-out, far more than the flow should hold in memory.
def run(command, cwd, log, timeout):
    with open(log, "w") as handle:
        handle.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        handle.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code


def killing_tests(row):
    """Tests named in a result such as "killed by dec_soft3_s2 (moved to line 40)"."""
    if not row["result"].startswith(KILLED_BY):
        return []
    return row["result"][len(KILLED_BY):].split(" (", 1)[0].split(",")


def passed(code, log):
    if code != 0:
        return False
    seen = False
    with open(log, errors="replace") as handle:
        for line in handle:
            if FAILED_LINE.search(line):
                return False
            seen = seen or bool(PASSED_LINE.search(line))
    return seen


def prepare(root, work):
    """A copy of rtl/ under work, with every other entry of the repository linked."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(root / "rtl", work / "rtl")
    for entry in root.iterdir():
        if entry.name not in ("rtl", "build", ".git"):
            (work / entry.name).symlink_to(entry)

    # Generated test inputs, such as the codeword pool, are read from build/.
    (work / "build").mkdir()
    for entry in (root / "build").iterdir() if (root / "build").is_dir() else []:
        if entry.name != "mutants":
            (work / "build" / entry.name).symlink_to(entry)


def drawn_rank(row, table):
    """Rank of the row's line among the lines of its file holding the same text when the row was
    drawn, read from the commit that added the row, or None without that history."""
    key = "\t".join([row["id"], row["unit"], row["file"], row["line"]])
    try:
        commits = subprocess.run(["git", "log", "--reverse", "--format=%H", "-S", key, "--", table],
                                 capture_output=True, text=True, check=True).stdout.split()
        if not commits:
            return None
        text = subprocess.run(["git", "show", f"{commits[0]}:{row['file']}"], capture_output=True,
                              text=True, check=True).stdout
    except (OSError, subprocess.CalledProcessError):
        return None
    lines = text.splitlines()
    number = int(row["line"])
    if not (0 < number <= len(lines) and row["old"] in lines[number - 1]):
        return None
    return sum(row["old"] in line for line in lines[:number - 1])


def apply_mutant(work, row, table="dv/mutants/table.tsv"):
    """Changes the one line; returns a note, or raises LookupError when the line is gone."""
    path = work / row["file"]
    if not row["file"].startswith("rtl/") or not path.is_file():
        raise LookupError(f"{row['file']} not found")
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    note = ""
    if not (0 < number <= len(lines) and row["old"] in lines[number - 1]):
        # A line that moved is found by its text. Where the text occurs more than once, the
        # occurrence is the one of the same rank as when the row was drawn.
        matches = [index + 1 for index, line in enumerate(lines) if row["old"] in line]
        if len(matches) > 1:
            rank = drawn_rank(row, table)
            matches = [matches[rank]] if rank is not None and rank < len(matches) else []
        if len(matches) != 1:
            raise LookupError(f"line {number} no longer holds the old text")
        note = f"moved to line {matches[0]}"
        number = matches[0]
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return note


class Flow:
    def __init__(self, args, tests):
        self.args = args
        self.tests = tests
        self.root = Path.cwd()
        self.build = Path(args.build).resolve()
        self.healthy = {}

    def simulate(self, work, test, log, stop_at_error=False):
        cache = work / "cache"
        if stop_at_error:
            test = dict(test, plusargs=test["plusargs"] + [STOP_AT_ERROR])
        lint = command_from(self.args.sim_lint_command, test, str(cache))
        code = run(lint, work, log.with_suffix(".build.log"), self.args.timeout)
        if code != 0:
            return "build-error"
        code = run(command_from(self.args.sim_command, test, str(cache)), work, log,
                   self.args.timeout)
        # A run cut by the wall clock is no kill, only the testbench's own watchdog is.
        if code is None:
            return "timeout"
        return "survived" if passed(code, log) else "killed"

    def baseline(self, name):
        work = self.build / f"baseline_{name}"
        prepare(self.root, work)
        result = self.simulate(work, self.tests[name], work / "test.log")
        return result == "survived"

    def mutant(self, row):
        # A row whose line is gone has left the table for good, even if its text turns up again.
        if row["result"].startswith(LINE_GONE):
            return row, row["result"]
        if row["test"] not in self.tests:
            return row, f"no-test ({row['test']})"
        work = self.build / row["id"]
        prepare(self.root, work)
        try:
            note = apply_mutant(work, row, self.args.table)
        except LookupError as error:
            return row, f"line-gone ({error})"
        result = self.simulate(work, self.tests[row["test"]], work / "test.log", stop_at_error=True)

        # A survivor is run again against the tests written to kill it.
        if result == "survived":
            for name in killing_tests(row):
                if name not in self.tests:
                    result = f"no-test ({name})"
                    break
                if not self.healthy.get(name, False):
                    result = f"baseline-fail ({name})"
                    break
                if self.simulate(work, self.tests[name], work / f"{name}.log",
                                 stop_at_error=True) == "killed":
                    result = KILLED_BY + name
                    break

        # An equivalent mutant must survive every test, or its proof is wrong.
        if row["result"].startswith(EQUIVALENT):
            if result == "survived":
                return row, row["result"]
            print(f"{row['id']} was proved equivalent but its test kills it, check the proof",
                  file=sys.stderr)
        return row, f"{result} ({note})" if note else result


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the table.")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--tests", default="dv/tests.list")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--sim-command", required=True)
    parser.add_argument("--sim-lint-command", required=True)
    parser.add_argument("--ids", nargs="*", help="only these rows")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=600.0)
    args = parser.parse_args()

    rows = read_table(args.table)
    tests = read_tests(args.tests)
    chosen = [row for row in rows if not args.ids or row["id"] in args.ids]
    unknown = set(args.ids or []) - {row["id"] for row in rows}
    if unknown:
        sys.exit(f"run: no rows {' '.join(sorted(unknown))} in {args.table}")
    if not chosen:
        sys.exit(f"run: {args.table} has no rows to run")

    flow = Flow(args, tests)

    # BASELINE
    # A test that fails on the unchanged design kills every mutant, so such rows are not run.
    active = [row for row in chosen if not row["result"].startswith(LINE_GONE)]
    names = sorted({name for row in active for name in [row["test"]] + killing_tests(row)
                    if name in tests})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        flow.healthy = dict(zip(names, pool.map(flow.baseline, names)))
    for name, good in flow.healthy.items():
        if not good:
            print(f"baseline of {name} fails, no mutant is judged by it")

    # MUTANTS
    runnable = [row for row in active if flow.healthy.get(row["test"], True)]
    for row in active:
        if row not in runnable:
            row["result"] = "baseline-fail"
    for row in chosen:
        if row not in active:
            print(f"{row['id']}\t{row['unit']}\t{row['file']}:{row['line']}\t{row['result']}")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, result in pool.map(flow.mutant, runnable):
            row["result"] = result
            print(f"{row['id']}\t{row['unit']}\t{row['file']}:{row['line']}\t{result}", flush=True)
    write_table(args.table, rows)

    # SUMMARY
    counts = {}
    for row in chosen:
        kind = row["result"].split(" (", 1)[0]
        if kind.startswith(KILLED_BY):
            kind = "killed by a new test"
        counts[kind] = counts.get(kind, 0) + 1
    print(", ".join(f"{count} {kind}" for kind, count in sorted(counts.items())))
    # A survivor fails the run until it gets a test that kills it or a proof of equivalence.
    good = {"killed", "killed by a new test", LINE_GONE}
    return 0 if all(kind in good or kind.startswith(EQUIVALENT) for kind in counts) else 1


if __name__ == "__main__":
    sys.exit(main())
