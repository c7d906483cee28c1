#!/usr/bin/env python3
import argparse
import glob
import re
import subprocess
import sys
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "result"]

# LINE CLASSES
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|longint|shortint|genvar|input|output|inout|localparam|"
    r"parameter|typedef|import|export|module|endmodule|function|endfunction|task|endtask|interface|"
    r"endinterface|modport|package|endpackage|struct|enum|bind|`\w+)\b")
TYPED_DECLARATION = re.compile(
    r"^[A-Za-z_]\w*(::\w+)?\s+(\[[^\]]*\]\s*)*[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*(,\s*\w+)*;$")
BLOCK_ONLY = re.compile(
    r"^((end|begin|else|endcase|endgenerate|generate|join|fork|default\s*:)\s*)+(:\s*\w+\s*)?$")
HEADER = re.compile(r"^(always\w*|initial|final|for|foreach|while|repeat|(unique\s+|priority\s+)?case[zx]?)\b")
INSTANCE = re.compile(r"^([.)#]|[A-Za-z_]\w*\s+(#\s*\(|[A-Za-z_]\w*\s*\())")
ALWAYS = re.compile(r"^always(_ff|_comb|_latch)?\b")

# A line counts as control when it assigns a signal named like state, valid, ready, enable,
# a counter or a state machine.
CONTROL_NAME = re.compile(
    r"(state|valid|ready|enable|(^|[_.])en($|_)|count|counter|cnt|fsm|busy|pending|done|credit)",
    re.IGNORECASE)


def strip_comments(lines):
    stripped = []
    in_block = False
    for line in lines:
        text = ""
        position = 0
        while position < len(line):
            if in_block:
                close = line.find("*/", position)
                if close < 0:
                    position = len(line)
                else:
                    in_block = False
                    position = close + 2
            else:
                block = line.find("/*", position)
                comment = line.find("//", position)
                if comment >= 0 and (block < 0 or comment < block):
                    text += line[position:comment]
                    position = len(line)
                elif block >= 0:
                    text += line[position:block]
                    in_block = True
                    position = block + 2
                else:
                    text += line[position:]
                    position = len(line)
        stripped.append(text.strip())
    return stripped


def split_assignment(text):
    """Returns (target, operator, expression) of an assignment, or None."""
    depth = 0
    for index, char in enumerate(text):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and text.startswith("<=", index):
            return text[:index], "<=", text[index + 2:]
        elif depth == 0 and char == "=" and text[index - 1:index] not in ("=", "!", "<", ">") \
                and text[index + 1:index + 2] != "=":
            return text[:index], "=", text[index + 1:]
    return None


def expression_span(text):
    """Start and end of the part of a statement that may be mutated."""
    match = re.match(r"^(else\s+)?if\s*\(", text)
    if match:
        depth = 0
        for index in range(match.end() - 1, len(text)):
            depth += {"(": 1, ")": -1}.get(text[index], 0)
            if depth == 0:
                return match.end(), index
        return None
    body = text
    offset = 0
    label = re.match(r"^[\w:']+(\s*,\s*[\w:']+)*\s*:\s*(?!:)", text)
    if label and not text.startswith("assign"):
        offset = label.end()
        body = text[offset:]
    parts = split_assignment(body)
    if parts is None:
        match = re.match(r"^return\b", body)
        if match:
            return offset + match.end(), len(text)
        return None
    target, operator, expression = parts
    start = offset + len(target) + len(operator)
    return start, len(text)


def replace_first(pattern, replacement):
    def operator(text, start, end):
        match = re.compile(pattern).search(text, start, end)
        if not match:
            return None
        new = replacement(match) if callable(replacement) else match.expand(replacement)
        return text[:match.start()] + new + text[match.end():]
    return operator


