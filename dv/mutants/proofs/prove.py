#!/usr/bin/env python3
"""Prove mutant rows equivalent to the clean design, from reset.

Run from the repository root, for example
    dv/mutants/proofs/prove.py --build build/proofs M021

Each row is proved on one sequential miter of the clean rtl/ (gold) and a copy with the row
applied (gate), set up by dv/mutants/proofs/<ID>.miter. Both copies are wrapped in dm_miter_top, the
unit with its own ports whose reset is also held for the first clock by a flop with an initial
value. Registers without a reset start from the same arbitrary value in both copies. The RAM
wrappers are cut out, so both copies read the same data from them and must send them the same
writes and reads. Every output must match from the first clock after reset, and a row passes
only when ABC reports the two networks equivalent. A row whose .miter file names a lemma is
proved by that lemma on the clean copy instead (see dv/mutants/README).
"""

import argparse
import json
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "scripts"))
import filelist  # noqa: E402
import mutants  # noqa: E402

TABLE = "dv/mutants/mutants.tsv"
MACRO_LIST = "rtl/filelists/dm_sim_macros.f"
TIMEOUT = 900
ABC = "yosys-abc"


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


def overrides(setup):
    """read_slang options that set the top module's parameters named in the .miter file."""
    return "".join(f" -G {value}" for value in setup.get("parameter", []))


def ports_of(work, top, options=""):
    """Name, direction and width of every port of the top module."""
    script = os.path.join(work, "ports.ys")
    with open(script, "w", encoding="utf-8") as handle:
        handle.write(f"read_slang -DSYNTHESIS --ignore-initial -f gold.f --top {top}{options}\n")
        handle.write(f"hierarchy -top {top}\n")
        handle.write("write_json -selected ports.json\n")
    subprocess.run(["yosys", "-q", "-l", "ports.log", "ports.ys"], cwd=work, check=True,
                   stdin=subprocess.DEVNULL, stdout=subprocess.DEVNULL, timeout=TIMEOUT)
    with open(os.path.join(work, "ports.json"), encoding="utf-8") as handle:
        module = json.load(handle)["modules"][top]
    return [(name, port["direction"], len(port["bits"])) for name, port in module["ports"].items()]


def power_on(top, ports):
    """Verilog of dm_miter_top: the unit, reset in the first clock."""
    names = [name for name, _, _ in ports]
    if "clk_i" not in names or "rst_ni" not in names:
        raise RuntimeError(f"{top} has no clk_i or rst_ni port")
    lines = ["module dm_miter_top ("]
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


def read_setup(path):
    """Keywords of a .miter file: top, and optionally environment, lemma, induction, engine
    (dprove or pdr) and parameter NAME=VALUE lines."""
    setup = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words:
                if len(words) != 2 or \
                        words[0] not in ("top", "environment", "lemma", "induction", "parameter", "engine") or \
                        (words[0] == "parameter" and not re.fullmatch(r"\w+=\w+", words[1])) or \
                        (words[0] == "engine" and words[1] not in ("dprove", "pdr")):
                    raise ValueError(f"{os.path.relpath(path)}: cannot read '{line.strip()}'")
                if words[0] == "parameter":
                    setup.setdefault("parameter", []).append(words[1])
                else:
                    setup[words[0]] = words[1]
    if "induction" in setup and not (setup["induction"].isdigit() and int(setup["induction"]) > 0):
        raise ValueError(f"{os.path.relpath(path)}: the induction depth must be a positive number")
    if "top" not in setup:
        raise ValueError(f"{os.path.relpath(path)} names no top module")
    if "lemma" in setup and "environment" in setup:
        raise ValueError(f"{os.path.relpath(path)}: a lemma takes every input free, so it has no environment")
    if "induction" in setup and "lemma" not in setup:
        raise ValueError(f"{os.path.relpath(path)}: only a lemma is proved by induction")
    return setup


def environment_ports(path):
    """Port names of the environment module, in order."""
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    header = re.search(r"module\s+dm_miter_env\b.*?\((.*?)\);", text, re.S)
    if not header:
        raise ValueError(f"{os.path.relpath(path)} holds no module dm_miter_env")
    return re.findall(r"(\w+)\s*(?:,|$)", header.group(1), re.M)


