#!/usr/bin/env python3
"""Elaborate the design with gatesyn lint, refusing latches, loops, bad drivers and indexes
that can pass the end of what they select."""

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))
import filelist  # noqa: E402

LISTS = "rtl/filelists"
CLOCK_GATE_RE = re.compile(r"clock_gate|clk_gate|clkgate|icg", re.I)

# gatesyn's own pass leaves these as warnings: a constant index past the end (SV-250), a memory
# write index wider than its words need (SV-254) and a read that can pass the end (SV-276)
RANGE_CODES = ("SV-250", "SV-254", "SV-276")
RANGE_RE = re.compile(r"\[(" + "|".join(RANGE_CODES) + r")\]")
RANGE_LINE_RE = re.compile(r"^(?:Warning|ERROR|Note): \[(SV-\d+)\] (\S+?):(\d+): (.*)$")
RANGE_MORE_RE = re.compile(r"^Note: \[(SV-\d+)\] (\d+) more like these$")

# The RAM and FIFO wrappers alone, at shapes that reach each way they are built, because the
# design holds only some of them
WRAPPERS = [
    ("dm_ram_1r1w", {"DEPTH": 64, "WIDTH": 32}),
    ("dm_ram_1r1w", {"DEPTH": 5, "WIDTH": 12}),
    ("dm_ram_1r1w", {"DEPTH": 1, "WIDTH": 8}),
    ("dm_ram_1r1w", {"DEPTH": 64, "WIDTH": 128, "LANE": 32}),
    ("dm_ram_1r1w", {"DEPTH": 130, "WIDTH": 64}),
    ("dm_ram_1r1w", {"DEPTH": 48, "WIDTH": 432}),
    ("dm_fifo", {"DEPTH": 1}),
    ("dm_fifo", {"DEPTH": 4}),
    ("dm_fifo", {"DEPTH": 6}),
    ("dm_fifo_ram", {"DEPTH": 100}),
]


def builds():
    """(top, list, parameters) to elaborate, and what was skipped."""
    top_list = f"{LISTS}/dm_tbr.f"
    common = f"{LISTS}/dm_common.f"
    if os.path.exists("rtl/dm_tbr.sv") or os.path.exists(top_list):
        if not os.path.exists(top_list):
            raise filelist.FileListError(f"rtl/dm_tbr.sv exists but {top_list} is missing")
        if not os.path.exists(common):
            raise filelist.FileListError(f"{common} is missing")
        return [("dm_tbr", top_list, {})] + [(top, common, params) for top, params in WRAPPERS], []
    skipped = ["dm_tbr (rtl/dm_tbr.sv is not written yet, so each unit is elaborated alone)"]
    pairs = []
    if os.path.exists(common):
        pairs += [(module, common, {}) for module in filelist.modules_in(filelist.parse(common)["sources"])]
    for name in sorted(os.listdir(LISTS)) if os.path.isdir(LISTS) else []:
        if name.startswith("dm_") and name.endswith(".f") and name not in (
                "dm_common.f", "dm_sim_macros.f", "dm_tbr.f"):
            pairs.append((name[:-2], f"{LISTS}/{name}", {}))
    return pairs, skipped


def black_boxes():
    """Trusted macro model files, and every module to keep as a black box."""
    files, boxes = [], []
    macros = f"{LISTS}/dm_sim_macros.f"
    if os.path.exists(macros):
        files = filelist.parse(macros)["sources"]
        boxes = filelist.modules_in(files)
    common = f"{LISTS}/dm_common.f"
    if os.path.exists(common):
        boxes += [m for m in filelist.modules_in(filelist.parse(common)["sources"]) if CLOCK_GATE_RE.search(m)]
    return files, boxes


def build_name(top, params):
    return " ".join([top] + [f"{name}={value}" for name, value in params.items()])


def range_findings(log):
    """Indexes past an end that the log names, as file:line texts, and lines that did not parse."""
    findings, unparsed = [], []
    with open(log, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not RANGE_RE.search(line):
                continue
            place = RANGE_LINE_RE.match(line)
            more = RANGE_MORE_RE.match(line)
            if place:
                code, path, number, text = place.groups()
                findings.append(f"{path}:{number}: {code} {text.split(': simulation gives')[0]}")
            elif more:
                findings.append(f"{more.group(2)} more of {more.group(1)} that gatesyn does not show")
            else:
                unparsed.append(f"unparsed line: {line}")
    return findings, unparsed


def elaborate(gatesyn, top, params, listfile, ours, boxes, out):
    stem = "_".join([top] + [f"{name}{value}" for name, value in params.items()])
    name = build_name(top, params)
    record = os.path.join(out, f"{stem}.run.json")
    log = os.path.join(out, f"{stem}.log")
    if os.path.exists(record):
        os.remove(record)
    command = [gatesyn, "--run-record", record, "lint", "--top", top, "--rules", "chip", "--no-latches"]
    for parameter, value in params.items():
        command += ["-G", f"{parameter}={value}"]
    for path in ours:
        command += ["--ours", path]
    for module in boxes:
        if module != top:
            command += ["--blackbox", module]
    command += ["-f", listfile]
    with open(log, "w", encoding="utf-8") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            code = subprocess.run(command, stdin=subprocess.DEVNULL, stdout=handle,
                                  stderr=subprocess.STDOUT, timeout=1800).returncode
        except subprocess.TimeoutExpired:
            return name, False, ["no end after 1800 s"], log
    try:
        with open(record, encoding="utf-8") as handle:
            verdict = json.load(handle)
        end = verdict["end"]
        recorded = verdict["exit_code"]
        reasons = [f"{r.get('code', '?')} {r.get('detail', '')}" for r in verdict.get("reasons", [])]
    except (OSError, ValueError, KeyError, TypeError) as error:
        return name, False, [f"exit code {code}, run record unreadable ({error})"], log
    if recorded != code:
        return name, False, [f"exit code {code} but the run record says {recorded}"], log
    try:
        findings, unparsed = range_findings(log)
    except OSError as error:
        return name, False, [f"log unreadable ({error})"], log
    if code != 0 or end != "pass":
        return name, False, [f"exit code {code}, {end}"] + reasons + findings + unparsed, log
    if findings or unparsed:
        return name, False, ["index past an end"] + findings + unparsed, log
    return name, True, [], log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()

    gatesyn = shutil.which(os.environ.get("GATESYN", "gatesyn"))
    if not gatesyn:
        print("elab: gatesyn is not on PATH")
        return 1
    try:
        pairs, skipped = builds()
        ours, boxes = black_boxes()
    except (filelist.FileListError, OSError) as error:
        print(f"elab: {error}")
        return 1
    if not pairs:
        print(f"elab: nothing to elaborate, no file list in {LISTS}/")
        return 1
    os.makedirs(args.out, exist_ok=True)

    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        jobs = [pool.submit(elaborate, gatesyn, top, params, listfile, ours, boxes, args.out)
                for top, listfile, params in pairs]
        for job in jobs:
            top, ok, reasons, log = job.result()
            if ok:
                print(f"elab: {top} clean")
                continue
            failed.append(top)
            print(f"elab: {top} FAILED (log: {log})")
            for reason in reasons:
                print(f"  {reason}")
            with open(log, encoding="utf-8", errors="replace") as handle:
                for line in handle:
                    if RANGE_RE.search(line):
                        continue
                    if line.startswith(("ERROR", "Warning")) or "/" in line and " " not in line.strip():
                        print(f"  {line.rstrip()}")
    for item in skipped:
        print(f"elab: skipped {item}")
    print(f"elab: {len(pairs) - len(failed)} clean, {len(failed)} refused")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
