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
only when ABC reports the two networks equivalent.

A row whose .miter file names a lemma is proved in two steps instead (see dv/mutants/README).
The lemma is proved on the clean copy from reset. Then one clock of both copies from one shared
state must give the same outputs and next states wherever the lemma holds. The same check
without the lemma must find a difference, and some state must meet the check's assumptions.
The row passes only when every one of these results comes out so.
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
    (dprove or pdr) and parameter NAME=VALUE lines.

    A lemma's row can also name registers that may differ between the copies, each with the
    register that must be set whenever they are equal (equal_when REGISTER GUARD).
    """
    setup = {"equal_when": []}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words and words[0] == "equal_when" and len(words) == 3:
                setup["equal_when"].append((words[1], words[2]))
            elif words:
                if len(words) != 2 or \
                        words[0] not in ("top", "environment", "lemma", "induction", "parameter", "engine") or \
                        (words[0] == "parameter" and not re.fullmatch(r"\w+=\w+", words[1])) or \
                        (words[0] == "engine" and words[1] not in ("dprove", "pdr")):
                    raise ValueError(f"{os.path.relpath(path)}: cannot read '{line.strip()}'")
                if words[0] == "parameter":
                    setup.setdefault("parameter", []).append(words[1])
                else:
                    setup[words[0]] = words[1]
    if setup["equal_when"] and "lemma" not in setup:
        raise ValueError(f"{os.path.relpath(path)}: only a lemma's step check takes equal_when")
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


def run_abc(work, commands, log_name, deadline):
    """Run ABC with its output in log_name: (return code, output), with a code of None on a
    time-out. OSError reaches the caller when ABC does not start."""
    path = os.path.join(work, log_name)
    with open(path, "w", encoding="utf-8") as log:
        try:
            result = subprocess.run([ABC, "-c", commands], cwd=work, stdin=subprocess.DEVNULL,
                                    stdout=log, stderr=subprocess.STDOUT,
                                    timeout=max(1, deadline - time.monotonic()))
        except subprocess.TimeoutExpired:
            return None, ""
    with open(path, encoding="utf-8") as handle:
        return result.returncode, handle.read()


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
    try:
        code, output = run_abc(work, commands, "abc.log", deadline)
    except OSError as error:
        return False, f"{ABC} did not start: {error}"
    if code is None:
        return False, f"no result within {TIMEOUT} s (log {os.path.relpath(work)}/abc.log)"
    # An assertion that synthesis found constant leaves no output, and proves nothing
    outputs = re.search(r"i/o\s*=\s*\d+/\s*(\d+)", output)
    if not outputs or int(outputs.group(1)) == 0:
        return False, f"the lemma has no assertion left (log {os.path.relpath(work)}/abc.log)"
    proved = all(re.search(pattern, output, re.M) for pattern in wanted)
    refuted = re.search(r"UNDECIDED|asserted in frame|failed|not equivalent|error", output, re.I)
    if code != 0 or not proved or refuted:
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
    try:
        code, output = run_abc(work, commands, "abc.log", deadline)
    except OSError as error:
        return False, f"{ABC} did not start: {error}"
    if code is None:
        return False, f"no result within {TIMEOUT} s (log {os.path.relpath(work)}/abc.log)"
    proved = all(re.search(verdict, output, re.M) for verdict in verdicts)
    # dprove has printed "equivalent" after a PDR run whose invariant failed its check
    refuted = re.search(r"not equivalent|UNDECIDED|asserted in frame|has failed", output, re.I)
    if code != 0 or not proved or refuted:
        return False, f"not proved (log {os.path.relpath(work)}/abc.log)"
    note = f" [{row['note']}]" if row.get("note") else ""
    return True, f"proved equivalent, {len(shared[0])} registers started equal{note}"


def step_top(top, ports):
    """SystemVerilog of dm_step_top: the unit with its own ports beside the lemma's checker."""
    names = [name for name, _, _ in ports]
    if "clk_i" not in names or "rst_ni" not in names:
        raise RuntimeError(f"{top} has no clk_i or rst_ni port")
    lines = ["module dm_step_top ("]
    lines.append(",\n".join(f"    {direction} logic [{width - 1}:0] {name}" for name, direction, width in ports))
    lines.append(");")
    lines.append(f"  {top} u_dut (")
    lines.append(",\n".join(f"      .{name}({name})" for name in names))
    lines.append("  );")
    lines.append("  dm_lemma u_lemma (")
    lines.append("      .clk_i (clk_i),")
    lines.append("      .rst_ni(rst_ni)")
    lines.append("  );")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def step_script(side):
    """Yosys script for one copy of the step check: flat, with the RAM wrappers cut out.

    As in the miter, undriven bits and undefined values are tied to zero, or each copy would
    pick its own. The clean copy keeps only the lemma's assertions, and the mutated copy drops
    them all after the last clean-up, so that it keeps the checker's registers.
    """
    keep = "chformal -remove" if side == "gate" else "chformal -remove a:src=lemma.sv* %n"
    return f"""read_slang -DSYNTHESIS --ignore-initial -f {side}.f lemma.sv step_top.sv --top dm_step_top --blackboxed-module dm_ram_1r1w --blackboxed-module dm_ram_sp
hierarchy -top dm_step_top
proc
flatten
memory_map -formal
opt_clean
expose -evert t:dm_ram_1r1w t:dm_ram_sp
delete t:dm_ram_1r1w t:dm_ram_sp
delete =A:blackbox
hierarchy -top dm_step_top
setundef -undriven -zero
chformal -lower
async2sync
dffunmap
setundef -zero
opt_clean
{keep}
rename dm_step_top {side}
write_rtlil step_{side}_flat.il
"""


