#!/usr/bin/env python3
"""Compare the register header with the register tables of the specification."""

import argparse
import re
import sys

ACCESS_TYPES = ("RO", "RW", "W1C")


class Unparsed(Exception):
    pass


# Specification

def simple_tables(path):
    """Every reStructuredText simple table of a file, as (line, header, rows) with cells by column."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    border = re.compile(r"^=+( +=+)+$")
    tables = []
    number = 0
    while number < len(lines):
        if not border.match(lines[number]):
            number += 1
            continue
        spans = [match.span() for match in re.finditer(r"=+", lines[number])]
        if number + 2 >= len(lines) or lines[number + 2] != lines[number]:
            raise Unparsed(f"{path}:{number + 1}: a table border without a header row below it")
        header = cells(lines[number + 1], spans)
        rows = []
        end = number + 3
        while end < len(lines) and lines[end] != lines[number]:
            text = lines[end]
            if not text.strip():
                raise Unparsed(f"{path}:{end + 1}: a blank line inside a table")
            row = cells(text, spans)
            if row[0]:
                rows.append((end + 1, row))
            elif rows:
                # A continuation line adds to the cells of the row above
                above = rows[-1][1]
                rows[-1] = (rows[-1][0], [f"{a} {b}".strip() for a, b in zip(above, row)])
            else:
                raise Unparsed(f"{path}:{end + 1}: a table starts with a continuation line")
            end += 1
        if end == len(lines):
            raise Unparsed(f"{path}:{number + 1}: a table without its closing border")
        tables.append((number + 1, header, rows))
        number = end + 1
    return tables


def cells(text, spans):
    """Cells of one table line; the last column runs to the end of the line."""
    result = []
    for index, (start, stop) in enumerate(spans):
        last = index == len(spans) - 1
        result.append(text[start:].strip() if last else text[start:stop].strip())
        if not last and len(text) > stop and text[stop:spans[index + 1][0]].strip():
            raise Unparsed(f"text between columns: {text!r}")
    return result


def parse_bits(text, where):
    match = re.fullmatch(r"(\d+)(?::(\d+))?", text)
    if not match:
        raise Unparsed(f"{where}: bits {text!r} are not N or H:L")
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) is not None else high
    if high < low or high > 31:
        raise Unparsed(f"{where}: bits {text!r} are not within 31:0")
    return low, high - low + 1


def parse_int(text, where):
    try:
        return int(text, 0)
    except ValueError:
        raise Unparsed(f"{where}: {text!r} is not a number") from None


def specification(path):
    """Registers as {name: {offset, access, reset, fields, count, stride}} and the enumerations."""
    registers = {}
    fields = {}
    causes = {}
    counters = {}
    share_total = None
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    for line, header, rows in simple_tables(path):
        where = f"{path}:{line}"
        if header == ["Register", "Offset", "Access", "Reset", "Contents"]:
            for number, row in rows:
                registers.update(map_row(row, f"{path}:{number}"))
        elif header[:3] == ["Register", "Bits", "Field"]:
            for number, row in rows:
                place = f"{path}:{number}"
                fields.setdefault(row[0], {})[row[2]] = parse_bits(row[1], place)
        elif len(header) == 3 and header[0] in ("Bit", "Bits") and header[1].endswith(" field"):
            owner = header[1][: -len(" field")]
            for number, row in rows:
                fields.setdefault(owner, {})[row[1]] = parse_bits(row[0], f"{path}:{number}")
        elif header[:2] == ["Bit", "Cause"]:
            for number, row in rows:
                causes[row[1]] = parse_bits(row[0], f"{path}:{number}")
        elif header[:2] == ["n", "Counter"]:
            for number, row in rows:
                counters[row[1]] = parse_int(row[0], f"{path}:{number}")
        else:
            raise Unparsed(f"{where}: a table with the unknown header {header}")

    # Array rows are named SHAREn and COUNTERn in the field table
    for name, entry in registers.items():
        if entry["count"] > 1 and name + "n" in fields:
            fields[name] = fields.pop(name + "n")
    for name in sorted(set(fields) - set(registers)):
        raise Unparsed(f"{path}: fields are given for {name}, which is not in the register map")
    for name, entry in registers.items():
        entry["fields"] = fields.get(name, {})
    for name in ("IRQ_STATUS", "IRQ_ENABLE"):
        if name in registers:
            registers[name]["fields"] = dict(causes)

    match = re.search(r"add up to at most (\d+)", text)
    if match:
        share_total = int(match.group(1))
    return registers, counters, share_total


def map_row(row, where):
    name, offset, access, reset, contents = row
    if access not in ACCESS_TYPES:
        raise Unparsed(f"{where}: access {access!r} is none of {', '.join(ACCESS_TYPES)}")
    base = parse_int(offset, where)
    if reset == "see below":
        resets = None
    else:
        resets = [parse_int(value, where) for value in reset.split(",")]
    ranged = re.fullmatch(r"([A-Z_]+)0 \.\. \1(\d+)", name)
    indexed = re.fullmatch(r"([A-Z_]+)n", name)
    if ranged:
        name, count = ranged.group(1), int(ranged.group(2)) + 1
    elif indexed:
        name = indexed.group(1)
        match = re.search(r"n = 0\.\.(\d+)", contents)
        if not match:
            raise Unparsed(f"{where}: {name}n does not say its range as n = 0..N")
        count = int(match.group(1)) + 1
    elif re.fullmatch(r"[A-Z][A-Z0-9_]*", name):
        count = 1
    else:
        raise Unparsed(f"{where}: register name {name!r}")
    stride = 4
    if count > 1:
        match = re.search(r"at (0x[0-9A-Fa-f]+) \+ (\d+)n", contents)
        if not match or parse_int(match.group(1), where) != base:
            raise Unparsed(f"{where}: {name} does not give its offsets as BASE + Sn")
        stride = int(match.group(2))
    if resets is not None and len(resets) == 1:
        resets = resets * count
    if resets is not None and len(resets) != count:
        raise Unparsed(f"{where}: {len(resets)} reset values for {count} registers")
    return {name: {"offset": base, "access": access, "reset": resets, "count": count,
                   "stride": stride}}


def code_names(path):
    """Names of the command and configuration error codes in the command processor section."""
    names = set()
    for _, header, rows in simple_tables(path):
        if len(header) > 1 and header[1] == "Code":
            for _, row in rows:
                match = re.fullmatch(r"``((?:CMD|CFG)_ERR_[A-Z_]+)``", row[1])
                if match:
                    names.add(match.group(1))
    return names


# Header

def header_defines(path):
    """{macro: (value text, line)} of every #define; any other line must be a comment or a guard."""
    defines = {}
    guard = None
    in_comment = False
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    for number, line in enumerate(lines, start=1):
        text = line.strip()
        if in_comment:
            in_comment = "*/" not in text
            continue
        if not text:
            continue
        if text.startswith("/*"):
            in_comment = "*/" not in text
            continue
        match = re.fullmatch(r"#define\s+(\w+(?:\(n\))?)(?:\s+(.*?))?\s*(/\*.*\*/)?", text)
        if match:
            name, value = match.group(1), match.group(2)
            if value is None:
                if name != guard:
                    raise Unparsed(f"{path}:{number}: {name} is defined without a value")
                continue
            if name in defines:
                raise Unparsed(f"{path}:{number}: {name} is defined twice")
            defines[name] = (value, number)
            continue
        match = re.fullmatch(r"#ifndef\s+(\w+)", text)
        if match and guard is None:
            guard = match.group(1)
            continue
        if re.fullmatch(r"#endif(\s*/\*.*\*/)?", text):
            continue
        raise Unparsed(f"{path}:{number}: cannot read {text!r}")
    return defines


