#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

from run_tests import parse_list

FIELD = re.compile("\x01([a-zA-Z]+)\x02([^\x01]*)")
COUNTED = "rtl/"
EXCLUDED_TREES = ("rtl/checkers/",)
COVER_TREE = "dv/cover/"


def parse_data(path, errors):
    """Points of a Verilator coverage file as (fields, count). A line that is neither a comment nor
    a point is an error, so a changed file format cannot drop points unseen."""
    points = []
    for number, raw in enumerate(Path(path).read_text(errors="replace").splitlines(), start=1):
        if not raw.strip() or raw.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", raw)
        if not match:
            errors.append(f"{path}:{number}: unparsed line '{raw[:60]}'")
            continue
        points.append((dict(FIELD.findall(match.group(1))), int(match.group(2))))
    return points


def expected_files(filelist, whole_files, seen=None):
    """Files of the shipped build that hold a module and so must appear in the data."""
    seen = set() if seen is None else seen
    files = []
    for raw in Path(filelist).read_text().splitlines():
        words = raw.split("//", 1)[0].split()
        if len(words) == 2 and words[0] == "-f" and words[1] not in seen:
            seen.add(words[1])
            files.extend(expected_files(words[1], whole_files, seen))
        elif len(words) == 1 and words[0].endswith(".sv") and counted(words[0], whole_files):
            if re.search(r"^\s*module\b", Path(words[0]).read_text(), re.M):
                files.append(words[0])
    return files


def source_points(points):
    """Line and branch points of the merged data, summed over instances.

    A line is covered when a line point that spans it was hit. Branches are both arms of every if
    and conditional operator and every case item, which Verilator files as line points.
    """
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    for fields, count in points:
        file = fields.get("f", "")
        page = fields.get("page", "")
        number = int(fields.get("l", "0"))
        key = (number, fields.get("n", ""), fields.get("o", ""))
        if page.startswith("v_branch/") or (page.startswith("v_line/") and key[2] == "case"):
            branches[file][key] += count
        if page.startswith("v_line/"):
            for span in fields.get("S", str(number)).split(","):
                first, _, last = span.partition("-")
                for line in range(int(first), int(last or first) + 1):
                    lines[file][line] = max(lines[file][line], count)
    return lines, branches


def parse_exclusions(path, errors):
    """Rows of 'file | source text | arm | reason'. A file row with '*' excludes the whole file."""
    rows = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), start=1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in raw.split("|")]
        if len(parts) != 4 or not all(parts):
            errors.append(f"{path}:{number}: expected 'file | source text | arm | reason'")
            continue
        rows.append((number, *parts))
    return rows


def resolve_exclusions(rows, path, errors):
    """Line ranges and arms to exclude, by file. The source text must name exactly one line.

    The arm "function" takes the function that starts on the line, up to its endfunction.
    """
    whole_files = set()
    excluded = defaultdict(list)  # file -> [(first line, last line, arm)]
    for number, file, text, arm, _ in rows:
        if text == "*":
            whole_files.add(file)
            continue
        source = Path(file)
        if not source.is_file():
            errors.append(f"{path}:{number}: {file} not found")
            continue
        lines = [line.strip() for line in source.read_text().splitlines()]
        matches = [index for index, line in enumerate(lines, start=1) if line == text]
        if len(matches) != 1:
            errors.append(f"{path}:{number}: '{text}' found {len(matches)} times in {file}, not once")
            continue
        first = last = matches[0]
        if arm == "function":
            ends = [index for index in range(first, len(lines) + 1)
                    if lines[index - 1].startswith("endfunction")]
            if not ends:
                errors.append(f"{path}:{number}: no endfunction after '{text}'")
                continue
            last, arm = ends[0], "*"
        excluded[file].append((first, last, arm))
    return whole_files, excluded


def counted(file, whole_files):
    return (file.startswith(COUNTED) and not file.startswith(EXCLUDED_TREES)
            and not any(file == whole or (whole.endswith("/") and file.startswith(whole))
                        for whole in whole_files))