def side_script(side, top, environment, options=""):
    """Yosys script that turns one copy into a flat module with its RAM wrappers cut out.

    Undriven bits, such as the words past the end of an array whose size is no power of two, are
    tied to zero, or each copy would read its own free value there.
    """
    extra = " env.sv --top dm_miter_env" if environment else ""
    return f"""read_slang -DSYNTHESIS --ignore-initial --keep-hierarchy -f {side}.f{extra} --top {top}{options}
read_verilog -sv power_on.v
blackbox dm_ram_*
hierarchy -top dm_miter_top
setattr -mod -unset keep_hierarchy
prep -top dm_miter_top
flatten
memory_map -formal
setundef -undriven -zero
expose -evert t:dm_ram_*
delete =A:blackbox
async2sync
dffunmap
opt_clean
rename dm_miter_top {side}
write_rtlil {side}_flat.il
"""


def share_initial_values(source, target):
    """Give every register without an initial value a module input that sets it in the first clock.

    The input is named after the register, so gold and gate share it in the miter and start
    equal. Returns the names of the inputs.
    """
    with open(source, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    initialised = set()
    for index, line in enumerate(lines):
        if re.match(r"\s*attribute \\init ", line):
            following = index + 1
            while re.match(r"\s*attribute ", lines[following]):
                following += 1
            initialised.add(lines[following].split()[-1])

    kept, registers, muxes = [], [], []
    index = 0
    while index < len(lines):
        if not re.match(r"\s*cell \$dff ", lines[index]):
            kept.append(lines[index])
            index += 1
            continue
        cell = []
        while not re.match(r"\s*end$", lines[index]):
            cell.append(lines[index])
            index += 1
        cell.append(lines[index])
        index += 1
        width = int(re.search(r"parameter \\WIDTH (\d+)", "\n".join(cell)).group(1))
        position = next(n for n, text in enumerate(cell) if re.match(r"\s*connect \\Q ", text))
        output = cell[position].split("connect \\Q ", 1)[1].strip()
        if output in initialised:
            kept.extend(cell)
            continue
        number = len(registers)
        state = f"$share_state${number}"
        port = "\\init:" + re.sub(r"\s+", "", output).lstrip("\\")
        cell[position] = f"    connect \\Q {state}"
        kept.extend(cell)
        registers.append((port, width, state))
        muxes.append(f"  cell $mux $share_mux${number}\n    parameter \\WIDTH {width}\n"
                     f"    connect \\A {state}\n    connect \\B {port}\n"
                     f"    connect \\S $share_first\n    connect \\Y {output}\n  end")

    text = "\n".join(kept)
    last_port = max(int(n) for n in re.findall(r"\b(?:input|output|inout) (\d+)", text))
    wires = [f"  wire width {width} input {last_port + 1 + n} {port}"
             for n, (port, width, _) in enumerate(registers)]
    # The stored copy starts at zero in both sides, so that ABC can pair it up from the first
    # clock, where the mux hides it anyway
    wires += [f"  attribute \\init {width}'{'0' * width}\n  wire width {width} {state}"
              for _, width, state in registers]
    wires.append("  wire $share_first")
    header = re.search(r"\nmodule \\(gold|gate)\n", text).end()
    text = text[:header] + "\n".join(wires) + "\n" + text[header:]
    muxes.insert(0, "  cell $initstate $share_initstate\n    connect \\Y $share_first\n  end")
    end = text.rfind("\nend")
    text = text[:end] + "\n" + "\n".join(muxes) + text[end:]
    with open(target, "w", encoding="utf-8") as handle:
        handle.write(text)
    return [port for port, _, _ in registers]


CHECK_CELLS = r"""
  wire $check_first
  wire $check_after
  wire $check_bad
  wire $check_good
  cell $initstate $check_initstate
    connect \Y $check_first
  end
  cell $not $check_after_reset
    parameter \A_SIGNED 0
    parameter \A_WIDTH 1
    parameter \Y_WIDTH 1
    connect \A $check_first
    connect \Y $check_after
  end
  cell $and $check_mismatch
    parameter \A_SIGNED 0
    parameter \B_SIGNED 0
    parameter \A_WIDTH 1
    parameter \B_WIDTH 1
    parameter \Y_WIDTH 1
    connect \A \trigger
    connect \B $check_after
    connect \Y $check_bad
  end
  cell $not $check_match
    parameter \A_SIGNED 0
    parameter \A_WIDTH 1
    parameter \Y_WIDTH 1
    connect \A $check_bad
    connect \Y $check_good
  end
  cell $assert $check_outputs
    connect \A $check_good
    connect \EN 1'1
  end"""


def add_check(source, target):
    """Assert the miter's trigger low after the reset clock, and drop it as an output."""
    with open(source, encoding="utf-8") as handle:
        text = handle.read()
    text, count = re.subn(r"(\n\s*wire\b[^\n]*?) output \d+ (\\trigger)\n", r"\1 \2\n", text)
    if count != 1:
        raise RuntimeError("the miter has no trigger output")
    end = text.rfind("\nend")
    with open(target, "w", encoding="utf-8") as handle:
        handle.write(text[:end] + CHECK_CELLS + text[end:])


MITER_SCRIPT = """read_rtlil gold_shared.il
read_rtlil gate_shared.il
miter -equiv -flatten gold gate miter
hierarchy -top miter
opt_clean
write_rtlil miter_raw.il
"""

AIGER_SCRIPT = """read_rtlil miter.il
hierarchy -top miter
setundef -undriven -anyseq
techmap
setundef -zero
opt_clean
dffunmap
aigmap
opt_clean
write_aiger -zinit miter.aig
"""


def yosys(work, name, script, deadline):
    with open(os.path.join(work, f"{name}.ys"), "w", encoding="utf-8") as handle:
        handle.write(script)
    return subprocess.Popen(["yosys", "-q", "-l", f"{name}.log", f"{name}.ys"], cwd=work,
                            stdin=subprocess.DEVNULL, stdout=subprocess.DEVNULL,
                            stderr=subprocess.DEVNULL), name, deadline


def finish(started):
    """Wait for yosys runs; the name of the first that failed or overran, or None."""
    failed = None
    for process, name, deadline in started:
        try:
            process.wait(timeout=max(1, deadline - time.monotonic()))
        except subprocess.TimeoutExpired:
            process.kill()
            process.wait()
            failed = failed or f"{name} (time-out)"
        if process.returncode != 0:
            failed = failed or name
    return failed


def lemma_top(top, ports):
    """SystemVerilog of dm_lemma_top: the clean unit with free inputs, reset in the first clock,
    beside the lemma's checker dm_lemma, which reaches into the unit as u_dut."""
    names = [name for name, _, _ in ports]
    if "clk_i" not in names or "rst_ni" not in names:
        raise RuntimeError(f"{top} has no clk_i or rst_ni port")
    # The unit's outputs stay inside, so that the lemma's assertions are the only outputs
    inputs = [(name, width) for name, direction, width in ports if direction == "input"]
    outputs = [(name, width) for name, direction, width in ports if direction != "input"]
    lines = ["module dm_lemma_top ("]
    lines.append(",\n".join(f"    input logic [{width - 1}:0] {name}" for name, width in inputs))
    lines.append(");")
    lines += [f"  logic [{width - 1}:0] {name};" for name, width in outputs]
    lines.append("  logic init_q = 1'b1;")
    lines.append("  logic rst_n;")
    lines.append("  always_ff @(posedge clk_i) init_q <= 1'b0;")
    lines.append("  assign rst_n = rst_ni && !init_q;")
    lines.append(f"  {top} u_dut (")
    lines.append(",\n".join(f"      .{name}({'rst_n' if name == 'rst_ni' else name})" for name in names))
    lines.append("  );")
    lines.append("  dm_lemma u_lemma (")
    lines.append("      .clk_i (clk_i),")
    lines.append("      .rst_ni(rst_n)")
    lines.append("  );")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


# The RAM wrappers are cut out, so every read returns a free value. Values left open by the
# design, such as words past the end of an array, are free as well.
LEMMA_SCRIPT = """read_slang -DSYNTHESIS -f gold.f lemma.sv lemma_top.sv --top dm_lemma_top --blackboxed-module dm_ram_1r1w --blackboxed-module dm_ram_sp
delete t:dm_ram_1r1w t:dm_ram_sp
hierarchy -top dm_lemma_top
proc
flatten
chformal -lower
async2sync
opt_clean
memory_map -formal
opt -fast
techmap
setundef -undriven -anyseq
setundef -anyseq
opt -fast
dffunmap
aigmap
opt_clean
write_aiger -zinit lemma.aig
"""


def lemma_commands(setup):
    """ABC commands for the lemma, and the patterns of the lines that must all appear.

    With an induction depth k, every assertion is checked from reset over 2k clocks, and then
    all of them together are shown to hold in any clock that follows k clocks in which they held.
    Without one, PDR looks for an inductive invariant itself.
    """
    if "induction" in setup:
        depth = int(setup["induction"])
        commands = f"read_aiger lemma.aig; print_stats; orpos; bmc3 -F {2 * depth}; ind -F {depth}"
        return commands, [rf"^No output asserted in {2 * depth} frames\.", r"^Networks are equivalent\."]
    commands = "read_aiger lemma.aig; print_stats; &get -n; &scl; &scorr; &put; print_stats; pdr -v"
    return commands, [r"^Property proved\."]


def prove_lemma(row, work, setup):
    """Prove the lemma's assertions on the clean unit, from reset and for every input."""
    deadline = time.monotonic() + TIMEOUT
    top = setup["top"]
    try:
        ports = ports_of(work, top)
        with open(os.path.join(work, "lemma_top.sv"), "w", encoding="utf-8") as handle:
            handle.write(lemma_top(top, ports))
        shutil.copy(os.path.join(HERE, setup["lemma"]), os.path.join(work, "lemma.sv"))
    except (subprocess.SubprocessError, OSError, KeyError, ValueError, RuntimeError) as error:
        return False, f"could not set up the lemma: {error}"
    failed = finish([yosys(work, "lemma", LEMMA_SCRIPT, deadline)])
    if failed:
        return False, f"yosys failed on {failed} (log {os.path.relpath(work)}/lemma.log)"

    commands, wanted = lemma_commands(setup)
    with open(os.path.join(work, "abc.log"), "w", encoding="utf-8") as log:
        try:
            result = subprocess.run([ABC, "-c", commands], cwd=work, stdin=subprocess.DEVNULL,
                                    stdout=log, stderr=subprocess.STDOUT,
                                    timeout=max(1, deadline - time.monotonic()))
        except subprocess.TimeoutExpired:
            return False, f"no result within {TIMEOUT} s (log {os.path.relpath(work)}/abc.log)"
        except OSError as error:
            return False, f"{ABC} did not start: {error}"
    with open(os.path.join(work, "abc.log"), encoding="utf-8") as handle:
        output = handle.read()
    # An assertion that synthesis found constant leaves no output, and proves nothing
    outputs = re.search(r"i/o\s*=\s*\d+/\s*(\d+)", output)
    if not outputs or int(outputs.group(1)) == 0:
        return False, f"the lemma has no assertion left (log {os.path.relpath(work)}/abc.log)"
    proved = all(re.search(pattern, output, re.M) for pattern in wanted)
    refuted = re.search(r"UNDECIDED|asserted in frame|failed|not equivalent|error", output, re.I)
    if result.returncode != 0 or not proved or refuted:
        return False, f"lemma not proved (log {os.path.relpath(work)}/abc.log)"
    method = f"{setup['induction']}-step induction" if "induction" in setup else "PDR"
    note = f" [{row['note']}]" if row.get("note") else ""
    return True, f"proved equivalent by its lemma ({setup['lemma']}, {method}){note}"


def prove_miter(row, work, config, jobs):
    deadline = time.monotonic() + TIMEOUT
    try:
        setup = read_setup(config)
        top = setup["top"]
        ports = ports_of(work, top, overrides(setup))
    except (subprocess.SubprocessError, OSError, KeyError, ValueError, RuntimeError) as error:
        return False, f"could not set up the miter: {error}"

    wrapper = power_on(top, ports)
    environment = setup.get("environment")
    if environment:
        source = os.path.join(HERE, environment)
        try:
            wanted = environment_ports(source)
        except (OSError, ValueError) as error:
            return False, f"could not read the environment: {error}"
        names = [name for name, _, _ in ports]
        missing = [name for name in wanted if name not in names]
        if missing:
            return False, f"the environment has ports the unit lacks: {' '.join(missing)}"
        shutil.copy(source, os.path.join(work, "env.sv"))
        connections = ",\n".join(f"    .{name}({'power_on_rst_n' if name == 'rst_ni' else name})"
                                 for name in wanted)
        wrapper = wrapper.replace("endmodule", f"  dm_miter_env u_env (\n{connections}\n  );\nendmodule")
    with open(os.path.join(work, "power_on.v"), "w", encoding="utf-8") as handle:
        handle.write(wrapper)

    # Both copies flat, then one miter
    started = []
    for side in ("gold", "gate"):
        started.append(yosys(work, side, side_script(side, top, environment, overrides(setup)),
                             deadline))
        if jobs < 2:
            failed = finish(started[-1:])
            if failed:
                break
    failed = finish(started)
    if failed:
        return False, f"yosys failed on {failed} (log {os.path.relpath(work)}/{failed.split()[0]}.log)"
    try:
        shared = [share_initial_values(os.path.join(work, f"{side}_flat.il"),
                                       os.path.join(work, f"{side}_shared.il")) for side in ("gold", "gate")]
    except (OSError, StopIteration, AttributeError, ValueError) as error:
        return False, f"could not read the flat copies: {error!r}"
    if shared[0] != shared[1]:
        return False, "gold and gate have different registers, so the miter cannot pair them"
    failed = finish([yosys(work, "miter", MITER_SCRIPT, deadline)])
    if failed:
        return False, f"yosys failed on {failed} (log {os.path.relpath(work)}/miter.log)"
    try:
        add_check(os.path.join(work, "miter_raw.il"), os.path.join(work, "miter.il"))
    except (OSError, RuntimeError) as error:
        return False, f"could not add the output check: {error}"
    failed = finish([yosys(work, "aiger", AIGER_SCRIPT, deadline)])
    if failed:
        return False, f"yosys failed on {failed} (log {os.path.relpath(work)}/aiger.log)"

    # Assumptions reach ABC as constraint outputs, which fold turns into the property. The pdr
    # engine pairs registers with scorr and hands the rest to PDR alone, whose invariant ABC checks.
    if setup.get("engine", "dprove") == "pdr":
        seconds = max(1, int(deadline - time.monotonic()) - 10)
        commands = f"read_aiger miter.aig; print_stats; fold; scorr; print_stats; pdr -v -T {seconds}"
        verdicts = (r"^Property proved\.", r"^Verification of invariant with \d+ clauses was successful")
    else:
        commands = "read_aiger miter.aig; print_stats; fold; print_stats; dprove -v"
        verdicts = (r"^Networks are equivalent\.",)
    with open(os.path.join(work, "abc.log"), "w", encoding="utf-8") as log:
        try:
            result = subprocess.run([ABC, "-c", commands], cwd=work, stdin=subprocess.DEVNULL,
                                    stdout=log, stderr=subprocess.STDOUT,
                                    timeout=max(1, deadline - time.monotonic()))
        except subprocess.TimeoutExpired:
            return False, f"no result within {TIMEOUT} s (log {os.path.relpath(work)}/abc.log)"
        except OSError as error:
            return False, f"{ABC} did not start: {error}"
    with open(os.path.join(work, "abc.log"), encoding="utf-8") as handle:
        output = handle.read()
    proved = all(re.search(verdict, output, re.M) for verdict in verdicts)
    # dprove has printed "equivalent" after a PDR run whose invariant failed its check
    refuted = re.search(r"not equivalent|UNDECIDED|asserted in frame|has failed", output, re.I)
    if result.returncode != 0 or not proved or refuted:
        return False, f"not proved (log {os.path.relpath(work)}/abc.log)"
    note = f" [{row['note']}]" if row.get("note") else ""
    return True, f"proved equivalent, {len(shared[0])} registers started equal{note}"


def prove(row, build, jobs):
    config = os.path.join(HERE, f"{row['id']}.miter")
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
    for name, tree in (("gold.f", gold), ("gate.f", gate)):
        with open(os.path.join(work, name), "w", encoding="utf-8") as handle:
            handle.write(source_list(tree, row["unit"]))
    try:
        setup = read_setup(config)
    except (OSError, ValueError) as error:
        return False, f"could not set up the proof: {error}"
    if "lemma" in setup:
        return prove_lemma(row, work, setup)
    return prove_miter(row, work, config, jobs)


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--build", default="build/proofs")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("ids", nargs="+")
    args = parser.parse_args()
    missing = [tool for tool in ("yosys", ABC) if shutil.which(tool) is None]
    if missing:
        print(f"prove: {' and '.join(missing)} not found")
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
