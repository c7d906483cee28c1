#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

# Header macros that are helpers or constants of no register field, so they are not compared.
NOT_COMPARED = {
    "BS_LDPC_REGS_H", "BS_JOB_QUEUE_DEPTH", "BS_CPL_QUEUE_DEPTH", "BS_NUM_LAYERS",
    "BS_NUM_COLUMNS", "BS_ITER_LIMITS_SHIFT", "BS_LLR_ENTRY_SHIFT", "BS_LLR_ENTRY_MASK",
    "BS_JOB_KEY", "BS_JOB_SUBMIT", "BS_MATRIX_ENTRY",
    "BS_PAGE_LOWER", "BS_PAGE_MIDDLE", "BS_PAGE_UPPER", "BS_PAGE_TOP",
    "BS_STEP_HARD", "BS_STEP_SOFT2", "BS_STEP_SOFT3", "BS_STEP_MASK",
    "BS_MODE_HARD", "BS_MODE_SOFT2", "BS_MODE_SOFT3",
}

# Header prefixes that name a register other than by its own name.
PREFIX_ALIASES = {"IRQ": "IRQ_STATUS", "CPL": "CPL_ENTRY", "LLR": "LLR_TABLE"}

# Field names of the interface note's prose tables that the header spells shorter.
FIELD_ALIASES = {"LEARN_ENABLE": "LEARN"}

# Header counts that follow from a range of the register map, as (macro, added to the top).
LIMITS = {"DEFECT_SIZE": ("BS_DEFECT_SIZE_MAX", 0), "STAT": ("BS_NUM_STATS", 1),
          "MATRIX": ("BS_MATRIX_ENTRIES", 1)}

# Access of the register model's kinds, in the interface note's words.
MODEL_ACCESS = {"KIND_RO": "RO", "KIND_RW": "RW", "KIND_MATRIX": "RW", "KIND_W1C": "RO/W1C",
                "KIND_COMMAND": "WO"}


class Problems(list):
    def add(self, text):
        self.append(text)


def number(text):
    text = text.strip().rstrip("uU")
    return int(text, 16) if text.lower().startswith("0x") else int(text)


def field_of_mask(mask):
    """Low bit and width of a contiguous mask, or None."""
    if mask <= 0:
        return None
    low = (mask & -mask).bit_length() - 1
    width = (mask >> low).bit_length()
    return (low, width) if (mask >> low) == (1 << width) - 1 else None


# INTERFACE NOTE
def sections(text):
    """Text of every section by its heading."""
    lines = text.splitlines()
    starts = [i for i in range(len(lines) - 1)
              if lines[i].strip() and re.fullmatch(r"[-=~^]{3,}", lines[i + 1])
              and len(lines[i + 1]) >= len(lines[i].rstrip())]
    found = {}
    for n, start in enumerate(starts):
        end = starts[n + 1] if n + 1 < len(starts) else len(lines)
        found[lines[start].strip()] = "\n".join(lines[start + 2:end])
    return found


def list_tables(text):
    """Rows of every list-table in a section, header rows included, cells as stripped text."""
    tables = []
    rows = None
    for line in text.splitlines():
        if line.startswith(".. list-table::"):
            rows = []
            tables.append(rows)
        elif rows is not None and re.match(r"^   \* -( |$)", line):
            rows.append([line[6:].strip()])
        elif rows is not None and rows and re.match(r"^     -( |$)", line):
            rows[-1].append(line[6:].strip())
    return tables


def table_with_header(text, first_cell, where, problems):
    for rows in list_tables(text):
        if rows and rows[0][0] == first_cell:
            return rows[1:]
    problems.add(f"interface note: no table headed '{first_cell}' in section {where}")
    return []


def plain_name(text):
    text = re.split(r"[:,(]| of | for ", text, maxsplit=1)[0].strip()
    name = re.sub(r"[^A-Za-z0-9]+", "_", text).strip("_").upper()
    return FIELD_ALIASES.get(name, name)


