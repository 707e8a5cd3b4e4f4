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
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import filelist  # noqa: E402
import formal  # noqa: E402
import known_issues  # noqa: E402
import testrun  # noqa: E402

COLUMNS = ["id", "unit", "file", "line", "operator", "old", "new", "kind", "test", "status", "copy", "source"]
MAX_WAIVED = 2

# A mutant's run may take this many times its clean run (at least MIN_TIMEOUT
# seconds) before it counts as timed out, which is no kill. A fault that stalls a unit
# leaves the testbench to count out its cycle limits, which takes far longer than a clean run.
TIMEOUT_FACTOR = 30
MIN_TIMEOUT = 30
PROOF_TIMEOUT = 3600
PROOFS = os.path.join("dv", "mutants", "proofs")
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
            if not row["copy"].isdigit() or int(row["copy"]) < 1:
                raise TableError(f"{row['where']}: bad copy number {row['copy']!r}")
            if len(fragments(row["source"], row["old"])) != 1:
                raise TableError(f"{row['where']}: the old text must occur once in the source line")
            if any(other["id"] == row["id"] for other in rows):
                raise TableError(f"{row['where']}: id {row['id']} is used twice")
            row["status"] = row["status"].strip()
            if row["status"] != "kill" and not row["status"].startswith(("waived", "equivalent")):
                raise TableError(f"{row['where']}: status must be kill, waived or equivalent")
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


def spaced(text):
    return " ".join(text.split())


def staged(text):
    """A line with the stage numbers in its register names blanked out."""
    return re.sub(r"\b([A-Za-z]+)\d+_", r"\1#_", spaced(text))


def fragments(line, old):
    """Spans of the old text in a line, where any run of blanks matches any other."""
    words = old.split()
    pattern = r"\s+".join(re.escape(word) for word in words)
    if old[:1].isspace():
        pattern = r"\s+" + pattern
    if old[-1:].isspace():
        pattern += r"\s+"
    return [match.span() for match in re.finditer(pattern, line)]


def locate(row, lines):
    """Index of the row's source line.

    Lines are compared with their blanks collapsed, so realignment does not lose a row. Where
    several lines read the same, the row's copy number picks one in file order.
    """
    source = spaced(row["source"])
    holders = [i for i, text in enumerate(lines) if spaced(text) == source]
    copy = int(row["copy"])
    renumbered = ""
    if not holders:
        # A re-pipelined stage renames its registers (s8_zero_q to s9_zero_q), and the row
        # follows such a line when exactly one line reads like it
        source = staged(row["source"])
        holders = [i for i, text in enumerate(lines) if staged(text) == source]
        if len(holders) != 1 or copy != 1:
            return None, "its line is gone"
        renumbered = ", with its stage numbers changed"
    if not holders:
        return None, "its line is gone"
    if copy > len(holders):
        return None, f"its line is gone, {len(holders)} copies are left and the row names copy {copy}"
    index = holders[copy - 1]
    if index + 1 == int(row["line"]) and not renumbered:
        return index, ""
    return index, f"moved to line {index + 1}{renumbered}"


def apply(row, directory):
    """Replace the old text on the row's source line, wherever that line now is."""
    path = os.path.join(directory, row["file"])
    if not os.path.isfile(path):
        return f"{row['file']} is gone"
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index, note = locate(row, lines)
    if index is None:
        return note
    spans = fragments(lines[index], row["old"])
    if len(spans) != 1:
        return f"old text occurs {len(spans)} times on line {index + 1}"
    start, end = spans[0]
    lines[index] = lines[index][:start] + row["new"] + lines[index][end:]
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


