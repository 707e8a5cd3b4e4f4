#!/usr/bin/env python3
"""Merge the coverage data of the test runs and check the RTL's line, branch and cover-point targets."""

import argparse
import fnmatch
import glob
import json
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import known_issues  # noqa: E402

KINDS = ("line", "branch", "cover")
COVER_RE = re.compile(r"`DM_COVER\(\s*(\w+)|^[ \t]*(\w+)[ \t]*:[ \t]*cover[ \t]+property\b", re.MULTILINE)
PLAN_RE = re.compile(r"``(dm_\w+)\.(\w+)``")
FILE_SUFFIXES = ("sv", "svh", "f", "cpp", "h", "rst", "tsv", "txt")


class CoverageError(Exception):
    pass


# -------------------------------------------------------------------------------------------
# Runs and data files
# -------------------------------------------------------------------------------------------

def collect_runs(args, issues):
    """Data files of the passing runs, and the problems of the others."""
    files, problems, notes = [], [], []
    for item in args.test:
        name, _, seeds = item.partition("=")
        known = name in issues["test"]
        for seed in [seed for seed in seeds.split(",") if seed]:
            data = os.path.join(args.data, f"{name}_{seed}.dat")
            status = "missing"
            try:
                with open(os.path.join(args.results, name, f"seed_{seed}.result"), encoding="utf-8") as handle:
                    status = json.load(handle).get("status", "missing")
            except (OSError, ValueError):
                pass
            if status == "pass" and os.path.isfile(data):
                # A harness that simulates several environments in one run adds a file for each
                files.append(data)
                files.extend(sorted(glob.glob(glob.escape(data) + ".*")))
            elif status == "pass":
                problems.append(f"{name} seed {seed} passed but wrote no coverage data")
            elif known:
                notes.append(f"{name} seed {seed}: {status}, a known issue, so its coverage is not counted")
            else:
                problems.append(f"{name} seed {seed}: {status}, so its coverage is not counted")
    return files, problems, notes


def merge(files, out):
    """Merge with the simulator's own tool, which also writes annotated sources."""
    os.makedirs(out, exist_ok=True)
    merged = os.path.join(out, "merged.dat")
    for command in (["verilator_coverage", "--write", merged] + files,
                    ["verilator_coverage", "--annotate", os.path.join(out, "annotated"), merged]):
        try:
            result = subprocess.run(command, capture_output=True, text=True)
        except OSError as error:
            raise CoverageError(f"cannot run verilator_coverage: {error.strerror}") from error
        if result.returncode != 0:
            raise CoverageError(f"{' '.join(command[:2])} failed: {result.stderr.strip()[-400:]}")
    return merged


def read_points(path):
    """Every point of a coverage data file as a dict of its fields and its count."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, start=1):
            text = line.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise CoverageError(f"{path}:{number}: unparsed line: {text[:80]}")
            fields = {}
            for part in match.group(1).split("\x01")[1:]:
                key, _, value = part.partition("\x02")
                fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    raise CoverageError(f"{path}:{number}: point without '{key}': {text[:80]}")
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def lines_of(point):
    """Source lines of a point's block, from its S field (as 12-14,17)."""
    lines = set()
    for part in point.get("S", "").split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# -------------------------------------------------------------------------------------------
# Exclusions, units and the test plan
# -------------------------------------------------------------------------------------------

def load_exclusions(path):
    """Rules of 'glob [/start/ [/end/]] | kinds | reason', each with the lines it covers."""
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split(" | ")]
            if len(parts) != 3 or not parts[2]:
                raise CoverageError(f"{path}:{number}: not 'file [/start/ [/end/]] | kinds | reason'")
            match = re.fullmatch(r"(\S+)(?:\s+/(.+?)/(?:\s+/(.+?)/)?)?", parts[0])
            kinds = [kind.strip() for kind in parts[1].split(",")]
            if not match or not kinds or any(kind not in KINDS for kind in kinds):
                raise CoverageError(f"{path}:{number}: bad file pattern or kinds (of {', '.join(KINDS)})")
            pattern, start, end = match.groups()
            files = sorted(glob.glob(pattern))
            if not files:
                raise CoverageError(f"{path}:{number}: no file matches {pattern}")
            spans = {}
            for source in files:
                spans[source] = find_span(source, start, end, f"{path}:{number}")
            rules.append({"where": parts[0], "kinds": kinds, "reason": parts[2], "spans": spans,
                          "removed": set()})
    return rules


