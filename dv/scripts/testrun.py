#!/usr/bin/env python3
"""Run one seed of a test under a time limit, or sum up the results of a run."""

import argparse
import json
import os
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import known_issues  # noqa: E402


def judge(lines):
    """A run passes when a line ends in PASS and none holds FAIL or %Error."""
    for line in lines:
        if "FAIL" in line or "%Error" in line:
            return "fail", line.strip()
    if any(line.rstrip().endswith("PASS") for line in lines):
        return "pass", ""
    return "fail", "no line ends in PASS"


def run(args):
    log_path = os.path.join(args.dir, f"seed_{args.seed}.log")
    result_path = os.path.join(args.dir, f"seed_{args.seed}.result")
    result = {"name": args.name, "seed": args.seed}

    if not args.seed.isdigit() or int(args.seed) == 0:
        # Verilator takes seed 0 as a request for a random one
        result.update(status="fail", detail=f"seed {args.seed} is not a positive integer")
    elif read_text(os.path.join(args.dir, "build.status")) != "ok":
        result.update(status="build", detail=f"build failed, see {os.path.join(args.dir, 'build.log')}")
    else:
        command = args.command[1:] if args.command[:1] == ["--"] else args.command
        start = time.monotonic()
        with open(log_path, "wb") as log:
            try:
                process = subprocess.Popen(command, stdin=subprocess.DEVNULL, stdout=log,
                                           stderr=subprocess.STDOUT, start_new_session=True)
            except OSError as error:
                log.write(f"cannot start {command[0]}: {error.strerror}\n".encode())
                process = None
            if process:
                # The test runs in a session of its own, so a stop of make must reach it here
                def stop(signum, frame):
                    os.killpg(process.pid, signal.SIGKILL)
                    sys.exit(128 + signum)

                signal.signal(signal.SIGTERM, stop)
                signal.signal(signal.SIGINT, stop)
                signal.signal(signal.SIGHUP, stop)
            try:
                code = process.wait(timeout=args.timeout) if process else 127
                timed_out = False
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                code = None
                timed_out = True
        seconds = time.monotonic() - start
        with open(log_path, encoding="utf-8", errors="replace") as log:
            lines = log.read().splitlines()
        if timed_out:
            result.update(status="timeout", detail=f"no end after {args.timeout} s")
        elif code != 0:
            status, detail = judge(lines)
            result.update(status="fail", detail=f"exit code {code}" + (f": {detail}" if detail else ""))
        else:
            status, detail = judge(lines)
            result.update(status=status, detail=detail)
        result["seconds"] = round(seconds, 1)
        result["log"] = log_path

    with open(result_path, "w", encoding="utf-8") as handle:
        json.dump(result, handle)
    word = {"pass": "PASSED", "fail": "FAILED", "timeout": "TIMED OUT", "build": "NOT BUILT"}[result["status"]]
    detail = f": {result['detail']}" if result.get("detail") else ""
    print(f"{word} {args.name} seed {args.seed}{detail}")
    return 0


def read_text(path):
    try:
        with open(path, encoding="utf-8") as handle:
            return handle.read().strip()
    except OSError:
        return ""


def outcome(directory, seeds):
    """Status of a whole test: pass, fail, timeout, build or missing, with a detail."""
    results = []
    for seed in seeds:
        path = os.path.join(directory, f"seed_{seed}.result")
        try:
            with open(path, encoding="utf-8") as handle:
                results.append(json.load(handle))
        except (OSError, ValueError):
            return "missing", f"seed {seed} left no result"
    for status in ("build", "fail", "timeout"):
        for result in results:
            if result["status"] == status:
                return status, f"seed {result['seed']}: {result.get('detail', '')}"
    return "pass", ""


def summary(args):
    tests = {}
    for item in args.test:
        name, _, seeds = item.partition("=")
        tests[name] = [seed for seed in seeds.split(",") if seed]
    declared = set(args.declared.split())
    problems = []

    try:
        issues = known_issues.load(args.known)
    except known_issues.KnownIssuesError as error:
        issues = {"test": {}}
        problems.append(str(error))
    for name in sorted(set(issues["test"]) - declared):
        problems.append(f"{args.known}: test {name} is listed but no fragment declares it")
    duplicates = sorted({name for name in args.declared.split() if args.declared.split().count(name) > 1})
    for name in duplicates:
        problems.append(f"test {name} is declared more than once")
    if not declared:
        problems.append("no test is declared by dv/units/*/test.mk or dv/tb/test.mk")

    passed, failed, known = [], [], []
    for name in sorted(tests):
        status, detail = outcome(os.path.join(args.dir, name), tests[name])
        reason = issues["test"].get(name)
        if reason is not None:
            if status == "pass":
                failed.append(name)
                print(f"{name}: known issue passed, remove from list")
            else:
                known.append(name)
                print(f"{name}: known failure ({reason}); {detail}")
        elif status == "pass":
            passed.append(name)
            print(f"{name}: passed (seeds {' '.join(tests[name])})")
        else:
            failed.append(name)
            word = {"build": "build failed", "timeout": "timed out", "fail": "failed", "missing": "not run"}[status]
            print(f"{name}: {word}, {detail}")

    for problem in problems:
        print(f"error: {problem}")
    if known:
        print(f"{len(known)} known failures: {' '.join(known)}")
    for name in failed:
        print(f"FAILED: {name}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed or problems else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command_name", required=True)
    one = sub.add_parser("run")
    one.add_argument("--dir", required=True)
    one.add_argument("--name", required=True)
    one.add_argument("--seed", required=True)
    one.add_argument("--timeout", type=float, required=True)
    one.add_argument("command", nargs=argparse.REMAINDER)
    total = sub.add_parser("summary")
    total.add_argument("--dir", required=True)
    total.add_argument("--known", required=True)
    total.add_argument("--declared", default="")
    total.add_argument("--test", action="append", default=[])
    args = parser.parse_args()
    return run(args) if args.command_name == "run" else summary(args)


if __name__ == "__main__":
    sys.exit(main())