def run_tests(directory, tests, log, jobs=1, timeout=None):
    """Build and run tests in one make inside a tree; returns each one's (status, detail) as
    testrun judges it. Tests that share a binary build it once."""
    words = ["make", "-C", directory, f"-j{jobs}"] + [f"check-test-{test}" for test in tests]
    words += ["BUILD=build", f"VERILATOR_MAKE_JOBS={jobs}"]
    if timeout:
        words.append(f"RUN_TIMEOUT={timeout}")
    with open(log, "w", encoding="utf-8") as handle:
        try:
            subprocess.run(words, env=make_env(), stdin=subprocess.DEVNULL, stdout=handle,
                           stderr=subprocess.STDOUT, timeout=3600)
        except subprocess.TimeoutExpired:
            return [("timeout", "build and run took over 3600 s")] * len(tests)
    results = []
    for test in tests:
        seeds = seeds_of(directory, test)
        if not seeds:
            results.append(("build", f"the Makefile gives no seeds for {test}"))
        else:
            results.append(testrun.outcome(os.path.join(directory, "build", "test", test), seeds))
    return results


def run_until_killed(directory, test, log, timeout):
    """Build a test in a mutated tree and run its seeds in turn until one fails.

    One failing seed fails the test, so the seeds after it cannot change the verdict. A seed
    that times out is no kill, and the next seed still runs.
    """
    seeds = seeds_of(directory, test)
    if not seeds:
        return "build", f"the Makefile gives no seeds for {test}"
    folder = os.path.join(directory, "build", "test", test)
    common = ["BUILD=build", "VERILATOR_MAKE_JOBS=1", f"RUN_TIMEOUT={timeout}"]
    with open(log, "w", encoding="utf-8") as handle:
        try:
            subprocess.run(["make", "-C", directory, f"build-test-{test}"] + common, env=make_env(),
                           stdin=subprocess.DEVNULL, stdout=handle, stderr=subprocess.STDOUT,
                           timeout=3600)
        except subprocess.TimeoutExpired:
            return "timeout", "the build took over 3600 s"
        # The build is phony, so make must be told not to build again for every seed; a new
        # build would also delete the results of the seeds before
        for number, seed in enumerate(seeds, start=1):
            try:
                subprocess.run(["make", "-C", directory, "-o", f"build-test-{test}",
                                f"run-test-{test}-{seed}"] + common,
                               env=make_env(), stdin=subprocess.DEVNULL, stdout=handle,
                               stderr=subprocess.STDOUT, timeout=timeout + 600)
            except subprocess.TimeoutExpired:
                return "timeout", f"seed {seed} did not end"
            status, detail = testrun.outcome(folder, [seed])
            if status == "fail":
                left = len(seeds) - number
                return status, detail + (f" ({left} later seeds not run)" if left else "")
            if status == "build":
                return status, detail
    return testrun.outcome(folder, seeds)


def clean_seconds(base, test):
    """Longest clean run of a test, from its result files."""
    longest = 0.0
    folder = os.path.join(base, "build", "test", test)
    for name in os.listdir(folder):
        if name.endswith(".result"):
            with open(os.path.join(folder, name), encoding="utf-8") as handle:
                longest = max(longest, float(json.load(handle).get("seconds", 0)))
    return longest


def write_sources(work, row):
    """File lists of a proof: clean.f for the clean copy of the unit, and mutant.f with the one
    mutated file, which mutant.map puts in a library of its own."""
    here = os.getcwd()
    os.chdir(os.path.join(work, "clean"))
    try:
        parsed = filelist.parse(f"rtl/filelists/dm_{row['unit']}.f")
        macros = filelist.parse("rtl/filelists/dm_sim_macros.f")
    finally:
        os.chdir(here)
    clean = os.path.join(work, "clean")
    lines = [f"+incdir+{os.path.join(clean, d)}" for d in dict.fromkeys(parsed["incdirs"])]
    lines += [f"+define+{d}" for d in parsed["defines"]]
    lines += [os.path.join(clean, s) for s in parsed["sources"] + macros["sources"]]
    mutated = os.path.join(work, "mutant", row["file"])
    files = {"clean.f": "\n".join(lines), "mutant.f": mutated, "mutant.map": f"library mutant {mutated};"}
    for name, text in files.items():
        with open(os.path.join(work, name), "w", encoding="utf-8") as handle:
            handle.write(text + "\n")


