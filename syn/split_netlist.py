#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(?:#\s*\(.*?\)\s*)?(\\\S+\s|[A-Za-z_][\w$\[\]]*)\s*\(")


def read_modules(path):
    """Module name to its text, in file order."""
    modules = {}
    name = None
    lines = []
    with open(path) as handle:
        for line in handle:
            match = MODULE.match(line)
            if match:
                name = match.group(1)
                lines = [line]
            elif name is not None:
                lines.append(line)
                if line.startswith("endmodule"):
                    modules[name] = "".join(lines)
                    name = None
    return modules


def children(text, names):
    found = set()
    for line in text.splitlines()[1:]:
        match = INSTANCE.match(line)
        if match and match.group(1) in names:
            found.add(match.group(1))
    return found


def main():
    parser = argparse.ArgumentParser(
        description="Writes one module of a hierarchical netlist with the modules below it, where "
                    "modules named as boxes are left out.")
    parser.add_argument("netlist", type=Path)
    parser.add_argument("top")
    parser.add_argument("output", type=Path)
    parser.add_argument("--box", action="append", default=[], help="a module left out, once for each")
    parser.add_argument("--list", action="store_true", help="prints the tree's modules and stops")
    args = parser.parse_args()

    modules = read_modules(args.netlist)
    if args.top not in modules:
        print(f"split_netlist: no module {args.top} in {args.netlist}", file=sys.stderr)
        return 1

    order = []
    pending = [args.top]
    while pending:
        name = pending.pop()
        if name in order or (name in args.box and name != args.top):
            continue
        order.append(name)
        pending.extend(sorted(children(modules[name], modules)))
    if args.list:
        print("\n".join(order))
        return 0
    with open(args.output, "w") as handle:
        for name in reversed(order):
            handle.write(modules[name])
    return 0


if __name__ == "__main__":
    sys.exit(main())
