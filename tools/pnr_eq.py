#!/usr/bin/env python3
"""Prove a unit's routed netlist equal to its RTL with eqcheck; only exit 0 passes."""

import argparse
import os
import shutil
import subprocess
import sys

# Findings that leave a value of the reference open, so the job must let the netlist choose it
OPEN_VALUE_FINDINGS = {"x", "undriven", "full_case", "parallel_case"}


def read_lines(path):
    with open(path, encoding="utf-8") as handle:
        return [line.strip() for line in handle if line.strip()]


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit-dir", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--parameters", default="")
    parser.add_argument("--budget", type=int, default=3600)
    parser.add_argument("--threads", type=int, default=4)
    parser.add_argument("libraries", nargs="+")
    args = parser.parse_args()

    # eqcheck refuses paths through links and inputs in its own folder
    unit_dir = os.path.realpath(args.unit_dir)
    eq_dir = os.path.join(unit_dir, "eq")
    inputs = os.path.join(eq_dir, "in")
    result_path = os.path.join(eq_dir, "result")
    routed = os.path.join(unit_dir, "flow", "results", "asap7", args.top, "base", "6_final.v")
    stages = os.path.join(unit_dir, "synth", "stages")
    for needed in (routed, stages):
        if not os.path.exists(needed):
            print(f"pnr-eq: {needed} is missing; run make pnr PNR_TOP={args.top} first")
            return 1
    shutil.rmtree(eq_dir, ignore_errors=True)
    os.makedirs(inputs)
    shutil.copy(routed, os.path.join(inputs, "net.v"))
    shutil.copytree(stages, os.path.join(inputs, "stages"))

    # Reference from the same sources and parameters as synthesis
    synth_dir = os.path.join(unit_dir, "synth")
    # --all-boxes keeps the macros that synthesis keeps by -keep_macros
    reference = [os.environ.get("GATESYN", "gatesyn"), "ref", "--top", args.top, "--ignore-assertions",
                 "--all-boxes", "--findings", os.path.join(inputs, "ref.findings"),
                 "-o", os.path.join(inputs, "ref.v")]
    for library in args.libraries:
        reference += ["--lib", os.path.realpath(library)]
    for folder in read_lines(os.path.join(synth_dir, "incdirs.txt")):
        reference += ["-I", os.path.realpath(folder)]
    for parameter in args.parameters.split():
        reference += ["-G", parameter]
    reference += [os.path.realpath(source) for source in read_lines(os.path.join(synth_dir, "sources.txt"))]
    with open(os.path.join(eq_dir, "ref.log"), "w", encoding="utf-8") as log:
        if subprocess.run(reference, stdout=log, stderr=subprocess.STDOUT, check=False).returncode != 0:
            print(f"pnr-eq: the reference of {args.top} was not written (log: {eq_dir}/ref.log)")
            return 1

    kinds = {line.split()[0] for line in read_lines(os.path.join(inputs, "ref.findings"))}
    if "stop" in kinds:
        print(f"pnr-eq: the reference of {args.top} stopped (see {inputs}/ref.findings)")
        return 1
    open_values = [line for line in read_lines(os.path.join(inputs, "ref.findings"))
                   if line.split()[0] in OPEN_VALUE_FINDINGS]

    # Strict run first. Only when it does not prove the two equal and the reference has an open
    # value do we run again with x as don't-care, and the result then names the findings behind it.
    status, verdict = run_job(eq_dir, args, "free")
    golden_x = "free"
    if status != 0 and open_values:
        os.rename(os.path.join(eq_dir, "run.log"), os.path.join(eq_dir, "run_free.log"))
        status, verdict = run_job(eq_dir, args, "dont_care")
        golden_x = "dont_care"

    outcome = "equivalent" if status == 0 else f"exit {status}"
    with open(result_path, "w", encoding="utf-8") as handle:
        handle.write(f"{outcome} (golden_x {golden_x})\n")
        if golden_x == "dont_care":
            handle.write("".join(f"open value: {line}\n" for line in open_values))
    print(f"pnr-eq: {args.top} {outcome}, golden_x {golden_x}: {verdict}")
    if golden_x == "dont_care":
        print(f"pnr-eq: x as don't-care because of {'; '.join(open_values)}")
    return 0 if status == 0 else 1


def run_job(eq_dir, args, golden_x):
    job = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(os.path.realpath(library) for library in args.libraries)}",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        "clock: ['clk_i']",
        # Without the reset named, eqcheck finds no register relation: the netlist may power up in
        # states of its own, so both designs start from the reset held low for two ticks
        "reset: {rst_ni: 0}",
        "reset_cycles: 2",
        "hints: ['in/stages']",
        f"budget_wall_s: {args.budget}",
        f"threads: {args.threads}",
        "report_json: 'report.json'",
        "log_file: 'eq.log'",
    ]
    with open(os.path.join(eq_dir, "job.yaml"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(job) + "\n")

    with open(os.path.join(eq_dir, "run.log"), "w", encoding="utf-8") as log:
        status = subprocess.run([os.environ.get("EQCHECK", "eqcheck"), "--config", "job.yaml"], cwd=eq_dir,
                                stdout=log, stderr=subprocess.STDOUT, check=False).returncode
    verdicts = [line for line in open(os.path.join(eq_dir, "run.log"), encoding="utf-8")
                if "Verdict:" in line]
    verdict = verdicts[-1].split("Verdict:", 1)[1].strip() if verdicts else "no verdict line"
    return status, verdict


if __name__ == "__main__":
    sys.exit(main())