def note_fields(register, text, fields, resets):
    """Fields of a register map cell: [hi:lo] ``NAME`` or an unnamed range, with their resets."""
    matches = list(re.finditer(r"\[(\d+)(?::(\d+))?\]\s*(?:``(\w+)``)?", text))
    unnamed = [m for m in matches if not m.group(3)
               and not text[m.end():].lstrip().startswith("read as zero")]
    value = 0
    have_reset = False
    for n, match in enumerate(matches):
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        after = text[match.end():matches[n + 1].start() if n + 1 < len(matches) else len(text)]
        if after.lstrip().startswith("read as zero"):
            continue
        name = match.group(3)
        if not name:
            name = plain_name(after) if len(unnamed) > 1 else "VALUE"
        fields[(register, name)] = (low, high - low + 1)
        reset = re.search(r"\(reset (\w+)\)", after)
        if reset:
            value |= number(reset.group(1)) << low
            have_reset = True
    whole = re.search(r"(?<!\()reset (\w+)( each)?\s*$", text)
    if whole:
        each = number(whole.group(1))
        if whole.group(2):
            for match in matches:
                value |= each << int(match.group(2) or match.group(1))
        else:
            value = each
        have_reset = True
    if have_reset:
        resets[register] = value


def parse_note(path, problems):
    text = Path(path).read_text()
    parts = sections(text)
    note = {"offsets": {}, "access": {}, "locked": {}, "fields": {}, "resets": {}, "codes": {},
            "limits": {}}
    apb = parts.get("APB registers")
    if apb is None:
        problems.add("interface note: no section APB registers")
        return note
    for row in table_with_header(apb, "Offset", "APB registers", problems):
        if len(row) != 5:
            problems.add(f"interface note: register row {row} has {len(row)} cells, not 5")
            continue
        offset, name, access, locked, text = row
        name = name.strip("`")
        base = re.match(r"0x([0-9A-Fa-f]+)", offset)
        if not base:
            problems.add(f"interface note: offset '{offset}' of {name} is not hexadecimal")
            continue
        strides = sorted(int(s) for s in re.findall(r"\+ (\d+) [a-z]", offset))
        note["offsets"][name] = (int(base.group(1), 16), strides)
        note["access"][name] = access
        note["locked"][name] = locked == "yes"
        if name in LIMITS:
            top = re.search(r"0 to (\d+)", text)
            if top:
                note["limits"][LIMITS[name][0]] = int(top.group(1)) + LIMITS[name][1]
            else:
                problems.add(f"interface note: no range in the row of {name}")
        constant = re.fullmatch(r"0x([0-9A-Fa-f]{8})", text)
        if constant:
            note["resets"][name] = int(constant.group(1), 16)
        else:
            note_fields(name, text, note["fields"], note["resets"])
    tables = re.search(r"(0x[0-9A-F]{8}) for hard tables, (0x[0-9A-F]{8}) for 2-bit tables and "
                       r"(0x[0-9A-F]{8}) for 3-bit tables", apb)
    if tables:
        for mode, value in enumerate(tables.groups()):
            note["resets"][f"LLR_TABLE_{mode}"] = int(value, 16)
    else:
        problems.add("interface note: no reset values of the LLR tables")

    for row in table_with_header(parts.get("Statistics", ""), "n", "Statistics", problems):
        note["codes"][("STAT", row[1].strip("`"))] = int(row[0])

    jobs = parts.get("Jobs", "")
    register = None
    for row in table_with_header(jobs, "Register", "Jobs", problems):
        register = row[0].strip("`") or register
        bits = re.fullmatch(r"\[(\d+)(?::(\d+))?\]", row[1])
        if not bits:
            problems.add(f"interface note: bits '{row[1]}' of {register} not understood")
            continue
        high, low = int(bits.group(1)), int(bits.group(2) or bits.group(1))
        note["fields"][(register, plain_name(row[2]))] = (low, high - low + 1)

    completion = parts.get("Completion entries", "")
    for row in table_with_header(completion, "Bits", "Completion entries", problems):
        bits = re.fullmatch(r"\[(\d+)(?::(\d+))?\]", row[0])
        if bits and row[1] != "reserved":
            high, low = int(bits.group(1)), int(bits.group(2) or bits.group(1))
            note["fields"][("CPL_ENTRY", plain_name(row[1]))] = (low, high - low + 1)
    for row in table_with_header(completion, "Code", "Completion entries", problems):
        note["codes"][("CPL_STATUS", row[1])] = int(row[0])

    matrix = parts.get("Matrix load and commit", "")
    for row in table_with_header(matrix, "ERROR", "Matrix load and commit", problems):
        note["codes"][("MATRIX_ERROR", int(row[0]))] = int(row[0])
    return note