def flip_constant(match):
    width, base, digits = match.group(1), match.group(2).lower(), match.group(3).replace("_", "")
    value = int(digits, {"b": 2, "d": 10, "h": 16, "o": 8}[base]) ^ 1
    formatted = {"b": format(value, "b"), "d": str(value), "h": format(value, "x"),
                 "o": format(value, "o")}[base]
    return f"{width}'{match.group(2)}{formatted}"


def negate_condition(text, start, end):
    if not re.match(r"^(else\s+)?if\s*\(", text):
        return None
    return text[:start] + "!(" + text[start:end] + ")" + text[end:]


# FAULTS
OPERATORS = [
    ("eq_to_ne", replace_first(r"(?<![=!<>])==(?!=)", "!=")),
    ("ne_to_eq", replace_first(r"!=(?!=)", "==")),
    ("lt_to_le", replace_first(r" < ", " <= ")),
    ("le_to_lt", replace_first(r" <= ", " < ")),
    ("gt_to_ge", replace_first(r" > ", " >= ")),
    ("ge_to_gt", replace_first(r" >= ", " > ")),
    ("plus_to_minus", replace_first(r" \+ ", " - ")),
    ("minus_to_plus", replace_first(r" - ", " + ")),
    ("and_to_or", replace_first(r" && ", " || ")),
    ("or_to_and", replace_first(r" \|\| ", " && ")),
    ("bitand_to_bitor", replace_first(r" & ", " | ")),
    ("bitor_to_bitand", replace_first(r" \| ", " & ")),
    ("flip_constant", replace_first(r"(\d+)'([bBdDhHoO])([0-9a-fA-F_]+)", flip_constant)),
    ("flip_fill", replace_first(r"'([01])(?![\w'])", lambda match: "'" + str(1 - int(match.group(1))))),
    ("drop_not", replace_first(r"!(?!=)\s*", "")),
    ("negate_condition", negate_condition),
]


def candidates(path):
    lines = Path(path).read_text().splitlines()
    code = strip_comments(lines)
    found = []
    depth = 0
    always_depth = None
    always_open = False
    in_function = False
    for number, text in enumerate(code, start=1):
        if re.match(r"^function\b", text):
            in_function = True
        elif re.match(r"^endfunction\b", text):
            in_function = False
        words = re.findall(r"\b(begin|end|case[zx]?|endcase)\b", text)
        if ALWAYS.match(text):
            always_depth = depth
            always_open = False
        in_always = always_depth is not None
        for word in words:
            depth += 1 if word in ("begin", "case", "casez", "casex") else -1
            if word == "begin":
                always_open = True
        keep = (text and not DECLARATION.match(text) and not TYPED_DECLARATION.match(text)
                and not BLOCK_ONLY.match(text) and not HEADER.match(text)
                and not INSTANCE.match(text) and not text.startswith("assert")
                and not re.match(r"^\w+\s*:\s*(assert|assume|cover)\b", text))
        is_assign = text.startswith("assign ")
        if keep and (in_always or in_function or is_assign) and not ALWAYS.match(text):
            span = expression_span(text)
            if span:
                faults = []
                for name, operator in OPERATORS:
                    new = operator(text, *span)
                    if new is not None and new != text:
                        faults.append((name, new))
                if faults:
                    target = text
                    parts = split_assignment(re.sub(r"^assign\s+", "", text))
                    if parts:
                        target = parts[0]
                    control = bool(CONTROL_NAME.search(target)) and parts is not None
                    found.append({"file": path, "line": number, "old": text, "faults": faults,
                                  "control": control})
        if in_always:
            closed = always_open and depth <= always_depth
            single = not always_open and text.endswith(";") and not ALWAYS.match(text)
            if closed or single:
                always_depth = None
    return found


def shuffled(items, seed):
    keys = "\n".join(f"{item['file']}:{item['line']}" for item in items) + "\n"
    result = subprocess.run(["bash", "-c", 'shuf --random-source=<(yes "$1")', "shuf", seed],
                            input=keys, capture_output=True, text=True, check=True)
    order = result.stdout.split()
    by_key = {f"{item['file']}:{item['line']}": item for item in items}
    return [by_key[key] for key in order]