def register_name(cell):
    """Stable name of a register cell, the same in both copies."""
    if cell.startswith("$driver$"):
        return cell[len("$driver$"):]
    word = re.fullmatch(r"\$memory\\(.*)\$\d+", cell)
    if word:
        return word.group(1)
    raise ValueError(f"cannot name the register {cell}")


def cut_registers(source, target):
    """Turn every register into an input with its current value and an output with its next.

    The input of register R is named state:R and the output next:R, so that the two copies
    share their state by name. The condition and enable of each assertion become outputs
    (lemma:N:A, lemma:N:EN). Returns the module's ports as (name, direction, width) and the
    number of assertions.
    """
    with open(source, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    kept, added, connections = [], [], []
    assertions = 0
    index = 0
    while index < len(lines):
        match = re.match(r"\s*cell (\$dff|\$assert|\$assume|\$\w+ff\w*|\$dlatch\w*) (\S+)$", lines[index])
        if not match:
            kept.append(lines[index])
            index += 1
            continue
        cell = []
        while not re.match(r"\s*end$", lines[index]):
            cell.append(lines[index])
            index += 1
        cell.append(lines[index])
        index += 1
        kind, name = match.groups()
        if kind in ("$assert", "$assume"):
            while kept and re.match(r"\s*attribute ", kept[-1]):
                kept.pop()
            text = "\n".join(cell)
            for port in ("A", "EN"):
                added.append((f"\\lemma:{assertions}:{port}", "output", 1))
                signal = re.search(rf"connect \\{port} (.+)", text).group(1).strip()
                connections.append(f"  connect \\lemma:{assertions}:{port} {signal}")
            assertions += 1
            continue
        if kind != "$dff":
            raise ValueError(f"register {name} is a {kind}, which the step check does not model")
        while kept and re.match(r"\s*attribute ", kept[-1]):
            kept.pop()
        text = "\n".join(cell)
        width = int(re.search(r"parameter \\WIDTH (\d+)", text).group(1))
        data = re.search(r"connect \\D (.+)", text).group(1).strip()
        value = re.search(r"connect \\Q (.+)", text).group(1).strip()
        register = register_name(name)
        added.append((f"\\state:{register}", "input", width))
        added.append((f"\\next:{register}", "output", width))
        connections.append(f"  connect {value} \\state:{register}")
        connections.append(f"  connect \\next:{register} {data}")
    text = "\n".join(kept)
    if len({name for name, _, _ in added}) != len(added):
        raise ValueError("two registers have the same name")
    last_port = max(int(n) for n in re.findall(r"\b(?:input|output|inout) (\d+)", text))
    wires = [f"  wire width {width} {direction} {last_port + 1 + n} {name}"
             for n, (name, direction, width) in enumerate(added)]
    header = re.search(r"\nmodule \\(gold|gate)\n", text).end()
    text = text[:header] + "\n".join(wires) + "\n" + text[header:]
    end = text.rfind("\nend")
    text = text[:end] + "\n" + "\n".join(connections) + text[end:]
    with open(target, "w", encoding="utf-8") as handle:
        handle.write(text)
    module = text[header:]
    if re.search(r"^\s*wire (?:[^\n]* )?(?:input|output|inout) \d+ \$", module, re.M):
        raise ValueError("a port has no public name, so the copies cannot share it")
    ports = [(name, direction, int(width or 1)) for width, direction, name in
             re.findall(r"^\s*wire (?:width (\d+) )?(?:(?:upto|signed|offset -?\d+) )*(input|output|inout) \d+ (\S+)$",
                        module, re.M)]
    return ports, assertions


def rtlil_cell(kind, name, parameters, connections):
    lines = [f"  cell {kind} {name}"]
    lines += [f"    parameter \\{key} {value}" for key, value in parameters]
    lines += [f"    connect \\{key} {value}" for key, value in connections]
    lines.append("  end")
    return lines


def step_check(ports, unequal, assertions, variant):
    """RTLIL of dm_step_check: both copies on one shared state and the same inputs. Its one
    output, bad, is set when the assumptions hold and an output or a next state differs.

    The assumptions are the clean copy's lemma assertions, except in the variant without the
    lemma, and for each register in unequal, which has a state of its own in each copy, that
    it is equal while its guard register is set. Its next state must then be equal when the
    guard's next state is set. In the variant that only checks the assumptions, bad is set
    whenever they all hold.
    """
    widths = {name: width for name, _, width in ports}
    lines = ["module \\dm_step_check"]
    number = 0
    for name, direction, width in ports:
        if direction == "input":
            number += 1
            lines.append(f"  wire width {width} input {number} {name}")
    for register in unequal:
        width = widths.get(f"\\state:{register}")
        if width is None:
            raise ValueError(f"no register {register} in the step check")
        number += 1
        lines.append(f"  wire width {width} input {number} \\gate:state:{register}")
    lines.append(f"  wire output {number + 1} \\bad")
    for name, direction, width in ports:
        if direction == "output":
            lines.append(f"  wire width {width} \\gold:{name[1:]}")
            if not name.startswith("\\lemma:"):
                lines.append(f"  wire width {width} \\gate:{name[1:]}")
    for side in ("gold", "gate"):
        connections = []
        for name, direction, _ in ports:
            if direction == "output":
                if side == "gold" or not name.startswith("\\lemma:"):
                    connections.append((name[1:], f"\\{side}:{name[1:]}"))
            elif side == "gate" and name.startswith("\\state:") and name[7:] in unequal:
                connections.append((name[1:], f"\\gate:{name[1:]}"))
            else:
                connections.append((name[1:], name))
        lines += rtlil_cell(f"\\{side}", f"\\u_{side}", [], connections)

    count = 0

    def cell(kind, inputs, width=1):
        nonlocal count
        count += 1
        output = f"$check:{kind[1:]}{count}"
        lines.append(f"  wire {output}")
        if kind == "$not":
            parameters = [("A_SIGNED", 0), ("A_WIDTH", 1), ("Y_WIDTH", 1)]
            connections = [("A", inputs[0]), ("Y", output)]
        elif kind == "$reduce_and":
            parameters = [("A_SIGNED", 0), ("A_WIDTH", len(inputs)), ("Y_WIDTH", 1)]
            connections = [("A", "{ " + " ".join(reversed(inputs)) + " }"), ("Y", output)]
        else:
            parameters = [("A_SIGNED", 0), ("B_SIGNED", 0), ("A_WIDTH", width), ("B_WIDTH", width), ("Y_WIDTH", 1)]
            connections = [("A", inputs[0]), ("B", inputs[1]), ("Y", output)]
        lines.extend(rtlil_cell(kind, f"$check:cell{count}", parameters, connections))
        return output

    def implies(guard, claim):
        return cell("$or", [cell("$not", [guard]), claim])

    same, assumed = [], []
    for name, direction, width in ports:
        if direction != "output" or name.startswith("\\lemma:"):
            continue
        if name.startswith("\\next:") and name[6:] in unequal:
            continue
        same.append(cell("$eq", [f"\\gold:{name[1:]}", f"\\gate:{name[1:]}"], width))
    for register, guard in unequal.items():
        for name in (f"state:{register}", f"next:{register}", f"state:{guard}", f"next:{guard}"):
            if f"\\{name}" not in widths:
                raise ValueError(f"no register {name.split(':', 1)[1]} in the step check")
        if widths[f"\\state:{guard}"] != 1:
            raise ValueError(f"the guard {guard} is wider than one bit")
        width = widths[f"\\state:{register}"]
        now = cell("$eq", [f"\\state:{register}", f"\\gate:state:{register}"], width)
        after = cell("$eq", [f"\\gold:next:{register}", f"\\gate:next:{register}"], width)
        assumed.append(implies(f"\\state:{guard}", now))
        same.append(implies(f"\\gold:next:{guard}", after))
    if variant != "free":
        assumed += [implies(f"\\gold:lemma:{n}:EN", f"\\gold:lemma:{n}:A") for n in range(assertions)]
    if variant != "assumed":
        assumed.append(cell("$not", [cell("$reduce_and", same)]))
    lines.append(f"  connect \\bad {cell('$reduce_and', assumed)}")
    lines.append("end")
    return "\n".join(lines) + "\n"


# The copies share every input, so ABC's sweeping folds all but the fault's cone together
STEP_CHECK_SCRIPT = """read_rtlil step_gold_cut.il
read_rtlil step_gate_cut.il
read_rtlil {check}.il
hierarchy -top dm_step_check
flatten
opt -fast
techmap
setundef -zero
opt -fast
aigmap
opt_clean
select -assert-count 0 t:$dff t:$assert t:$assume
write_aiger {check}.aig
"""


def prove_step(work, setup, jobs):
    """One clock of the clean and the mutated unit from one shared state: every output and
    every next state must match whenever the lemma holds in that state. ABC's iprove answers
    UNSATISFIABLE when bad can never be set. The check is run again without the lemma, where it
    must find a difference, or it would not see the fault, and some state must meet its
    assumptions, or it would hold for no state at all. Returns whether it passed and a few
    words on the result.
    """
    deadline = time.monotonic() + TIMEOUT
    try:
        ports = ports_of(work, setup["top"])
        with open(os.path.join(work, "step_top.sv"), "w", encoding="utf-8") as handle:
            handle.write(step_top(setup["top"], ports))
    except (subprocess.SubprocessError, OSError, KeyError, ValueError, RuntimeError) as error:
        return False, f"could not set up the step check: {error}"
    started = []
    for side in ("gold", "gate"):
        started.append(yosys(work, f"step_{side}", step_script(side), deadline))
        if jobs < 2 and finish(started[-1:]):
            break
    failed = finish(started)
    if failed:
        return False, f"yosys failed on {failed} (log {os.path.relpath(work)}/{failed.split()[0]}.log)"

    try:
        gold, assertions = cut_registers(os.path.join(work, "step_gold_flat.il"),
                                         os.path.join(work, "step_gold_cut.il"))
        gate, unexpected = cut_registers(os.path.join(work, "step_gate_flat.il"),
                                         os.path.join(work, "step_gate_cut.il"))
        if sorted(port for port in gold if not port[0].startswith("\\lemma:")) != sorted(gate):
            return False, "the two copies have different ports or registers in the step check"
        if assertions == 0:
            return False, "the step check holds none of the lemma's assertions"
        if unexpected != 0:
            return False, "the mutated copy kept assertions in the step check"
        unequal = dict(setup["equal_when"])
        for variant in ("", "free", "assumed"):
            name = f"step_{variant}".rstrip("_")
            with open(os.path.join(work, f"{name}.il"), "w", encoding="utf-8") as handle:
                handle.write(step_check(gold, unequal, assertions, variant))
    except (OSError, ValueError, AttributeError) as error:
        return False, f"could not build the step check: {error}"

    results = {}
    log = f"log {os.path.relpath(work)}"
    for name in ("step", "step_free", "step_assumed"):
        failed = finish([yosys(work, f"{name}_aiger", STEP_CHECK_SCRIPT.format(check=name), deadline)])
        if failed:
            return False, f"yosys failed on {failed} ({log}/{failed.split()[0]}.log)"
        try:
            code, text = run_abc(work, f"read_aiger {name}.aig; print_stats; iprove -v", f"{name}_abc.log",
                                 deadline)
        except OSError as error:
            return False, f"{ABC} did not start: {error}"
        if code is None:
            return False, f"{name.replace('_', ' ')} gave no result within {TIMEOUT} s ({log}/{name}_abc.log)"
        outputs = re.search(r"i/o\s*=\s*\d+/\s*(\d+)", text)
        if code != 0 or not outputs or int(outputs.group(1)) != 1:
            results[name] = "undecided"
        elif re.search(r"^UNSATISFIABLE\b", text, re.M) and not re.search(r"UNDECIDED|^SATISFIABLE", text, re.M):
            results[name] = "proved"
        elif re.search(r"^SATISFIABLE\b", text, re.M) and not re.search(r"UNDECIDED|^UNSATISFIABLE", text, re.M):
            results[name] = "refuted"
        else:
            results[name] = "undecided"
    if results["step"] != "proved":
        return False, f"step check {results['step']} ({log}/step_abc.log)"
    if results["step_free"] != "refuted":
        return False, (f"without the lemma the step check is {results['step_free']}, where it must find a "
                       f"difference ({log}/step_free_abc.log)")
    if results["step_assumed"] != "refuted":
        return False, f"no state meets the step check's assumptions ({log}/step_assumed_abc.log)"
    registers = sum(1 for name, _, _ in gold if name.startswith("\\state:"))
    return True, f"{registers} registers paired, and without the lemma it finds a difference"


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
        proved, detail = prove_lemma(row, work, setup)
        if not proved:
            return proved, detail
        stepped, step_detail = prove_step(work, setup, jobs)
        if not stepped:
            return False, f"lemma proved, but {step_detail}"
        return True, f"{detail}, step check proved ({step_detail})"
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