# HEADER
def parse_header(path, problems):
    text = re.sub(r"\\\n", " ", Path(path).read_text())
    macros = {}
    header = {"offsets": {}, "access": {}, "locked": {}, "fields": {}, "resets": {}, "codes": {},
              "masks": {}, "names": set()}
    for line in text.splitlines():
        match = re.match(r"#define\s+(\w+)(\([^)]*\))?\s*(.*)$", line)
        if not match:
            if line.startswith("#define"):
                problems.add(f"header: line '{line}' not understood")
            continue
        name, arguments, body = match.groups()
        comment = re.search(r"/\*\s*(.*?)\s*\*/", body)
        body = re.sub(r"/\*.*?\*/", "", body).strip()
        header["names"].add(name)
        if name.startswith("BS_REG_"):
            register = name[len("BS_REG_"):]
            base = re.search(r"0x([0-9A-Fa-f]+)u", body)
            strides = sorted(int(s) for s in re.findall(r"(\d+)u \* \(\w+\)", body))
            header["offsets"][register] = (int(base.group(1), 16) if base else -1, strides)
            words = comment.group(1).split(", ") if comment else []
            header["access"][register] = words[0] if words else ""
            header["locked"][register] = "locked" in words[1:]
            continue
        if arguments:
            continue
        expression = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b", r"\1", body)
        expression = re.sub(r"\bBS_\w+\b", lambda m: str(macros.get(m.group(0), "None")),
                            expression)
        if re.fullmatch(r"[0-9A-Fa-fx()<>| ]*", expression) and expression.strip():
            macros[name] = eval(expression, {"__builtins__": {}})  # digits and shifts only
    header["macros"] = macros
    return header


def header_fields(header, registers, problems):
    """Fields, resets and codes named by the header's macros."""
    macros = header["macros"]
    prefixes = sorted(set(registers) | set(PREFIX_ALIASES), key=len, reverse=True)
    fields = header["fields"]
    shifts = {}
    masks = {}
    used = set(NOT_COMPARED) | {limit for limit, _ in LIMITS.values()}
    for name, value in macros.items():
        if name in used:
            continue
        code = re.fullmatch(r"BS_(STAT|CPL_STATUS|MATRIX_ERROR)_(\w+)", name)
        if code and not re.search(r"_(SHIFT|MASK)$", name):
            key = code.group(2)
            if code.group(1) == "MATRIX_ERROR":
                key = value
            header["codes"][(code.group(1), key)] = value
            used.add(name)
            continue
        rest = name[3:]
        prefix = next((p for p in prefixes if rest == p or rest.startswith(p + "_")), None)
        if prefix is None:
            continue
        register = PREFIX_ALIASES.get(prefix, prefix) if prefix not in registers else prefix
        part = rest[len(prefix) + 1:]
        used.add(name)
        if part == "RESET":
            header["resets"][register] = value
        elif part in ("HARD_RESET", "SOFT2_RESET", "SOFT3_RESET") and register == "LLR_TABLE":
            mode = ["HARD_RESET", "SOFT2_RESET", "SOFT3_RESET"].index(part)
            header["resets"][f"LLR_TABLE_{mode}"] = value
        elif part == "VALUE":
            header["resets"][register] = value
        elif part == "MASK":
            masks[(register, "VALUE")] = value
        elif part == "FIELD_MASK":
            header["masks"][register] = value
        elif part.endswith("_SHIFT"):
            shifts[(register, part[:-6])] = value
        elif part.endswith("_MASK"):
            masks[(register, part[:-5])] = value
        elif part == "ALL":
            header["masks"][register] = value
        elif field_of_mask(value) and field_of_mask(value)[1] == 1:
            fields[(register, part)] = field_of_mask(value)
        else:
            used.discard(name)
    for key, mask in masks.items():
        field = field_of_mask(mask)
        if field is None:
            problems.add(f"header: mask of {key[0]}.{key[1]} is not one run of bits")
            continue
        if key in shifts and shifts[key] != field[0]:
            problems.add(f"header: {key[0]}.{key[1]} shifts by {shifts[key]}, its mask starts at "
                         f"bit {field[0]}")
        fields[key] = field
    for key, shift in shifts.items():
        if key not in masks:
            common = header["masks"].get(key[0])
            if common is None:
                problems.add(f"header: {key[0]}.{key[1]} has a shift and no mask")
                continue
            fields[key] = (shift, field_of_mask(common)[1])
    for name in sorted(header["names"] - used):
        if not name.startswith("BS_REG_"):
            problems.add(f"header: macro {name} is neither compared nor listed as not compared")


