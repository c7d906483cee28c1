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


LIMIT_KINDS = {"max slew": ("transition", "Slew", "ps"), "max capacitance": ("capacitance", "Cap", "fF")}
LIMIT_ROW = re.compile(rf"(\S+)\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})\s+\(VIOLATED\)")


def read_limits(path, corner):
    """Pins and ports over their maximum transition or capacitance in one corner's report."""
    violations = {"transition": [], "capacitance": []}
    kind = None
    started = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        stripped = line.strip()
        if not stripped:
            continue
        words = stripped.split()
        row = LIMIT_ROW.fullmatch(stripped)
        if not started:
            if words != ["limits", corner]:
                raise ValueError(f"{path}:{number}: expected 'limits {corner}', found '{line}'")
            started = True
        elif stripped in LIMIT_KINDS:
            kind = LIMIT_KINDS[stripped]
        elif kind and words == ["Pin", "Limit", kind[1], "Slack"]:
            pass
        elif kind and re.fullmatch(r"-+", stripped):
            pass
        elif kind and row:
            violations[kind[0]].append((row.group(1), float(row.group(3)), kind[2]))
        else:
            raise ValueError(f"{path}:{number}: cannot parse '{line}'")
    if not started:
        raise ValueError(f"{path}: empty report")
    return violations


def main():
    parser = argparse.ArgumentParser(
        description="Fails a finished layout on negative slack, unrouted nets, DRC violations or "
                    "pins over their maximum transition or capacitance.")
    parser.add_argument("reports", type=Path, help="the flow's report folder of one build")
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    parser.add_argument("--summary", type=Path, help="file for the figures, one a line")
    args = parser.parse_args()

    failures = []
    try:
        slack, unrouted, routed = read_checks(args.reports / "6_checks.rpt", args.corners)
        route_drc = count_drc(args.reports / "5_route_drc.rpt")
        final_drc = count_drc(args.reports / "6_final_drc.rpt")
        limits = {corner: read_limits(args.reports / f"6_limits_{corner}.rpt", corner)
                  for corner in args.corners}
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
    for corner in args.corners:
        for kind, violations in limits[corner].items():
            line = f"max {kind} violations {corner}: {len(violations)}"
            if violations:
                pin, value, unit = violations[0]
                line += f", worst {pin} at {value:.1f} {unit}"
                failures.append(f"max {kind} violations at {corner}")
            lines.append(line)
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
