#!/usr/bin/env python3
"""Write plain simulation models of standard cells from their Liberty functions.

Each cell becomes a module with one assign per output, or one always block for a flip-flop or
latch, in place of the kit's models with their primitives, timing checks and path delays, so a
cycle-based simulator builds a large netlist in less memory. The testbench that --compare writes
runs every model beside the kit's model of the same cell.
"""

import argparse
import gzip
import re


# Liberty reading

LIBERTY_TOKEN = re.compile(
    r"""(?P<space>(?:\s|\\\n)+)
      | (?P<comment>/\*.*?\*/|//[^\n]*)
      | (?P<group>[A-Za-z_][\w.]*)\s*\((?P<group_args>[^()]*)\)\s*\{
      | (?P<complex>[A-Za-z_]\w*)\s*\((?:[^()"]|"[^"]*")*\)\s*;?
      | (?P<simple>[A-Za-z_]\w*)\s*:\s*(?P<value>"[^"]*"|[^;\n]*);?
      | (?P<close>\})
    """,
    re.VERBOSE | re.DOTALL,
)

KEPT_GROUPS = {"cell", "pin", "ff", "latch"}


class Cell:
    def __init__(self, name):
        self.name = name
        self.pins = {}
        self.state = None

    def inputs(self):
        return [pin for pin, attrs in self.pins.items() if attrs.get("direction") == "input"]

    def outputs(self):
        return [pin for pin, attrs in self.pins.items() if attrs.get("direction") == "output"]


def read_liberty(path, cells):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        text = handle.read()

    stack = []
    cell = None
    position = 0
    while position < len(text):
        match = LIBERTY_TOKEN.match(text, position)
        if not match:
            line = text.count("\n", 0, position) + 1
            raise SystemExit(f"{path}:{line}: unparsed Liberty text: {text[position:position + 60]!r}")
        position = match.end()
        if match.group("group"):
            name = match.group("group")
            args = [arg.strip().strip('"') for arg in match.group("group_args").split(",")]
            entry = {"kind": name, "args": args, "attrs": {}}
            stack.append(entry)
            if name == "cell" and len(stack) == 2:
                cell = Cell(args[0])
                cells[cell.name] = cell
        elif match.group("close"):
            if not stack:
                raise SystemExit(f"{path}: unbalanced braces")
            entry = stack.pop()
            if cell is not None and len(stack) == 2 and entry["kind"] == "pin":
                for pin in entry["args"]:
                    cell.pins[pin] = entry["attrs"]
            elif cell is not None and len(stack) == 2 and entry["kind"] in ("ff", "latch"):
                cell.state = entry
            elif entry["kind"] == "cell" and len(stack) == 1:
                cell = None
        elif match.group("simple"):
            if stack and stack[-1]["kind"] in KEPT_GROUPS:
                stack[-1]["attrs"][match.group("simple")] = match.group("value").strip().strip('"')
    if stack:
        raise SystemExit(f"{path}: unbalanced braces at the end")


# Liberty functions

FUNCTION_TOKEN = re.compile(r"\s*(?:([A-Za-z_][\w\[\]]*)|([01])|(.))")


def parse_function(text, names):
    """Parse a Liberty function into a tree of ('not', x), ('and'|'or'|'xor', a, b), pins and 0/1."""
    tokens = []
    for name, constant, symbol in FUNCTION_TOKEN.findall(text.strip()):
        if name:
            tokens.append(("name", name))
        elif constant:
            tokens.append(("const", constant))
        elif symbol.strip():
            tokens.append(("op", symbol))
    position = 0

    def peek():
        return tokens[position] if position < len(tokens) else ("end", "")

    def take():
        nonlocal position
        token = peek()
        position += 1
        return token

    def primary():
        kind, value = take()
        if kind == "op" and value == "!":
            node = ("not", primary())
        elif kind == "op" and value == "(":
            node = either()
            if take() != ("op", ")"):
                raise ValueError(f"unbalanced parentheses in {text!r}")
        elif kind == "name":
            if value not in names:
                raise ValueError(f"unknown name {value} in {text!r}")
            node = value
        elif kind == "const":
            node = value
        else:
            raise ValueError(f"unexpected {value!r} in {text!r}")
        while peek() == ("op", "'"):
            take()
            node = ("not", node)
        return node

    def exclusive():
        node = primary()
        while peek() == ("op", "^"):
            take()
            node = ("xor", node, primary())
        return node

    def product():
        node = exclusive()
        while True:
            kind, value = peek()
            if kind == "op" and value in "&*":
                take()
                node = ("and", node, exclusive())
            elif kind in ("name", "const") or (kind == "op" and value in "!("):
                node = ("and", node, exclusive())
            else:
                return node

    def either():
        node = product()
        while peek()[0] == "op" and peek()[1] in "|+":
            take()
            node = ("or", node, product())
        return node

    tree = either()
    if position != len(tokens):
        raise ValueError(f"trailing text in {text!r}")
    return tree


