#!/usr/bin/env python3
"""Apply each active mutant to a copy of rtl/ and run the test that should kill it."""

import argparse
import concurrent.futures
import json
import math
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import testrun  # noqa: E402

COLUMNS = ["id", "unit", "file", "line", "operator", "old", "new", "kind", "test", "status"]
MAX_WAIVED = 2

# A mutant's run may take this many times its clean run (at least MIN_TIMEOUT
# seconds) before it counts as timed out, which is no kill.
TIMEOUT_FACTOR = 10
MIN_TIMEOUT = 30
ROOT = os.getcwd()


class TableError(Exception):
    pass


def read_table(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#") or line.startswith("id\t"):
                continue
            fields = line.split("\t")
            if len(fields) != len(COLUMNS):
                raise TableError(f"{path}:{number}: {len(fields)} columns, {len(COLUMNS)} expected")
            row = dict(zip(COLUMNS, fields))
            row["where"] = f"{path}:{number}"
            if not re.fullmatch(r"[A-Za-z0-9_.-]+", row["id"]):
                raise TableError(f"{row['where']}: bad id {row['id']!r}")
            if not row["line"].isdigit() or int(row["line"]) < 1:
                raise TableError(f"{row['where']}: bad line number {row['line']!r}")
            if row["kind"] not in ("control", "data"):
                raise TableError(f"{row['where']}: kind must be control or data")
            if not row["old"] or not row["test"] or not row["file"].startswith("rtl/"):
                raise TableError(f"{row['where']}: old text, test and an rtl/ file are required")
            if any(other["id"] == row["id"] for other in rows):
                raise TableError(f"{row['where']}: id {row['id']} is used twice")
            row["status"] = row["status"].strip()
            for word in ("waived", "equivalent"):
                if row["status"].startswith(word) and not re.fullmatch(rf"{word}:\s*\S.*", row["status"]):
                    raise TableError(f"{row['where']}: '{word}' needs a reason ('{word}: reason')")
            rows.append(row)
    return rows


def read_active(path):
    if not os.path.exists(path):
        return None
    with open(path, encoding="utf-8") as handle:
        return [line.split("#", 1)[0].strip() for line in handle if line.split("#", 1)[0].strip()]


def make_tree(directory):
    """A copy of rtl/ beside links to the rest of the repository."""
    if os.path.exists(directory):
        shutil.rmtree(directory)
    os.makedirs(directory)
    for entry in os.listdir(ROOT):
        if entry in ("rtl", "build", ".git"):
            continue
        os.symlink(os.path.join(ROOT, entry), os.path.join(directory, entry))
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(directory, "rtl"), symlinks=True)


def apply(row, directory):
    """Replace the old text on the row's line; a unique match elsewhere means the line moved."""
    path = os.path.join(directory, row["file"])
    if not os.path.isfile(path):
        return f"{row['file']} is gone"
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    note = ""
    if index >= len(lines) or row["old"] not in lines[index]:
        holders = [i for i, text in enumerate(lines) if row["old"] in text]
        if len(holders) != 1:
            return f"line {row['line']} no longer holds the old text"
        index = holders[0]
        note = f"moved to line {index + 1}"
    if lines[index].count(row["old"]) != 1:
        return f"old text occurs {lines[index].count(row['old'])} times on line {index + 1}"
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    row["note"] = note
    return None


def seeds_of(directory, test):
    """The seeds the Makefile runs for a test."""
    result = subprocess.run(["make", "-s", "-C", directory, f"test-seeds-{test}"], env=make_env(),
                            stdin=subprocess.DEVNULL, stdout=subprocess.PIPE, stderr=subprocess.DEVNULL,
                            text=True)
    return result.stdout.split() if result.returncode == 0 else None


def make_env():
    """A fresh make that shares the compiler cache of the repository's build folder."""
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    env.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
    return env


def run_test(directory, test, log, jobs=1, timeout=None):
    """Build and run a test inside a tree; returns (status, detail) as testrun judges it."""
    seeds = seeds_of(directory, test)
    if not seeds:
        return "build", f"the Makefile gives no seeds for {test}"
    words = ["make", "-C", directory, f"check-test-{test}", "BUILD=build", f"VERILATOR_MAKE_JOBS={jobs}"]
    if timeout:
        words.append(f"RUN_TIMEOUT={timeout}")
    with open(log, "w", encoding="utf-8") as handle:
        try:
            subprocess.run(words,
                           env=make_env(), stdin=subprocess.DEVNULL, stdout=handle,
                           stderr=subprocess.STDOUT, timeout=3600)
        except subprocess.TimeoutExpired:
            return "timeout", "build and run took over 3600 s"
    return testrun.outcome(os.path.join(directory, "build", "test", test), seeds)