def prove(row, out):
    """Run every task of the row's SymbiYosys job on a clean and a mutated copy of rtl/.

    It passes only when every task passes, one task proves without a bound and one reaches its
    covers.
    """
    job = os.path.join(PROOFS, f"{row['id']}.sby")
    if not os.path.isfile(os.path.join(ROOT, job)):
        return False, f"{job} does not exist"
    if shutil.which("sby") is None:
        return False, "sby is not on PATH"
    work = os.path.join(out, "proofs", row["id"])
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    for side in ("clean", "mutant"):
        make_tree(os.path.join(work, side))
    problem = apply(row, os.path.join(work, "mutant"))
    if problem:
        return False, f"not applied, {problem}"
    with open(os.path.join(work, "clean", row["file"]), encoding="utf-8") as clean, \
            open(os.path.join(work, "mutant", row["file"]), encoding="utf-8") as mutant:
        if clean.read() == mutant.read():
            return False, "the mutated file equals the clean one"
    try:
        write_sources(work, row)
    except (OSError, filelist.FileListError) as error:
        return False, f"could not list the sources: {error}"

    words, modes, failed = [], set(), False
    for task in formal.tasks_of(job):
        _, _, mode, scope, status, detail, seconds = formal.run_task(job, task, work, PROOF_TIMEOUT)
        scope = proof_scope(job, task) or scope
        words.append(f"{task or mode} {status} ({scope}, {seconds} s{'' if status == 'PASS' else ', ' + detail})")
        failed = failed or status != "PASS"
        modes.add("unbounded" if scope.startswith("unbounded") else mode)
    for wanted, missing in (("unbounded", "no task proves without a bound"), ("cover", "no task has covers")):
        if wanted not in modes:
            words.append(missing)
            failed = True
    note = f" [{row['note']}]" if row.get("note") else ""
    return not failed, ", ".join(words) + note


def proof_scope(job, task):
    """Scope of a task whose ABC engine pairs registers before PDR (abc &get -n; &scorr; &put; pdr)."""
    mode, engine, _ = formal.describe(job, task)
    commands = [command.strip() for command in engine.split(";")]
    if mode == "prove" and commands[0].startswith("abc") and commands[-1] == "pdr":
        return f"unbounded, {engine}"
    return None