def find_span(source, start, end, origin):
    """Lines a rule covers in one file: all of them, one line or a range."""
    if start is None:
        return None
    with open(source, encoding="utf-8", errors="replace") as handle:
        text = handle.read().splitlines()
    first = next((i for i, line in enumerate(text, 1) if re.search(start, line)), None)
    if first is None:
        raise CoverageError(f"{origin}: /{start}/ is not in {source}")
    if end is None:
        return range(first, first + 1)
    last = next((i for i, line in enumerate(text, 1) if i >= first and re.search(end, line)), None)
    if last is None:
        raise CoverageError(f"{origin}: /{end}/ does not follow /{start}/ in {source}")
    return range(first, last + 1)


def excluded_by(rules, source, line, kind):
    for rule in rules:
        if kind not in rule["kinds"]:
            continue
        for pattern_file, span in rule["spans"].items():
            if pattern_file == source and (span is None or line in span):
                return rule
    return None


def wholly_excluded(rules, source):
    return any("line" in rule["kinds"] and source in rule["spans"] and rule["spans"][source] is None
               for rule in rules)


def has_counted_code(source):
    """Packages, include files and modules of only instances and assigns have no line or branch
    that the simulator counts, so only the other files must show up in the data."""
    try:
        with open(source, encoding="utf-8", errors="replace") as handle:
            text = handle.read()
    except OSError:
        return True
    text = re.sub(r"//[^\n]*|/\*.*?\*/", "", text, flags=re.DOTALL)
    return bool(re.search(r"^\s*module\s+\w+", text, re.MULTILINE)) and bool(
        re.search(r"\b(always|always_ff|always_comb|always_latch|initial|final|function|task)\b", text))


def file_units(filelists):
    """Unit of each RTL source: the file list that names it first, common for the shared list."""
    units = {}
    lists = sorted(glob.glob(os.path.join(filelists, "dm_*.f")))
    for path in lists:
        unit = os.path.basename(path)[3:-2]
        if unit in ("sim_macros", "tbr"):
            continue
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                text = line.split("//")[0].strip()
                if text and not text.startswith(("-", "+")):
                    units.setdefault(text, unit)
    if os.path.isfile("rtl/dm_tbr.sv"):
        units.setdefault("rtl/dm_tbr.sv", "tbr")
    return units


def rtl_covers():
    """Cover points written in the RTL, as module.name with the file and line."""
    covers = {}
    for source in sorted(glob.glob("rtl/**/*.sv", recursive=True)):
        if "/macro_models/" in source:
            continue
        with open(source, encoding="utf-8", errors="replace") as handle:
            text = handle.read()
        module = re.search(r"^\s*module\s+(\w+)", text, re.MULTILINE)
        if not module:
            continue
        for hit in COVER_RE.finditer(text):
            line = text.count("\n", 0, hit.start()) + 1
            covers[f"{module.group(1)}.{hit.group(1) or hit.group(2)}"] = (source, line)
    return covers


def plan_covers(path):
    """Cover points the plan names as ``module.point``; a file name such as ``dm_x.sv`` is none."""
    with open(path, encoding="utf-8") as handle:
        return {f"{module}.{name}" for module, name in PLAN_RE.findall(handle.read())
                if name not in FILE_SUFFIXES}