def plan_cover_points(path, errors):
    """Names in the first column of the table under the test plan's Cover points heading."""
    text = Path(path).read_text()
    match = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=]+\n|\Z)", text, re.M | re.S)
    if not match:
        errors.append(f"{path}: no 'Cover points' section")
        return []
    names = re.findall(r"^   \* - ``([a-z0-9_.]+)``", match.group(1), re.M)
    if not names:
        errors.append(f"{path}: the Cover points section lists no point")
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description="Merge Verilator coverage data and check it.")
    parser.add_argument("--data", required=True, help="folder of one .dat file a test run")
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--tests", required=True, help="test list, to name runs without data")
    parser.add_argument("--filelist", required=True, help="file list of the shipped block")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--minimum", type=float, default=90.0)
    args = parser.parse_args()

    errors = []
    data = sorted(Path(args.data).glob("*.dat"))
    if not data:
        print(f"coverage: no data in {args.data}; make test writes it from its Verilator runs",
              file=sys.stderr)
        return 1

    # A failing test stays in the list as a known issue. A Verilator run that fails stops before
    # it writes its data, so a test marked as a known failure there is named but does not fail.
    tests, list_errors = parse_list(args.tests)
    errors.extend(list_errors)
    if not tests:
        errors.append(f"{args.tests} holds no test")
    runs = {path.stem for path in data}
    missing = [test for test in tests if test.name not in runs]
    known = [test.name for test in missing if "verilator" in test.xfail]
    print(f"coverage data of {len(data)} runs, {len(missing)} tests of the list without data, "
          f"{len(known)} of them known failures in Verilator")
    for name in known:
        print(f"coverage: known failure without data: {name}")
    for test in missing:
        if test.name not in known:
            errors.append(f"no data from test {test.name}")

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    command = [args.verilator_coverage, "--write", str(merged), *map(str, data)]
    if subprocess.run(command).returncode != 0:
        print(f"coverage: {args.verilator_coverage} failed", file=sys.stderr)
        return 1
    points = parse_data(merged, errors)

    rows = parse_exclusions(args.exclusions, errors)
    whole_files, excluded = resolve_exclusions(rows, args.exclusions, errors)
    lines, branches = source_points(points)

    # LINES AND BRANCHES
    used = set()
    uncovered = []
    table = []
    total = [0, 0, 0, 0]
    for file in sorted(set(lines) | set(branches)):
        if not counted(file, whole_files):
            continue
        dropped = excluded.get(file, [])
        line_counts = {}
        for number, count in lines[file].items():
            hits = [(first, arm) for first, last, arm in dropped
                    if first <= number <= last and arm == "*"]
            used.update((file, *hit) for hit in hits)
            if not hits:
                line_counts[number] = count
        branch_counts = {}
        for key, count in branches[file].items():
            hits = [(first, arm) for first, last, arm in dropped
                    if first <= key[0] <= last and arm in ("*", key[2])]
            used.update((file, *hit) for hit in hits)
            if not hits:
                branch_counts[key] = count
        uncovered.extend(f"{file}:{number} line" for number, count in sorted(line_counts.items())
                         if count == 0)
        uncovered.extend(f"{file}:{key[0]} {key[2]}" for key, count in sorted(branch_counts.items())
                         if count == 0)
        figures = [sum(count > 0 for count in line_counts.values()), len(line_counts),
                   sum(count > 0 for count in branch_counts.values()), len(branch_counts)]
        total = [a + b for a, b in zip(total, figures)]
        table.append((file, figures))
    for file, entries in excluded.items():
        for line, _, arm in entries:
            if (file, line, arm) not in used:
                errors.append(f"{args.exclusions}: {file}:{line} arm {arm} has no coverage point")

    report = [f"{'file':<34} {'lines':>15} {'branches':>15}"]
    for file, (line_hit, line_total, branch_hit, branch_total) in table:
        report.append(f"{file:<34} {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):5.1f}% "
                      f"{branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
    report.extend(["", "not covered:", *(f"  {point}" for point in uncovered)])
    if known:
        report.extend(["", "known failures in Verilator, without data:", *(f"  {name}" for name in known)])
    line_figure = percent(total[0], total[1])
    branch_figure = percent(total[2], total[3])
    report.append(f"{'RTL':<34} {total[0]:>5}/{total[1]:<5} {line_figure:5.1f}% "
                  f"{total[2]:>5}/{total[3]:<5} {branch_figure:5.1f}%")
    if not table:
        errors.append("no RTL file in the coverage data")
    for file in expected_files(args.filelist, whole_files):
        if file not in lines and file not in branches:
            errors.append(f"{file} is in the shipped build but not in the coverage data")
    if line_figure < args.minimum:
        errors.append(f"line coverage {line_figure:.1f}% is below {args.minimum:.0f}%")
    if branch_figure < args.minimum:
        errors.append(f"branch coverage {branch_figure:.1f}% is below {args.minimum:.0f}%")

    # COVER POINTS
    hits = defaultdict(int)
    for fields, count in points:
        if fields.get("page", "").startswith("v_user") and fields.get("f", "").startswith(COVER_TREE):
            module = fields["page"].split("/", 1)[1]
            name = fields.get("o", "")
            hits[f"{module}.{name}"] += count
    planned = plan_cover_points(args.plan, errors)
    report.append("")
    report.append(f"{'cover point':<58} {'hits':>10}")
    for name in planned:
        count = hits.get(name)
        report.append(f"{name:<58} {'absent' if count is None else count:>10}")
        if count is None:
            errors.append(f"cover point {name} is not in the data")
        elif count == 0:
            errors.append(f"cover point {name} was not hit")
    for name in sorted(set(hits) - set(planned)):
        errors.append(f"cover point {name} is not listed in the test plan")

    text = "\n".join(report)
    print(text)
    (out / "summary.txt").write_text(text + "\n")
    for error in errors:
        print(f"coverage: {error}", file=sys.stderr)
    print(f"coverage: lines {line_figure:.1f}%, branches {branch_figure:.1f}%, "
          f"{sum(1 for name in planned if hits.get(name))} of {len(planned)} cover points hit, "
          f"{'failed' if errors else 'passed'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