def mutate(row, out, limits, known):
    start = time.monotonic()
    if row["status"].startswith("equivalent") and row["id"] in known:
        return row, "known", "its proof is not run", time.monotonic() - start
    if row["status"].startswith("equivalent"):
        # The proof stands in for the test, and anything short of a proof is a failure
        proved, detail = prove(row, out)
        return row, "proved" if proved else "unproved", detail, time.monotonic() - start
    directory = os.path.join(out, row["id"])
    make_tree(directory)
    problem = apply(row, directory)
    if problem:
        return row, "not applied", problem, time.monotonic() - start
    status, detail = run_until_killed(directory, row["test"], os.path.join(directory, "make.log"),
                                      limits[row["test"]])
    if status in ("pass", "fail"):
        # A settled mutant's tree is not looked at again; its builds would take gigabytes
        # over all rows, so only the make log stays
        shutil.rmtree(os.path.join(directory, "build"), ignore_errors=True)
        shutil.rmtree(os.path.join(directory, "rtl"), ignore_errors=True)
    else:
        detail += f" (tree {os.path.relpath(directory, ROOT)})"
    return row, status, detail, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True)
    parser.add_argument("--active", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--known", required=True)
    parser.add_argument("--rows", nargs="+", metavar="ID",
                        help="run only these rows; the table and known-issues checks still apply")
    args = parser.parse_args()
    out = os.path.abspath(args.build)
    began = time.monotonic()

    active = read_active(args.active)
    if active is None:
        print(f"mutants: {args.active} does not exist, so no unit is active yet")
        print("0 passed, 0 failed")
        return 0
    try:
        rows = read_table(args.table)
        issues = known_issues.load(args.known)
    except (TableError, OSError, known_issues.KnownIssuesError) as error:
        print(f"mutants: {error}")
        return 1
    # A row that no test kills and no proof settles yet may stand in the known-issues list as
    # "weakness mutant ID: reason"; it is reported, not failed
    known = known_issues.named(issues["weakness"], "mutant")
    problems = []
    for name in sorted(set(known) - {row["id"] for row in rows}):
        problems.append(f"the known-issues list names mutant {name}, which the table does not have")
    chosen = [row for row in rows if row["unit"] in active]
    if args.rows:
        names = {row["id"] for row in rows}
        for name in args.rows:
            if name not in names:
                problems.append(f"--rows names {name}, which the table does not have")
            elif not any(row["id"] == name for row in chosen):
                problems.append(f"--rows names {name}, whose unit is not active")
        chosen = [row for row in chosen if row["id"] in args.rows]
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
    if any(not row["status"].startswith("equivalent") for row in chosen):
        make_tree(base)
        tests = sorted({row["test"] for row in chosen if not row["status"].startswith("equivalent")})
        outcomes = run_tests(base, tests, os.path.join(base, "make_clean.log"), args.jobs)
        for test, (status, detail) in zip(tests, outcomes):
            print(f"mutants: clean run of {test}: {status}{', ' + detail if detail else ''}")
            if status != "pass":
                broken[test] = f"{test} does not pass on the clean design"
            else:
                limits[test] = max(MIN_TIMEOUT, math.ceil(TIMEOUT_FACTOR * clean_seconds(base, test)))

    passed, failed = [], []
    tally = {"killed": 0, "proved equivalent": 0, "waived": 0, "known issues": 0}
    runnable = [row for row in chosen if row["test"] not in broken or row["status"].startswith("equivalent")]
    for row in chosen:
        if row not in runnable:
            failed.append(row["id"])
            print(f"{row['id']}: not run, {broken[row['test']]}")
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row, status, detail, seconds in pool.map(lambda r: mutate(r, out, limits, known), runnable):
            label = f"{row['id']} ({row['unit']} {row['file']}:{row['line']} {row['operator']}, {row['test']})"
            note = f" [{row['note']}]" if row.get("note") else ""
            took = f" ({seconds:.0f} s)"
            expected = row["status"].split(":", 1)[0]
            listed = row["id"] in known
            if status == "known":
                passed.append(row["id"])
                tally["known issues"] += 1
                print(f"{label}: not proved equivalent, {detail}, a known issue ({known[row['id']]})")
            elif listed and status in ("proved", "fail"):
                failed.append(row["id"])
                print(f"{label}: {'proved' if status == 'proved' else 'killed'} now, so its known-issues line must go{took}")
            elif listed and status == "pass":
                passed.append(row["id"])
                tally["known issues"] += 1
                print(f"{label}: survived, a known issue ({known[row['id']]}){took}")
            elif status == "proved":
                passed.append(row["id"])
                tally["proved equivalent"] += 1
                print(f"{label}: {detail}{took}")
            elif status == "unproved":
                failed.append(row["id"])
                print(f"{label}: NOT PROVED equivalent, {detail}{took}")
            elif status == "fail":
                if expected == "waived":
                    failed.append(row["id"])
                    print(f"{label}: killed, but the table says waived; correct its status{note}{took}")
                else:
                    passed.append(row["id"])
                    tally["killed"] += 1
                    print(f"{label}: killed{note}{took}")
            elif status == "pass":
                if expected == "waived":
                    passed.append(row["id"])
                    tally["waived"] += 1
                    print(f"{label}: survived, {row['status']}{note}{took}")
                else:
                    failed.append(row["id"])
                    print(f"{label}: SURVIVED{note}{took}")
            else:
                failed.append(row["id"])
                word = {"build": "does not build (no kill)", "timeout": "timed out (no kill)",
                        "missing": "left no result (no kill)", "not applied": "not applied"}[status]
                print(f"{label}: {word}, {detail}{note}{took}")

    for problem in problems:
        print(f"mutants: error: {problem}")
    skipped = len(rows) - len(chosen)
    others = "rows not asked for" if args.rows else "rows of other units"
    print(f"mutants: {len(chosen)} rows of active units run, {skipped} {others} not run")
    for name in failed:
        print(f"FAILED: {name}")
    print("mutants: " + ", ".join(f"{count} {word}" for word, count in tally.items()) +
          f", {len(failed)} failed, {time.monotonic() - began:.0f} s in all")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main())