def clean_seconds(base, test):
    """Longest clean run of a test, from its result files."""
    longest = 0.0
    folder = os.path.join(base, "build", "test", test)
    for name in os.listdir(folder):
        if name.endswith(".result"):
            with open(os.path.join(folder, name), encoding="utf-8") as handle:
                longest = max(longest, float(json.load(handle).get("seconds", 0)))
    return longest


def mutate(row, out, limits):
    directory = os.path.join(out, row["id"])
    make_tree(directory)
    problem = apply(row, directory)
    if problem:
        return row, "not applied", problem
    status, detail = run_test(directory, row["test"], os.path.join(directory, "make.log"),
                              timeout=limits[row["test"]])
    if status not in ("pass", "fail"):
        detail += f" (tree {os.path.relpath(directory, ROOT)})"
    return row, status, detail


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True)
    parser.add_argument("--active", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()
    out = os.path.abspath(args.build)

    active = read_active(args.active)
    if active is None:
        print(f"mutants: {args.active} does not exist, so no unit is active yet")
        print("0 passed, 0 failed")
        return 0
    try:
        rows = read_table(args.table)
    except (TableError, OSError) as error:
        print(f"mutants: {error}")
        return 1
    problems = []
    chosen = [row for row in rows if row["unit"] in active]
    for unit in active:
        if not any(row["unit"] == unit for row in rows):
            problems.append(f"unit {unit} is active but has no row in {args.table}")
    waived = [row["id"] for row in rows if row["status"].startswith("waived")]
    if len(waived) > MAX_WAIVED:
        problems.append(f"{len(waived)} rows are waived ({' '.join(waived)}), at most {MAX_WAIVED} may be")
    os.makedirs(out, exist_ok=True)

    # Each test must pass on the clean copy, or a kill would prove nothing
    base = os.path.join(out, "base")
    broken = {}
    limits = {}
    if chosen:
        make_tree(base)
        tests = sorted({row["test"] for row in chosen})
        jobs = max(1, args.jobs // len(tests))
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            outcomes = pool.map(lambda t: run_test(base, t, os.path.join(base, f"make_{t}.log"), jobs), tests)
            for test, (status, detail) in zip(tests, outcomes):
                print(f"mutants: clean run of {test}: {status}{', ' + detail if detail else ''}")
                if status != "pass":
                    broken[test] = f"{test} does not pass on the clean design"
                else:
                    limits[test] = max(MIN_TIMEOUT, math.ceil(TIMEOUT_FACTOR * clean_seconds(base, test)))

    passed, failed = [], []
    runnable = [row for row in chosen if row["test"] not in broken]
    for row in chosen:
        if row["test"] in broken:
            failed.append(row["id"])
            print(f"{row['id']}: not run, {broken[row['test']]}")
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row, status, detail in pool.map(lambda r: mutate(r, out, limits), runnable):
            label = f"{row['id']} ({row['unit']} {row['file']}:{row['line']} {row['operator']}, {row['test']})"
            note = f" [{row['note']}]" if row.get("note") else ""
            expected = row["status"].split(":", 1)[0]
            if status == "fail":
                if expected in ("waived", "equivalent"):
                    failed.append(row["id"])
                    print(f"{label}: killed, but the table says {expected}; correct its status{note}")
                else:
                    passed.append(row["id"])
                    print(f"{label}: killed{note}")
            elif status == "pass":
                if expected in ("waived", "equivalent"):
                    passed.append(row["id"])
                    print(f"{label}: survived, {row['status']}{note}")
                else:
                    failed.append(row["id"])
                    print(f"{label}: SURVIVED{note}")
            else:
                failed.append(row["id"])
                word = {"build": "does not build (no kill)", "timeout": "timed out (no kill)",
                        "missing": "left no result (no kill)", "not applied": "not applied"}[status]
                print(f"{label}: {word}, {detail}{note}")

    for problem in problems:
        print(f"mutants: error: {problem}")
    skipped = len(rows) - len(chosen)
    print(f"mutants: {len(chosen)} rows of active units run, {skipped} rows of other units not run")
    for name in failed:
        print(f"FAILED: {name}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main())
