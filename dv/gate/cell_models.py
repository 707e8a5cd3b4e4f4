#!/usr/bin/env python3
"""Write plain simulation models of standard cells from their Liberty functions.

Each cell becomes a module with one assign per output, or one always block for a flip-flop or
latch, in place of the kit's models with their primitives, timing checks and path delays. A
netlist of millions of cells then builds in a cycle-based simulator within a few GB.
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
        kind = match.lastgroup if match.lastgroup not in ("group_args", "value") else None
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
        elif kind in ("space", "comment", "complex"):
            pass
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


def write_model(cell, out):
    outputs = cell.outputs()
    inputs = cell.inputs()
    names = cell.state["args"] if cell.state else []
    known = set(inputs) | {name for name in names if name}
    functions = {pin: parse_function(cell.pins[pin]["function"], known) for pin in outputs}
    state = next((pin for pin in outputs if cell.state and functions[pin] == names[0]), None)

    out.write(f"module {cell.name} ({', '.join(outputs + inputs)});\n")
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
    # both active, clear_preset_var1 gives the state.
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


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--liberty", action="append", required=True, help="a cell library")
    parser.add_argument("--out", required=True, help="the Verilog file of the models")
    args = parser.parse_args()

    cells = {}
    for path in args.liberty:
        read_liberty(path, cells)

    # Cells without a function for every output (clock gates) get no model, so a netlist that
    # uses one fails to elaborate
    written = 0
    with open(args.out, "w") as out:
        out.write("// Generated by dv/gate/cell_models.py from the Liberty files of the cells\n\n")
        for name in sorted(cells):
            cell = cells[name]
            if cell.outputs() and all(cell.pins[pin].get("function") for pin in cell.outputs()):
                try:
                    write_model(cell, out)
                except (ValueError, KeyError) as error:
                    raise SystemExit(f"{name}: {error}")
                written += 1
    print(f"cell models: {written} of {len(cells)} cells written to {args.out}")


if __name__ == "__main__":
    main()