def header_value(text, defines, where):
    """Value of a macro body: a number, a single bit, an access type or an indexed offset."""
    match = re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)u", text)
    if match:
        return ("number", int(match.group(1), 0))
    match = re.fullmatch(r"\(1u << (\d+)\)", text)
    if match:
        return ("bit", int(match.group(1)))
    match = re.fullmatch(r"DM_TBR_ACCESS_(\w+)", text)
    if match and match.group(1) in ACCESS_TYPES and text in defines:
        return ("access", match.group(1))
    match = re.fullmatch(r"\((0x[0-9A-Fa-f]+)u \+ (\d+)u \* \(unsigned\)\(n\)\)", text)
    if match:
        return ("indexed", int(match.group(1), 16), int(match.group(2)))
    raise Unparsed(f"{where}: cannot read the value {text!r}")


def compare(header_path, spec_path, commands_path):
    registers, counters, share_total = specification(spec_path)
    known_codes = code_names(commands_path)
    defines = header_defines(header_path)
    differences = []
    seen = {}   # (register, item) -> value from the header

    def differ(message):
        differences.append(message)

    # Access type encodings first, as the register macros name them
    access_codes = {}
    for kind in ACCESS_TYPES:
        name = f"DM_TBR_ACCESS_{kind}"
        if name not in defines:
            differ(f"{header_path}: {name} is missing")
            continue
        value = header_value(defines[name][0], {}, f"{header_path}:{defines[name][1]}")
        if value[0] != "number":
            raise Unparsed(f"{header_path}:{defines[name][1]}: {name} is not a number")
        access_codes[kind] = value[1]
    if len(set(access_codes.values())) != len(access_codes):
        differ(f"{header_path}: two access types share one value")

    names_by_length = sorted(registers, key=len, reverse=True)
    for macro, (text, line) in defines.items():
        where = f"{header_path}:{line}"
        if macro.startswith("DM_TBR_ACCESS_"):
            continue
        if not macro.startswith("DM_TBR_"):
            differ(f"{where}: {macro} lacks the DM_TBR_ prefix")
            continue
        value = header_value(text, defines, where)
        rest = macro[len("DM_TBR_"):]

        # Enumerations and array sizes
        match = re.fullmatch(r"CNT_(\w+)", rest)
        if match:
            seen[("counter", rest)] = value
            continue
        match = re.fullmatch(r"(CMD|CFG)_ERR_(\w+)", rest)
        if match:
            seen[("code", rest)] = value
            continue
        if rest in ("NUM_SHARES", "NUM_COUNTERS", "SHARE_TOTAL_MAX"):
            seen[("size", rest)] = value
            continue
        match = re.fullmatch(r"IRQ_(\w+)", rest)
        if match and rest in registers.get("IRQ_STATUS", {}).get("fields", {}):
            seen[("IRQ", rest)] = value
            continue

        # Register items: the longest register name that leaves a known item wins
        readings = []
        for register in names_by_length:
            entry = registers[register]
            if entry["count"] > 1:
                match = re.fullmatch(re.escape(register) + r"(\d+)_RESET", rest)
                if match:
                    readings.append((register, ("RESET", int(match.group(1)))))
                    continue
            if not rest.startswith(register + "_") and rest != register + "_OFFSET(n)":
                continue
            item = rest[len(register) + 1:]
            kinds = {"OFFSET": "number", "RESET": "number", "ACCESS": "access", "OFFSET(n)": "indexed"}
            if kinds.get(item) == value[0]:
                readings.append((register, (item,)))
            for field in entry["fields"]:
                if (item == field and value[0] == "bit") or (
                        item in (field + "_SHIFT", field + "_MASK") and value[0] == "number"):
                    readings.append((register, ("FIELD", field, item[len(field):] or "BIT")))
        if len(readings) != 1:
            differ(f"{where}: {macro} names " +
                   ("no register item of the specification" if not readings else "more than one register item"))
            continue
        register, item = readings[0]
        seen[(register,) + item] = value

    # Every register of the specification, against what the header gave
    for register, entry in registers.items():
        count = entry["count"]
        if count > 1:
            got = seen.get((register, "OFFSET(n)"))
            if got != ("indexed", entry["offset"], entry["stride"]):
                differ(f"{register}n offset: specification 0x{entry['offset']:03X} + {entry['stride']}n, "
                       f"header {describe(got)}")
        else:
            got = seen.get((register, "OFFSET"))
            if got != ("number", entry["offset"]):
                differ(f"{register} offset: specification 0x{entry['offset']:03X}, header {describe(got)}")
        got = seen.get((register, "ACCESS"))
        if got != ("access", entry["access"]):
            differ(f"{register} access: specification {entry['access']}, header {describe(got)}")

        resets = entry["reset"]
        if resets is None:
            if (register, "RESET") in seen:
                differ(f"{register} reset: the specification gives none, the header does")
        elif count > 1 and len(set(resets)) > 1:
            for index, reset in enumerate(resets):
                got = seen.get((register, "RESET", index))
                if got != ("number", reset):
                    differ(f"{register}{index} reset: specification 0x{reset:08X}, header {describe(got)}")
        else:
            got = seen.get((register, "RESET"))
            if got != ("number", resets[0]):
                differ(f"{register} reset: specification 0x{resets[0]:08X}, header {describe(got)}")
        for key in seen:
            if key[0] == register and key[1:2] == ("RESET",) and len(key) == 3 and not (
                    count > 1 and resets is not None and len(set(resets)) > 1 and key[2] < count):
                differ(f"{register}{key[2]} reset: the header gives one the specification does not")

        # The interrupt registers share the cause bits, checked below
        if register not in ("IRQ_STATUS", "IRQ_ENABLE"):
            for field, (low, width) in entry["fields"].items():
                check_field(register, field, low, width, seen, differ)
        covered = 0
        for low, width in entry["fields"].values():
            covered |= ((1 << width) - 1) << low
        for reset in resets or []:
            if reset & ~covered:
                differ(f"{register} reset 0x{reset:08X} sets bits outside its fields")

    # Interrupt causes, counters, codes and sizes
    for cause, (low, width) in registers.get("IRQ_STATUS", {}).get("fields", {}).items():
        got = seen.get(("IRQ", cause))
        if width != 1 or got != ("bit", low):
            differ(f"{cause}: specification bit {low}, header {describe(got)}")
    for name, index in counters.items():
        got = seen.get(("counter", name))
        if got != ("number", index):
            differ(f"{name}: specification counter {index}, header {describe(got)}")
    for key in seen:
        if key[0] == "counter" and key[1] not in counters:
            differ(f"DM_TBR_{key[1]} is not a counter of the specification")
    for prefix in ("CMD", "CFG"):
        field = registers.get(f"{prefix}_ERROR", {}).get("fields", {}).get("CODE")
        values = {}
        for key, value in seen.items():
            if key[0] != "code" or not key[1].startswith(prefix):
                continue
            if value[0] != "number":
                differ(f"DM_TBR_{key[1]} is not a number")
                continue
            if key[1].endswith("_NONE"):
                if value[1] != 0:
                    differ(f"DM_TBR_{key[1]} is {value[1]}, but no error reads as 0")
                continue
            if key[1] not in known_codes:
                differ(f"DM_TBR_{key[1]} is not a code of the command processor section")
            if field is None or value[1] == 0 or value[1] >= (1 << field[1]):
                differ(f"DM_TBR_{key[1]} = {value[1]} does not fit {prefix}_ERROR.CODE")
            values.setdefault(value[1], []).append(key[1])
        for value, names in values.items():
            if len(names) > 1:
                differ(f"{' and '.join(names)} share the code {value}")
        for name in sorted(known_codes):
            if name.startswith(prefix) and ("code", name) not in seen:
                differ(f"{name} of the specification is missing from the header")
    sizes = {
        "NUM_SHARES": registers.get("SHARE", {}).get("count"),
        "NUM_COUNTERS": registers.get("COUNTER", {}).get("count"),
        "SHARE_TOTAL_MAX": share_total,
    }
    for name, expected in sizes.items():
        got = seen.get(("size", name))
        if expected is None or got != ("number", expected):
            differ(f"DM_TBR_{name}: specification {expected}, header {describe(got)}")
    return differences, len(registers)