def render(tree, values):
    if isinstance(tree, str):
        if tree in ("0", "1"):
            return "1'b" + tree
        return values[tree]
    if tree[0] == "not":
        return "~" + render(tree[1], values)
    operator = {"and": " & ", "or": " | ", "xor": " ^ "}[tree[0]]
    return "(" + render(tree[1], values) + operator + render(tree[2], values) + ")"


def edge_of(tree, values, helper):
    """An event control for a clock or an asynchronous control that is active high."""
    if isinstance(tree, str) and tree not in ("0", "1"):
        return "posedge " + values[tree]
    if isinstance(tree, tuple) and tree[0] == "not" and isinstance(tree[1], str):
        return "negedge " + values[tree[1]]
    return "posedge " + helper(render(tree, values))


# Cell templates

def evaluate(tree, values):
    if isinstance(tree, str):
        return int(tree) if tree in ("0", "1") else values[tree]
    if tree[0] == "not":
        return 1 - evaluate(tree[1], values)
    left = evaluate(tree[1], values)
    right = evaluate(tree[2], values)
    return {"and": left & right, "or": left | right, "xor": left ^ right}[tree[0]]


def expression(tree, inputs):
    """The output function over the input pins, with a parity function as an XOR chain."""
    if len(inputs) >= 2:
        table = []
        for row in range(1 << len(inputs)):
            values = {pin: (row >> index) & 1 for index, pin in enumerate(inputs)}
            table.append(evaluate(tree, values) ^ (bin(row).count("1") & 1))
        chain = "(" + " ^ ".join(inputs) + ")"
        if not any(table):
            return chain
        if all(table):
            return "~" + chain
    return render(tree, {pin: pin for pin in inputs})


def write_model(cell, out, suffix=""):
    outputs = cell.outputs()
    inputs = cell.inputs()
    names = cell.state["args"] if cell.state else []
    known = set(inputs) | {name for name in names if name}
    functions = {pin: parse_function(cell.pins[pin]["function"], known) for pin in outputs}
    state = next((pin for pin in outputs if cell.state and functions[pin] == names[0]), None)

    out.write(f"module {cell.name}{suffix} ({', '.join(outputs + inputs)});\n")
    for pin in outputs:
        out.write(f"  output {'reg' if pin == state else 'wire'} {pin};\n")
    for pin in inputs:
        out.write(f"  input {pin};\n")
    if cell.state is None:
        for pin in outputs:
            out.write(f"  assign {pin} = {expression(functions[pin], inputs)};\n")
        out.write("endmodule\n\n")
        return

    def helper(text):
        out.write(f"  wire {names[0]}_event = {text};\n")
        return f"{names[0]}_event"

    values = {pin: pin for pin in inputs}
    attrs = cell.state["attrs"]
    if state is None:
        state = names[0]
        out.write(f"  reg {state};\n")

    # Asynchronous controls in the order that the state takes them. Where clear and preset are
    # both active, clear_preset_var1 gives the state, but the release of one of them while the
    # other stays active is no event here. The netlists tie one of the two inactive.
    levels = {"L": "1'b0", "H": "1'b1"}
    clear = parse_function(attrs["clear"], set(inputs)) if "clear" in attrs else None
    preset = parse_function(attrs["preset"], set(inputs)) if "preset" in attrs else None
    both = None
    controls = []
    if clear is not None and preset is not None:
        both = f"{render(clear, values)} & {render(preset, values)}"
        controls.append((both, levels[attrs.get("clear_preset_var1", "L")]))
    if clear is not None:
        controls.append((render(clear, values), "1'b0"))
    if preset is not None:
        controls.append((render(preset, values), "1'b1"))

    if cell.state["kind"] == "ff":
        events = [edge_of(parse_function(attrs["clocked_on"], set(inputs)), values, helper)]
        events += [edge_of(tree, values, helper) for tree in (clear, preset) if tree is not None]
        data = render(parse_function(attrs["next_state"], set(inputs)), values)
        branches = [f"if ({condition}) {state} <= {value};" for condition, value in controls]
        branches.append(f"{state} <= {data};")
        out.write(f"  always @({' or '.join(events)})\n")
    else:
        enable = render(parse_function(attrs["enable"], set(inputs)), values)
        controls.append((enable, render(parse_function(attrs["data_in"], set(inputs)), values)))
        branches = [f"if ({condition}) {state} <= {value};" for condition, value in controls]
        out.write("  always @*\n")
    out.write("    " + "\n    else ".join(branches) + "\n")

    # Outputs read the state or its complement
    values[names[0]] = state
    if len(names) > 1 and names[1]:
        values[names[1]] = f"~{state}"
        if both is not None:
            second = levels[attrs.get("clear_preset_var2", "H")]
            values[names[1]] = f"(({both}) ? {second} : ~{state})"
    for pin in outputs:
        if pin != state:
            out.write(f"  assign {pin} = {render(functions[pin], values)};\n")
    out.write("endmodule\n\n")


