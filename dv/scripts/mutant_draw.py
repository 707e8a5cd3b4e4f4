#!/usr/bin/env python3
"""Draw mutant lines with shuf and append them to the mutant table."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import filelist  # noqa: E402
import mutants  # noqa: E402

OPERATORS = [
    "eq_ne",         # swap == and !=
    "lt_le",         # swap < and <=, > and >=
    "add_sub",       # swap + and -
    "and_or",        # swap & and |, && and ||
    "invert_cond",   # if (c) becomes if (!(c))
    "const_flip",    # 1'b0 and 1'b1, '0 and '1
    "off_by_one",    # a decimal literal plus one
    "drop_term",     # a + b becomes a
]

CONTROL_RE = re.compile(r"\b(if|case|casez|unique|priority)\b|state|valid|ready|(\b|_)en(\b|_)")
DECLARATION_RE = re.compile(
    r"^\s*(logic|wire|reg|bit|int|integer|input|output|inout|parameter|localparam|typedef|"
    r"module|endmodule|package|endpackage|import|function|endfunction|task|endtask|genvar|"
    r"struct|enum|union|generate|endgenerate|initial|final|end|begin|else|endcase|default|"
    r"always_ff|always_comb|always_latch|always|assert|assume|cover|return|for)\b")
SKIP_RE = re.compile(r"^\s*(`|\)|;|end\b)|if \(!rst_ni\)|\$(error|fatal|display|warning|info)|\bassert\b|\bproperty\b")


def code_lines(path):
    """(number, code, line) of lines that hold logic; code has comments stripped.

    Skipped besides blank, comment and declaration lines: enum and struct
    bodies, simulation-only text under `ifndef SYNTHESIS, assertion statements
    and generate conditions, none of which is a fault in the built logic.
    """
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    originals = text.split("\n")
    text = re.sub(r"/\*.*?\*/", lambda m: "\n" * m.group(0).count("\n"), text, flags=re.S)
    result = []
    # Functions that compute parameters run at elaboration only
    constant_functions = set(re.findall(r"\b(?:localparam|parameter)\b[^;]*?=\s*(\w+)\s*\(", text))
    constant_function = False
    braces = 0
    simulation_only = 0
    assertion = 0
    declaration = False
    for number, line in enumerate(text.split("\n"), start=1):
        code = line.split("//", 1)[0].rstrip()
        if re.match(r"^\s*`ifndef\s+SYNTHESIS\b", code):
            simulation_only = 1
            continue
        if simulation_only:
            if re.match(r"^\s*`if", code):
                simulation_only += 1
            elif re.match(r"^\s*`(endif|else)\b", code):
                simulation_only -= 1
            continue
        match = re.match(r"^\s*function\b.*?(\w+)\s*\(", code)
        if match and match.group(1) in constant_functions:
            constant_function = True
        if constant_function:
            constant_function = not re.match(r"^\s*endfunction\b", code)
            continue
        if braces or re.search(r"\b(enum|struct|union)\b", code):
            braces += code.count("{") - code.count("}")
            continue
        if assertion or re.search(r"\b(assert|assume|cover)\s+property\b|^\s*`DM_", code):
            assertion += code.count("(") - code.count(")")
            if assertion <= 0 and (code.rstrip().endswith((";", ")")) or "`DM_" in code):
                assertion = 0
            else:
                assertion = max(assertion, 1)
            continue
        if declaration or re.match(r"^\s*(logic|wire|reg|bit|int|localparam|parameter|typedef)\b", code):
            declaration = not code.rstrip().endswith(";")
            continue
        if not code.strip() or SKIP_RE.search(code) or re.search(r":\s*gen_\w+", code):
            continue
        if DECLARATION_RE.match(code) and not re.search(r"\bif\s*\(|=", code):
            continue
        if re.match(r"^\s*(input|output|inout|for)\b", code):
            continue
        result.append((number, code, originals[number - 1]))
    return result


def bracket_depth(line):
    """Depth inside [] at every character."""
    depth, depths = 0, []
    for char in line:
        if char == "[":
            depth += 1
        depths.append(depth)
        if char == "]":
            depth -= 1
    return depths