def read_shares(path):
    shares = {}
    for raw in Path(path).read_text().splitlines():
        line = raw.split("#", 1)[0].split()
        if line:
            unit, test, count, *patterns = line
            shares[unit] = {"test": test, "count": int(count), "patterns": patterns}
    return shares


def read_table(path):
    rows = []
    if Path(path).is_file():
        lines = Path(path).read_text().splitlines()
        for line in lines[1:]:
            if line.strip():
                values = line.split("\t")
                rows.append(dict(zip(COLUMNS, values + [""] * (len(COLUMNS) - len(values)))))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Draw the mutants of one unit.")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--shares", default="dv/mutants/shares.txt")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--test", help="test that should catch the mutants, if shares.txt has none")
    parser.add_argument("--seed", help="random source text, the unit name by default")
    parser.add_argument("--list-only", action="store_true", help="print the candidates and stop")
    parser.add_argument("--count", type=int,
                        help="rows to add for a unit that already has rows, such as a replacement "
                             "for a row whose line is gone")
    args = parser.parse_args()

    shares = read_shares(args.shares)
    if args.unit not in shares:
        sys.exit(f"draw: unit {args.unit} is not in {args.shares}")
    share = shares[args.unit]
    test = args.test or (share["test"] if share["test"] != "-" else None)
    files = sorted({path for pattern in share["patterns"] for path in glob.glob(pattern)})
    if not files:
        sys.exit(f"draw: no RTL files of {args.unit} found")

    found = [item for path in files for item in candidates(path)]
    if args.list_only:
        for item in found:
            kind = "control" if item["control"] else "data"
            print(f"{item['file']}:{item['line']}\t{kind}\t{item['old']}")
        return 0
    if not test:
        sys.exit(f"draw: give --test, as {args.shares} names no test for {args.unit}")

    rows = read_table(args.table)
    drawn_before = any(row["unit"] == args.unit for row in rows)
    if drawn_before and args.count is None:
        sys.exit(f"draw: {args.unit} already has rows in {args.table}; rows are never redrawn, "
                 "give --count to add rows")
    if args.count is not None and args.count < 1:
        sys.exit("draw: --count must be at least 1")
    count = args.count if args.count is not None else share["count"]

    # DRAW
    # Half of the draw comes from control lines, the rest from the others, and either class
    # makes up for a shortfall of the other. The order is that of a first draw, so lines already
    # in the table are skipped rather than shuffled away.
    seed = args.seed or args.unit
    taken = {(row["file"], row["old"]) for row in rows}
    control = [item for item in shuffled([item for item in found if item["control"]], seed)
               if (item["file"], item["old"]) not in taken]
    data = [item for item in shuffled([item for item in found if not item["control"]], seed)
            if (item["file"], item["old"]) not in taken]
    control_count = min(len(control), count // 2 + count % 2)
    data_count = min(len(data), count - control_count)
    control_count = min(len(control), count - data_count)
    drawn = control[:control_count] + data[:data_count]
    if len(drawn) < count:
        print(f"draw: only {len(drawn)} candidate lines for {count} mutants", file=sys.stderr)

    # TABLE
    next_number = 1 + max((int(row["id"].lstrip("M")) for row in rows), default=0)
    new_file = not Path(args.table).is_file()
    with open(args.table, "a") as table:
        if new_file:
            table.write("\t".join(COLUMNS) + "\n")
        for index, item in enumerate(drawn):
            name, new = item["faults"][(next_number + index) % len(item["faults"])]
            row = [f"M{next_number + index:03d}", args.unit, item["file"], str(item["line"]),
                   item["old"], new, test, ""]
            table.write("\t".join(value.replace("\t", " ") for value in row) + "\n")
            print("\t".join(row[:6]) + f"\t({name})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