def write_comparison(cells, out, suffix, steps):
    """A testbench that drives each plain model beside the kit's model of the same cell.

    Combinational cells get every input pattern, sequential cells random patterns, and each
    output is compared wherever the kit's model gives 0 or 1.
    """
    out.write("module tb_cell_models;\n")
    out.write("  int unsigned compared = 0;\n  int unsigned unknown = 0;\n  int unsigned errors = 0;\n\n")
    for index, name in enumerate(sorted(cells)):
        cell = cells[name]
        inputs = cell.inputs()
        outputs = cell.outputs()
        out.write(f"  // {name}\n")
        out.write(f"  logic [{max(len(inputs), 1) - 1}:0] in_{index};\n")
        for kind in ("kit", "plain"):
            out.write(f"  wire [{len(outputs) - 1}:0] {kind}_{index};\n")
        for kind, module in (("kit", name), ("plain", name + suffix)):
            pins = [f".{pin}({kind}_{index}[{position}])" for position, pin in enumerate(outputs)]
            pins += [f".{pin}(in_{index}[{position}])" for position, pin in enumerate(inputs)]
            out.write(f"  {module} {kind}_cell_{index} ({', '.join(pins)});\n")
        out.write("\n")

    out.write("  task automatic check(input string name, input logic [7:0] kit, input logic [7:0] plain);\n")
    out.write("    for (int bit_index = 0; bit_index < 8; bit_index++) begin\n")
    out.write("      if ($isunknown(kit[bit_index])) unknown++;\n")
    out.write("      else begin\n        compared++;\n")
    out.write("        if (plain[bit_index] !== kit[bit_index]) begin\n          errors++;\n")
    out.write("          if (errors <= 20) $display(\"ERROR: %s output %0d: kit %b, plain %b\", "
              "name, bit_index, kit[bit_index], plain[bit_index]);\n")
    out.write("        end\n      end\n    end\n  endtask\n\n")

    out.write("  initial begin\n")
    for index, name in enumerate(sorted(cells)):
        cell = cells[name]
        inputs = cell.inputs()
        width = len(inputs)
        pad = 8 - len(cell.outputs())
        compare = (f"check(\"{name}\", {{{pad}'b0, kit_{index}}}, {{{pad}'b0, plain_{index}}});"
                   if pad else f"check(\"{name}\", kit_{index}, plain_{index});")
        if not width:
            out.write(f"    #1 {compare}\n")
        elif cell.state is None:
            out.write(f"    for (int pattern = 0; pattern < {1 << width}; pattern++) begin\n")
            out.write(f"      in_{index} = pattern[{width - 1}:0];\n      #1 {compare}\n    end\n")
        else:
            # Both models start from the same state once a random run has set it
            out.write(f"    in_{index} = '0;\n")
            out.write(f"    for (int step = 0; step < {steps}; step++) begin\n")
            out.write(f"      in_{index} = $urandom;\n")
            # Clear and preset never act together: the netlist ties one of the two inactive,
            # and the kit's model and the Liberty function disagree on that state
            levels = []
            for control in ("clear", "preset"):
                tree = parse_function(cell.state["attrs"].get(control, "0"), set(inputs))
                if isinstance(tree, tuple) and tree[0] == "not" and tree[1] in inputs:
                    levels.append((inputs.index(tree[1]), 0))
                elif tree in inputs:
                    levels.append((inputs.index(tree), 1))
            if len(levels) == 2:
                (clear, clear_level), (preset, preset_level) = levels
                out.write(f"      if (in_{index}[{clear}] == {clear_level} && in_{index}[{preset}] == "
                          f"{preset_level}) in_{index}[{preset}] = {1 - preset_level};\n")
            out.write(f"      #1 if (step > 8) {compare}\n    end\n")
    out.write("    $display(\"cell models: %0d outputs compared, %0d unknown in the kit's models, %0d errors\", "
              "compared, unknown, errors);\n")
    out.write("    if (errors != 0 || compared == 0) $error(\"cell models differ from the kit's models\");\n")
    out.write("    else $display(\"cell models check done\");\n")
    out.write("    $finish;\n  end\nendmodule\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--liberty", action="append", required=True, help="a cell library")
    parser.add_argument("--out", required=True, help="the Verilog file of the models")
    parser.add_argument("--suffix", default="", help="added to each model's name")
    parser.add_argument("--compare", help="also write a testbench against the kit's models here")
    parser.add_argument("--steps", type=int, default=400, help="random steps a sequential cell")
    args = parser.parse_args()

    cells = {}
    for path in args.liberty:
        read_liberty(path, cells)

    # Cells without a function for every output (clock gates) get no model, so a netlist that
    # uses one fails to elaborate
    usable = {name: cell for name, cell in cells.items()
              if cell.outputs() and all(cell.pins[pin].get("function") for pin in cell.outputs())}
    with open(args.out, "w") as out:
        out.write("// Generated by dv/gate/cell_models.py from the Liberty files of the cells\n\n")
        for name in sorted(usable):
            try:
                write_model(usable[name], out, args.suffix)
            except (ValueError, KeyError) as error:
                raise SystemExit(f"{name}: {error}")
    if args.compare:
        with open(args.compare, "w") as out:
            write_comparison(usable, out, args.suffix, args.steps)
    print(f"cell models: {len(usable)} of {len(cells)} cells written to {args.out}")


if __name__ == "__main__":
    main()