def assignment_end(line):
    """Index after the statement's assignment, so its <= is not taken as a compare."""
    depth = 0
    for index, char in enumerate(line):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=":
            before = line[index - 1] if index else ""
            after = line[index + 1] if index + 1 < len(line) else ""
            if after == "=" or before in "=!>":
                return 0
            return index + 1
    return 0


def sites(line, operator):
    """(start, end, replacement) for each place where the operator applies."""
    depth = bracket_depth(line)
    start_at = assignment_end(line)
    found = []

    def add(pattern, replace, outside_brackets=True):
        for match in re.finditer(pattern, line):
            if match.start() < start_at:
                continue
            if outside_brackets and depth[match.start()]:
                continue
            found.append((match.start(), match.end(), replace(match)))

    if operator == "eq_ne":
        add(r"(?<![=!<>])==(?!=)", lambda m: "!=")
        add(r"!=(?!=)", lambda m: "==")
    elif operator == "lt_le":
        add(r"(?<![<\-|=])<(?![<=])", lambda m: "<=")
        add(r"(?<![<])<=", lambda m: "<")
        add(r"(?<![>\-=|])>(?![>=])", lambda m: ">=")
        add(r"(?<![>])>=", lambda m: ">")
    elif operator == "add_sub":
        add(r"(?<=[\w)\]'] )\+(?= [\w(])", lambda m: "-")
        add(r"(?<=[\w)\]'] )-(?= [\w(])", lambda m: "+")
    elif operator == "and_or":
        add(r"&&", lambda m: "||")
        add(r"\|\|", lambda m: "&&")
        add(r"(?<![&|])&(?![&=])", lambda m: "|")
        add(r"(?<![&|])\|(?![|=\->])", lambda m: "&")
    elif operator == "invert_cond":
        for match in re.finditer(r"\bif\s*\(", line):
            level, index = 1, match.end()
            while index < len(line) and level:
                level += {"(": 1, ")": -1}.get(line[index], 0)
                index += 1
            if not level:
                inner = line[match.end():index - 1]
                found.append((match.end(), index - 1, f"!({inner})"))
    elif operator == "const_flip":
        add(r"1'b0", lambda m: "1'b1", outside_brackets=False)
        add(r"1'b1", lambda m: "1'b0", outside_brackets=False)
        add(r"(?<![\w'])'0\b", lambda m: "'1", outside_brackets=False)
        add(r"(?<![\w'])'1\b", lambda m: "'0", outside_brackets=False)
    elif operator == "off_by_one":
        add(r"(?<=')[dD](\d+)\b", lambda m: f"{m.group(0)[0]}{int(m.group(1)) + 1}")
        add(r"(?<![\w'.])(\d+)\b(?!')", lambda m: str(int(m.group(1)) + 1))
    elif operator == "drop_term":
        add(r" \+ [\w.]+(\[[^\]]*\])?(?![\w(\['])", lambda m: "")
    return found


def fragment(line, start, end, replacement):
    """Widen the changed span by whole tokens until its old text is unique on the line."""

    def unique(left, right):
        return line.count(line[left:right]) == 1 and len(line[left:right].strip()) >= 3

    def word(char):
        return char.isalnum() or char in "_'"

    left, right = start, end
    while left > 0 and word(line[left - 1]) and word(line[left]):
        left -= 1
    while right < len(line) and word(line[right]) and word(line[right - 1]):
        right += 1
    while not unique(left, right) and (left > 0 or right < len(line)):
        left, right = max(0, left - 1), min(len(line), right + 1)
        while left > 0 and word(line[left - 1]):
            left -= 1
        while right < len(line) and word(line[right]):
            right += 1
    wide = (left, right)
    while left < start and line[left].isspace():
        left += 1
    while right > end and line[right - 1].isspace():
        right -= 1
    if not unique(left, right):
        left, right = wide
    return line[left:right], line[left:start] + replacement + line[end:right]


def pick_fault(seed, path, number, code, line):
    """First applicable operator in a seeded rotation of the fixed list."""
    digest = int(hashlib.sha256(f"{seed}:{path}:{number}".encode()).hexdigest(), 16)
    for step in range(len(OPERATORS)):
        operator = OPERATORS[(digest + step) % len(OPERATORS)]
        places = sites(code, operator)
        if places:
            start, end, replacement = places[(digest >> 8) % len(places)]
            old, new = fragment(line, start, end, replacement)
            if "\t" in old or "\t" in new:
                continue
            return operator, old, new
    return None