# REGISTER MODEL
def parse_model(path, package, problems):
    text = Path(path).read_text()
    model = {"offsets": {}, "access": {}, "locked": {}, "masks": {}, "resets": {}, "bits": {},
             "codes": {}}
    for name, value in re.findall(r"localparam logic \[15:0\] REG_(\w+) = 16'h([0-9A-Fa-f]+);",
                                  text):
        model["offsets"][name] = int(value, 16)
    constants = {name: int(value.replace("_", ""), 16) for name, value in re.findall(
        r"localparam logic \[31:0\] (\w+) = 32'h([0-9A-Fa-f_]+);", text)}
    model["resets"]["ID"] = constants.get("ID_VALUE")
    model["resets"]["VERSION"] = constants.get("VERSION_VALUE")
    for group in ("STATUS", "IRQ"):
        for name, value in re.findall(rf"localparam int unsigned {group}_(\w+) = (\d+);", text):
            model["bits"][("IRQ_STATUS" if group == "IRQ" else group, name)] = int(value)
    for name, value in re.findall(r"localparam int unsigned CHECK_(\w+) = (\d+);", text):
        if name not in ("CYCLES_MAX", "CYCLES_SLACK"):
            model["codes"][("MATRIX_ERROR", int(value))] = int(value)

    def word(token):
        token = token.replace("_", "") if "'" in token else token
        if token in constants:
            return constants[token]
        size = re.fullmatch(r"32'([hd])([0-9A-Fa-f]+)", token)
        if not size:
            problems.add(f"register model: value '{token}' not understood")
            return -1
        return int(size.group(2), 16 if size.group(1) == "h" else 10)

    for name, mask, reset, locked in re.findall(
            r"add\(REG_(\w+), ([^,]+), ([^,]+), 1'b([01])\);", text):
        model["masks"][name] = word(mask.strip())
        model["resets"][name] = word(reset.strip())
        model["locked"][name] = locked == "1"
        model["access"][name] = "RW"
    for mode, mask, reset in re.findall(
            r"add\(16'\(llr_address\(page_type, (\d)\)\), ([^,]+), ([^,]+), 1'b1\);", text):
        model["masks"][f"LLR_TABLE_{mode}"] = word(mask.strip())
        model["resets"][f"LLR_TABLE_{mode}"] = word(reset.strip())
        model["locked"]["LLR_TABLE"] = True
        model["access"]["LLR_TABLE"] = "RW"
    kinds = re.search(r"function kind_e kind\(.*?endfunction", text, re.S)
    if not kinds:
        problems.add("register model: no kind() function")
    else:
        for names, kind in re.findall(r"^\s*((?:REG_\w+,?\s*)+): return (KIND_\w+);",
                                      kinds.group(0), re.M):
            for name in re.findall(r"REG_(\w+)", names):
                model["access"][name] = MODEL_ACCESS[kind]
        for name, kind in re.findall(r"addr >= REG_(\w+) && .*? return (KIND_\w+);",
                                     kinds.group(0)):
            model["access"][name] = MODEL_ACCESS[kind]
    for name, value in re.findall(r"STAT_(\w+)\s*=\s*\d+'d(\d+)", Path(package).read_text()):
        model["codes"][("STAT", name)] = int(value)
    return model


