#!/usr/bin/env python3
"""Run every task of the given SymbiYosys files and pass only when each one proves."""

import argparse
import concurrent.futures
import configparser
import os
import re
import shutil
import signal
import subprocess
import sys
import time

# Engines that prove without induction; smtbmc proves by k-induction over the depth
UNBOUNDED_ENGINES = ("abc pdr", "aiger")


def sections(path):
    """The sby file's sections as lists of lines."""
    result, name = {}, None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            text = line.rstrip("\n")
            match = re.fullmatch(r"\[(\w+)(\s+[^\]]*)?\]", text.strip())
            if match:
                name = match.group(1)
                result.setdefault(name, [])
            elif name is not None and text.strip() and not text.lstrip().startswith("#"):
                result[name].append(text.strip())
    return result


def for_task(lines, task, groups=None):
    """Lines that apply to a task: plain ones and those prefixed with the task or one of its groups."""
    chosen = []
    own = (groups or {}).get(task, {task})
    for line in lines:
        match = re.match(r"(~?)(\w+(?:[ \t]+\w+)*):\s*(.*)", line)
        if match and match.group(3):
            names = match.group(2).split()
            negated = match.group(1) == "~"
            if bool(own & set(names)) != negated:
                chosen.append(match.group(3))
        else:
            chosen.append(line)
    return chosen


def describe(path, task):
    """Mode, engine and scope of one task, as the sby file states them."""
    parts = sections(path)
    options = {}
    groups = task_groups(path)
    for line in for_task(parts.get("options", []), task, groups):
        key, _, value = line.partition(" ")
        options[key] = value.strip()
    engines = for_task(parts.get("engines", []), task, groups)
    mode = options.get("mode", "")
    depth = options.get("depth")
    engine = engines[0] if engines else ""
    if mode == "prove" and engine.startswith(UNBOUNDED_ENGINES):
        scope = f"unbounded, {engine}"
    elif mode == "prove":
        scope = f"unbounded, k-induction over {depth or 20} steps"
    elif depth is not None:
        scope = f"{'bounded' if mode == 'bmc' else 'traces'} to depth {depth}"
    else:
        scope = None
    return mode, engine, scope


def run_task(path, task, out, timeout):
    name = os.path.basename(os.path.dirname(path)) + "/" + os.path.splitext(os.path.basename(path))[0]
    workdir = os.path.join(out, name.replace("/", "_") + (f"_{task}" if task else ""))
    mode, engine, scope = describe(path, task)
    if mode not in ("prove", "bmc", "cover"):
        return name, task, mode or "no mode", "", "ERROR", "the task states no mode of prove, bmc or cover", 0
    if scope is None:
        return name, task, mode, "", "ERROR", "a bounded task must state its depth", 0
    command = ["sby", "-f", "-d", workdir, path] + ([task] if task else [])
    os.makedirs(out, exist_ok=True)
    log_path = workdir + ".log"
    start = time.monotonic()
    with open(log_path, "wb") as log:
        try:
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            return name, task, mode, scope, "ERROR", f"cannot start sby: {error.strerror}", 0
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return name, task, mode, scope, "TIMEOUT", f"no result after {timeout} s", timeout
    seconds = round(time.monotonic() - start)
    try:
        with open(os.path.join(workdir, "status"), encoding="utf-8") as handle:
            status = handle.read().split()[0]
    except (OSError, IndexError):
        status = "ERROR"
    detail = ""
    if status != "PASS":
        detail = failure_detail(log_path) or f"see {log_path}"
    if mode == "cover" and status == "PASS":
        detail = "every cover statement reached"
    return name, task, mode, scope, status, detail, seconds


def failure_detail(log_path):
    """The first line of the log that names a failed assertion or an unreached cover."""
    keys = ("failed assertion", "unreached cover", "Assert failed", "ERROR", "did not return")
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if any(key in line for key in keys):
                return line.split("]", 1)[-1].strip()
    return ""


def task_groups(path):
    """Each task with the groups it belongs to: the first word of a line names the task."""
    groups = {}
    for line in sections(path).get("tasks", []):
        words = line.split(":")[0].split()
        if words:
            groups.setdefault(words[0], set()).update(words)
    return groups


def tasks_of(path):
    return list(task_groups(path)) or [""]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--timeout", type=int, required=True)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("files", nargs="*")
    args = parser.parse_args()

    if not args.files:
        print("formal: no dv/formal/*/*.sby file found")
        return 1
    if shutil.which("sby") is None:
        print("formal: sby is not on PATH")
        return 1

    work = [(path, task) for path in args.files for task in tasks_of(path)]
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda item: run_task(item[0], item[1], args.out, args.timeout), work))

    failed = 0
    for name, task, mode, scope, status, detail, seconds in results:
        label = f"{name} {task}".strip()
        print(f"{label}: {status} ({mode}, {scope}, {seconds} s){': ' + detail if detail else ''}")
        failed += status != "PASS"
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
