#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"


def read_checks(path, corners):
    """Slack per check and corner, and the unrouted count, from the final hook's report."""
    slack = {}
    unrouted = None
    routed = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if len(words) == 3 and words[0] in ("setup", "hold") and re.fullmatch(NUMBER, words[2]):
            slack[(words[0], words[1])] = float(words[2])
        elif len(words) == 2 and words[0] == "unrouted_nets" and words[1].isdigit():
            unrouted = int(words[1])
        elif len(words) == 2 and words[0] == "design_is_routed" and words[1] in ("0", "1"):
            routed = words[1] == "1"
        else:
            raise ValueError(f"{path}:{number}: cannot parse '{line}'")
    for check in ("setup", "hold"):
        for corner in corners:
            if (check, corner) not in slack:
                raise ValueError(f"{path}: no {check} slack for corner {corner}")
    if unrouted is None or routed is None:
        raise ValueError(f"{path}: no routing figures")
    return slack, unrouted, routed


def count_drc(path):
    """Violations in a DRC report of the router's format; an empty report is clean."""
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        stripped = line.strip()
        if not stripped:
            continue
        if stripped.startswith("violation type:"):
            count += 1
        elif not re.match(r"(srcs:|bbox\s*=|comment:)", stripped):
            raise ValueError(f"{path}:{number}: cannot parse '{line}'")
    return count


def main():
    parser = argparse.ArgumentParser(
        description="Fails a finished layout on negative slack, unrouted nets or DRC violations.")
    parser.add_argument("reports", type=Path, help="the flow's report folder of one build")
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    parser.add_argument("--summary", type=Path, help="file for the figures, one a line")
    args = parser.parse_args()

    failures = []
    try:
        slack, unrouted, routed = read_checks(args.reports / "6_checks.rpt", args.corners)
        route_drc = count_drc(args.reports / "5_route_drc.rpt")
        final_drc = count_drc(args.reports / "6_final_drc.rpt")
    except (OSError, ValueError) as error:
        print(f"check_layout: {error}", file=sys.stderr)
        return 1

    lines = []
    for (check, corner), value in sorted(slack.items()):
        lines.append(f"worst {check} slack {corner}: {value:.1f} ps")
        if value < 0:
            failures.append(f"negative {check} slack at {corner}")
    lines.append(f"unrouted nets: {unrouted}")
    lines.append(f"router DRC violations: {route_drc}")
    lines.append(f"final DRC violations: {final_drc}")
    if unrouted or not routed:
        failures.append("unrouted nets")
    if route_drc or final_drc:
        failures.append("DRC violations")

    print("\n".join(lines))
    if args.summary:
        args.summary.write_text("\n".join(lines) + "\n")
    for failure in failures:
        print(f"check_layout: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