# COMPARISON
def compare(note, header, model, problems):
    registers = note["offsets"]
    count = {"registers": 0, "fields": 0, "resets": 0, "codes": 0}
    for name, (base, strides) in registers.items():
        count["registers"] += 1
        if header["offsets"].get(name) != (base, strides):
            problems.add(f"{name}: header offset {header['offsets'].get(name)}, interface note "
                         f"{(base, strides)}")
        if model["offsets"].get(name) != base:
            problems.add(f"{name}: register model offset {model['offsets'].get(name)}, interface "
                         f"note {base:#x}")
        if header["access"].get(name) != note["access"][name]:
            problems.add(f"{name}: header access '{header['access'].get(name)}', interface note "
                         f"'{note['access'][name]}'")
        if model["access"].get(name) != note["access"][name]:
            problems.add(f"{name}: register model access '{model['access'].get(name)}', interface "
                         f"note '{note['access'][name]}'")
        if header["locked"].get(name) != note["locked"][name]:
            problems.add(f"{name}: header {'' if header['locked'].get(name) else 'not '}locked, "
                         f"interface note {'' if note['locked'][name] else 'not '}locked")
        if note["access"][name] == "RW" and name != "MATRIX":
            if model["locked"].get(name) != note["locked"][name]:
                problems.add(f"{name}: register model locked {model['locked'].get(name)}, "
                             f"interface note {note['locked'][name]}")
    for name in sorted(set(header["offsets"]) - set(registers)):
        problems.add(f"{name}: in the header, not in the interface note's register map")
    matrix_end = registers.get("MATRIX", (0, [4]))[0] + 4 * header["macros"].get(
        "BS_MATRIX_ENTRIES", 0)
    if model["offsets"].get("MATRIX_END") != matrix_end:
        problems.add(f"MATRIX: register model window ends at {model['offsets'].get('MATRIX_END')}"
                     f", header entries end at {matrix_end:#x}")

    # fields
    for key, (low, width) in sorted(note["fields"].items()):
        count["fields"] += 1
        if header["fields"].get(key) != (low, width):
            problems.add(f"{key[0]}.{key[1]}: header (bit, width) {header['fields'].get(key)}, "
                         f"interface note {(low, width)}")
        if width == 1 and key in model["bits"] and model["bits"][key] != low:
            problems.add(f"{key[0]}.{key[1]}: register model bit {model['bits'][key]}, interface "
                         f"note {low}")
    for key in sorted(set(header["fields"]) - set(note["fields"])):
        problems.add(f"{key[0]}.{key[1]}: in the header, not in the interface note")
    for key in sorted(set(model["bits"]) - set(note["fields"])):
        problems.add(f"{key[0]}.{key[1]}: in the register model, not in the interface note")
    for name in sorted(set(model["masks"])):
        register = "LLR_TABLE" if name.startswith("LLR_TABLE") else name
        if register == "LLR_TABLE":
            continue
        union = 0
        for (owner, _), (low, width) in note["fields"].items():
            if owner == register:
                union |= ((1 << width) - 1) << low
        if union != model["masks"][name]:
            problems.add(f"{name}: register model fields {model['masks'][name]:#010x}, interface "
                         f"note {union:#010x}")
    irq = 0
    for (owner, _), (low, width) in note["fields"].items():
        if owner == "IRQ_STATUS":
            irq |= ((1 << width) - 1) << low
    if header["masks"].get("IRQ_STATUS") != irq:
        problems.add(f"IRQ_STATUS: header BS_IRQ_ALL {header['masks'].get('IRQ_STATUS')}, "
                     f"interface note fields {irq:#x}")

    # resets
    for name, value in sorted(note["resets"].items()):
        if note["access"].get(name) in ("RO", "RO/W1C") and name not in ("ID", "VERSION"):
            continue
        count["resets"] += 1
        if header["resets"].get(name) != value:
            problems.add(f"{name}: header reset {header['resets'].get(name)}, interface note "
                         f"{value:#010x}")
        if model["resets"].get(name) != value:
            problems.add(f"{name}: register model reset {model['resets'].get(name)}, interface "
                         f"note {value:#010x}")
    for name, access in note["access"].items():
        if access == "RW" and name not in ("LLR_TABLE", "MATRIX") and name not in note["resets"]:
            problems.add(f"{name}: the interface note gives no reset value")
    for limit, value in sorted(note["limits"].items()):
        if header["macros"].get(limit) != value:
            problems.add(f"header: {limit} is {header['macros'].get(limit)}, the interface note's "
                         f"range gives {value}")

    # codes
    for key, value in sorted(note["codes"].items(), key=str):
        count["codes"] += 1
        header_key = (key[0], key[1]) if key[0] != "MATRIX_ERROR" else key
        if header["codes"].get(header_key) != value:
            problems.add(f"{key[0]} {key[1]}: header {header['codes'].get(header_key)}, interface "
                         f"note {value}")
        if key[0] in ("STAT", "MATRIX_ERROR") and model["codes"].get(key) != value:
            problems.add(f"{key[0]} {key[1]}: register model {model['codes'].get(key)}, interface "
                         f"note {value}")
    for key in sorted(set(header["codes"]) - set(note["codes"]), key=str):
        problems.add(f"{key[0]} {key[1]}: in the header, not in the interface note")
    return count


def main():
    parser = argparse.ArgumentParser(
        description="Compare the register header with the interface note and the register model.")
    parser.add_argument("--header", required=True)
    parser.add_argument("--note", required=True)
    parser.add_argument("--model", required=True)
    parser.add_argument("--package", required=True, help="package with the statistics' numbers")
    args = parser.parse_args()

    problems = Problems()
    note = parse_note(args.note, problems)
    header = parse_header(args.header, problems)
    header_fields(header, note["offsets"], problems)
    model = parse_model(args.model, args.package, problems)
    if not note["offsets"] or not note["fields"] or not header["offsets"] or not model["offsets"]:
        problems.add("a source gave no registers or no fields")
    count = compare(note, header, model, problems)
    for problem in problems:
        print(f"regs: {problem}", file=sys.stderr)
    print(f"regs: {count['registers']} registers, {count['fields']} fields, {count['resets']} "
          f"reset values and {count['codes']} codes of the interface note compared, "
          f"{len(problems)} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
