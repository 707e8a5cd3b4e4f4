#!/usr/bin/env python3
"""Prove mutant rows equivalent to the clean design with eqy, from reset.

Run from the repository root, for example
    dv/mutants/eqy/prove.py --build build/eqy M020

For each row the clean rtl/ and a copy with the row applied are read as gold and gate by
dv/mutants/eqy/<ID>.eqy, which refers to three files written here: gold.f and gate.f (the
unit's file list and the RAM macro models, with absolute paths) and power_on.v. The latter holds
dm_eqy_top, the unit with its own ports whose reset is also held for the first clock by a flop
with an initial value, so every proof starts from reset. A row passes only when eqy proves every
partition.
"""

import argparse
import json
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "scripts"))
import filelist  # noqa: E402
import mutants  # noqa: E402

TABLE = "dv/mutants/mutants.tsv"
MACRO_LIST = "rtl/filelists/dm_sim_macros.f"
TIMEOUT = 900


def source_list(tree, unit):
    """The unit's sources and include folders with absolute paths, macro models last."""
    here = os.getcwd()
    os.chdir(tree)
    try:
        parsed = filelist.parse(f"rtl/filelists/dm_{unit}.f")
        macros = filelist.parse(MACRO_LIST)
    finally:
        os.chdir(here)
    lines = [f"+incdir+{os.path.join(tree, d)}" for d in dict.fromkeys(parsed["incdirs"])]
    lines += [f"+define+{d}" for d in parsed["defines"]]
    lines += [os.path.join(tree, s) for s in parsed["sources"] + macros["sources"]]
    return "\n".join(lines) + "\n"


def ports_of(work, top):
    """Name, direction and width of every port of the top module."""
    script = os.path.join(work, "ports.ys")
    with open(script, "w", encoding="utf-8") as handle:
        handle.write(f"read_slang -DSYNTHESIS --ignore-initial -f gold.f --top {top}\n")
        handle.write(f"hierarchy -top {top}\n")
        handle.write("write_json -selected ports.json\n")
    subprocess.run(["yosys", "-q", "-l", "ports.log", "ports.ys"], cwd=work, check=True,
                   stdin=subprocess.DEVNULL, stdout=subprocess.DEVNULL, timeout=TIMEOUT)
    with open(os.path.join(work, "ports.json"), encoding="utf-8") as handle:
        module = json.load(handle)["modules"][top]
    return [(name, port["direction"], len(port["bits"])) for name, port in module["ports"].items()]


def power_on(top, ports):
    """Verilog of dm_eqy_top: the unit, reset in the first clock."""
    names = [name for name, _, _ in ports]
    if "clk_i" not in names or "rst_ni" not in names:
        raise RuntimeError(f"{top} has no clk_i or rst_ni port")
    lines = ["module dm_eqy_top ("]
    lines.append(",\n".join(f"  {direction} wire [{width - 1}:0] {name}" for name, direction, width in ports))
    lines.append(");")
    lines.append("  reg started_q = 1'b0;")
    lines.append("  always @(posedge clk_i) started_q <= 1'b1;")
    lines.append("  wire power_on_rst_n = rst_ni & started_q;")
    lines.append(f"  {top} u_dut (")
    connections = [f"    .{name}({'power_on_rst_n' if name == 'rst_ni' else name})" for name in names]
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def prove(row, build, jobs):
    config = os.path.join(HERE, f"{row['id']}.eqy")
    if not os.path.isfile(config):
        return False, f"{os.path.relpath(config)} does not exist"
    work = os.path.abspath(os.path.join(build, row["id"]))
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)

    # Clean and mutated copies of rtl/
    gold = os.path.join(work, "gold")
    gate = os.path.join(work, "gate")
    mutants.make_tree(gold)
    mutants.make_tree(gate)
    problem = mutants.apply(row, gate)
    if problem:
        return False, f"not applied, {problem}"
    with open(os.path.join(gold, row["file"]), encoding="utf-8") as handle:
        clean = handle.read()
    with open(os.path.join(gate, row["file"]), encoding="utf-8") as handle:
        if handle.read() == clean:
            return False, "the mutated file equals the clean one"

    with open(config, encoding="utf-8") as handle:
        tops = set(re.findall(r"--top\s+(\w+)", handle.read()))
    if len(tops) != 1:
        return False, f"{os.path.relpath(config)} must read gold and gate with one --top module"
    top = tops.pop()
    for name, tree in (("gold.f", gold), ("gate.f", gate)):
        with open(os.path.join(work, name), "w", encoding="utf-8") as handle:
            handle.write(source_list(tree, row["unit"]))
    try:
        ports = ports_of(work, top)
    except (subprocess.SubprocessError, OSError, KeyError, ValueError) as error:
        return False, f"could not read the ports of {top}: {error}"
    with open(os.path.join(work, "power_on.v"), "w", encoding="utf-8") as handle:
        handle.write(power_on(top, ports))

    words = ["eqy", "-f", "-j", str(jobs), "-d", "proof", config]
    with open(os.path.join(work, "eqy.log"), "w", encoding="utf-8") as log:
        try:
            result = subprocess.run(words, cwd=work, stdin=subprocess.DEVNULL, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            return False, f"eqy took over {TIMEOUT} s"
        except OSError as error:
            return False, f"eqy did not start: {error}"
    passed = os.path.isfile(os.path.join(work, "proof", "PASS"))
    if result.returncode != 0 or not passed:
        return False, f"not proved (eqy exit {result.returncode}, log {os.path.relpath(work)}/eqy.log)"
    note = f" [{row['note']}]" if row.get("note") else ""
    return True, f"proved equivalent{note}"


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--build", default="build/eqy")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("ids", nargs="+")
    args = parser.parse_args()
    if shutil.which("eqy") is None or shutil.which("yosys") is None:
        print("prove: eqy and yosys are needed")
        return 1
    rows = {row["id"]: row for row in mutants.read_table(TABLE)}
    failed = 0
    for name in args.ids:
        if name not in rows:
            print(f"{name}: no such row in {TABLE}")
            failed += 1
            continue
        ok, detail = prove(rows[name], args.build, args.jobs)
        print(f"{name}: {detail}")
        failed += 0 if ok else 1
    print(f"{len(args.ids) - failed} proved, {failed} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