def check_field(register, field, low, width, seen, differ):
    bit = seen.get((register, "FIELD", field, "BIT"))
    shift = seen.get((register, "FIELD", field, "_SHIFT"))
    mask = seen.get((register, "FIELD", field, "_MASK"))
    expected_mask = ((1 << width) - 1) << low
    if width == 1 and bit is not None and shift is None and mask is None:
        if bit != ("bit", low):
            differ(f"{register}.{field}: specification bit {low}, header {describe(bit)}")
        return
    if bit is not None:
        differ(f"{register}.{field}: the header gives it as one bit and as a shift and mask")
    if shift != ("number", low):
        differ(f"{register}.{field} shift: specification {low}, header {describe(shift)}")
    if mask != ("number", expected_mask):
        differ(f"{register}.{field} mask: specification 0x{expected_mask:08X}, header {describe(mask)}")


def describe(value):
    if value is None:
        return "none"
    if value[0] == "number":
        return f"0x{value[1]:X}"
    if value[0] == "bit":
        return f"bit {value[1]}"
    if value[0] == "access":
        return value[1]
    return f"0x{value[1]:03X} + {value[2]}n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--header", default="sw/include/dm_tbr_regs.h")
    parser.add_argument("--spec", default="doc/spec/registers.rst")
    parser.add_argument("--commands", default="doc/spec/commands.rst")
    args = parser.parse_args()
    try:
        differences, count = compare(args.header, args.spec, args.commands)
    except (OSError, Unparsed) as error:
        print(f"FAIL: {error}")
        return 1
    for difference in differences:
        print(f"FAIL: {difference}")
    if differences:
        print(f"the header and {args.spec} differ in {len(differences)} places")
        return 1
    print(f"{count} registers of {args.spec} match {args.header}")
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