# -------------------------------------------------------------------------------------------
# Report
# -------------------------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="folder of NAME_SEED.dat files")
    parser.add_argument("--results", required=True, help="folder of the runs' result files")
    parser.add_argument("--out", required=True, help="folder for the merged data and annotations")
    parser.add_argument("--test", action="append", default=[], help="NAME=SEED,SEED...")
    parser.add_argument("--known", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--filelists", default="rtl/filelists")
    parser.add_argument("--min", type=float, required=True)
    args = parser.parse_args()

    try:
        issues = known_issues.load(args.known)
        rules = load_exclusions(args.exclusions)
        files, problems, notes = collect_runs(args, issues)
        if not files:
            raise CoverageError("no run left coverage data")
        points = read_points(merge(files, args.out))
        planned = plan_covers(args.plan)
    except (CoverageError, known_issues.KnownIssuesError, OSError) as error:
        print(f"coverage: {error}")
        return 1

    units = file_units(args.filelists)
    written_covers = rtl_covers()

    # Lines and branches of rtl/, summed over instances and parameter sets
    line_hits, branches, covers = {}, {}, {}
    for point in points:
        source, kind = point["f"], point["t"]
        if not source.startswith("rtl/"):
            continue
        if kind in ("line", "branch"):
            for line in lines_of(point):
                rule = excluded_by(rules, source, line, "line")
                if rule:
                    rule["removed"].add(("line", source, line))
                    continue
                key = (source, line)
                line_hits[key] = line_hits.get(key, 0) + point["count"]
        if kind == "branch":
            key = (source, point["l"], point.get("n", ""), point.get("o", ""))
            rule = excluded_by(rules, source, int(point["l"]), "branch")
            if rule:
                rule["removed"].add(("branch",) + key)
                continue
            branches[key] = branches.get(key, 0) + point["count"]
        elif kind == "user":
            module = re.sub(r"^v_user/", "", point.get("page", "")).split("__")[0]
            name = f"{module}.{point.get('o', '')}"
            rule = excluded_by(rules, source, int(point["l"]), "cover")
            if rule:
                rule["removed"].add(("cover", name))
                continue
            covers[name] = covers.get(name, 0) + point["count"]

    # Per unit
    table = {}
    for (source, _), count in line_hits.items():
        row = table.setdefault(units.get(source, "other"), [0, 0, 0, 0])
        row[0] += count > 0
        row[1] += 1
    for (source, *_), count in branches.items():
        row = table.setdefault(units.get(source, "other"), [0, 0, 0, 0])
        row[2] += count > 0
        row[3] += 1

    print(f"{'unit':<14} {'lines':>16} {'branches':>16}")
    for unit in sorted(table):
        lh, lt, bh, bt = table[unit]
        print(f"{unit:<14} {percent(lh, lt):6.1f}% {lh:4}/{lt:<4} {percent(bh, bt):6.1f}% {bh:4}/{bt:<4}")
    line_hit = sum(row[0] for row in table.values())
    line_total = sum(row[1] for row in table.values())
    branch_hit = sum(row[2] for row in table.values())
    branch_total = sum(row[3] for row in table.values())
    print(f"{'overall':<14} {percent(line_hit, line_total):6.1f}% {line_hit:4}/{line_total:<4} "
          f"{percent(branch_hit, branch_total):6.1f}% {branch_hit:4}/{branch_total:<4}")

    # RTL never simulated
    simulated = {source for source, _ in line_hits} | {key[0] for key in branches}
    for source, unit in sorted(units.items()):
        if source not in simulated and has_counted_code(source) and not wholly_excluded(rules, source):
            problems.append(f"{source} ({unit}) has no coverage data: no test simulates it")

    # Cover points
    # A cover point that no test reaches yet may stand in the known-issues list as
    # "target cover NAME: reason"; it is then reported, not failed
    known_covers = known_issues.named(issues["target"], "cover")
    for name in sorted(set(known_covers) - set(written_covers)):
        problems.append(f"the known-issues list names cover point {name}, which the RTL does not have")
    for name in sorted(written_covers):
        source, line = written_covers[name]
        if excluded_by(rules, source, line, "cover"):
            continue
        if name not in planned:
            problems.append(f"cover point {name} ({source}:{line}) is not in the test plan")
        if covers.get(name, 0) == 0:
            state = "never reached" if name in covers else "not simulated"
            if name in known_covers:
                notes.append(f"cover point {name} ({source}:{line}) was {state}, a known issue "
                             f"({known_covers[name]})")
            else:
                problems.append(f"cover point {name} ({source}:{line}) was {state}")
        elif name in known_covers:
            problems.append(f"cover point {name} is reached now, so its known-issues line must go")
    for name in sorted(planned - set(written_covers)):
        problems.append(f"the test plan names cover point {name}, which the RTL does not have")
    reached = sum(1 for name in written_covers if covers.get(name, 0) > 0)
    print(f"cover points: {reached} of {len(written_covers)} reached")

    print("exclusions:")
    for rule in rules:
        removed = {kind: sum(1 for item in rule["removed"] if item[0] == kind) for kind in rule["kinds"]}
        plural = {"line": "lines", "branch": "branches", "cover": "cover points"}
        counts = ", ".join(f"{number} {plural[kind]}" for kind, number in removed.items())
        print(f"  {rule['where']} ({counts}): {rule['reason']}")

    for note in notes:
        print(f"note: {note}")
    if percent(line_hit, line_total) < args.min:
        problems.append(f"line coverage {percent(line_hit, line_total):.1f}% is below {args.min:g}%")
    if percent(branch_hit, branch_total) < args.min:
        problems.append(f"branch coverage {percent(branch_hit, branch_total):.1f}% is below {args.min:g}%")
    for problem in problems:
        print(f"FAILED: {problem}")
    print(f"annotated sources: {os.path.join(args.out, 'annotated')}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