def copy_number(path, number):
    """Which of the lines that read like this one it is, counted from the top of the file."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    text = mutants.spaced(lines[number - 1])
    return sum(1 for line in lines[:number] if mutants.spaced(line) == text)


def unit_sources(unit):
    common = "rtl/filelists/dm_common.f"
    if unit == "common":
        return filelist.parse(common)["sources"]
    own = filelist.parse(f"rtl/filelists/dm_{unit}.f")["sources"]
    shared = set(filelist.parse(common)["sources"]) if os.path.exists(common) else set()
    return [path for path in own if path not in shared]


def shuffle(items, seed, count, workdir, name):
    """Seeded shuf: the random source is a fixed byte stream made from the seed."""
    if not items or count <= 0:
        return []
    source = os.path.join(workdir, f"random_{name}")
    with open(source, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(f"{seed}:{name}:{block}".encode()).digest())
    listing = os.path.join(workdir, f"lines_{name}")
    with open(listing, "w", encoding="utf-8") as handle:
        handle.write("".join(f"{index}\n" for index in range(len(items))))
    output = subprocess.run(["shuf", f"--random-source={source}", listing], check=True,
                            stdout=subprocess.PIPE, text=True).stdout
    return [items[int(word)] for word in output.split()]


def main():
    # Half the lines come from control logic and half from data, shuffled by
    # shuf with a random source made from the seed, so a draw can be repeated.
    parser = argparse.ArgumentParser(
        description=__doc__, epilog="example: mutant_draw.py --count 6 --seed 1 raster=raster depth=depth")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", required=True)
    parser.add_argument("units", nargs="+",
                        help="UNIT=TEST: the unit's own files (dm_common.f for common) and the test that should kill them")
    args = parser.parse_args()

    tests = {}
    for item in args.units:
        unit, _, test = item.partition("=")
        if not test:
            parser.error(f"{item}: give UNIT=TEST")
        tests[unit] = test

    rows = mutants.read_table(args.table) if os.path.exists(args.table) else []
    # A line that already holds a row is not drawn again, wherever it has moved to
    taken = set()
    for row in rows:
        if os.path.isfile(row["file"]):
            with open(row["file"], encoding="utf-8") as handle:
                index, _ = mutants.locate(row, handle.read().split("\n"))
            if index is not None:
                taken.add((row["file"], index + 1))
    numbers = [int(m.group(1)) for m in (re.fullmatch(r"M(\d+)", row["id"]) for row in rows) if m]
    next_number = max(numbers, default=0) + 1

    pools = {"control": [], "data": []}
    for unit in tests:
        for path in unit_sources(unit):
            for number, code, line in code_lines(path):
                if (path, number) in taken:
                    continue
                kind = "control" if CONTROL_RE.search(code) else "data"
                pools[kind].append((unit, path, number, code, line))

    new_rows = []
    with tempfile.TemporaryDirectory() as workdir:
        wanted = {"control": args.count // 2, "data": args.count - args.count // 2}
        for kind in ("control", "data"):
            for unit, path, number, code, line in shuffle(pools[kind], args.seed, len(pools[kind]), workdir, kind):
                if sum(1 for row in new_rows if row[7] == kind) == wanted[kind]:
                    break
                fault = pick_fault(args.seed, path, number, code, line)
                if not fault:
                    continue
                operator, old, new = fault
                if "\t" in line:
                    continue
                new_rows.append([f"M{next_number:03d}", unit, path, str(number), operator, old, new,
                                 kind, tests[unit], "kill", str(copy_number(path, number)), line.strip()])
                next_number += 1
    short = args.count - len(new_rows)
    if short:
        print(f"mutant_draw: only {len(new_rows)} of {args.count} lines could take a fault", file=sys.stderr)

    header = not os.path.exists(args.table) or os.path.getsize(args.table) == 0
    with open(args.table, "a", encoding="utf-8") as handle:
        if header:
            handle.write("\t".join(mutants.COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
            print("\t".join(row))
    return 1 if short else 0


if __name__ == "__main__":
    sys.exit(main())
