#!/usr/bin/env python3
"""Split a flat netlist into parts that are built apart, and write the C++ model that joins them.

Each cell goes with the unit named by its own instance path, or, for a cell without one, with the
nearest cell it drives that has one. Units are dealt into parts of about equal size. A part is a
module with the block's inputs, one bus of the nets it reads from other parts and one of the nets
that it drives for others or for the block's outputs.

The joining model has the block's ports, as the harness expects them. Its eval() evaluates every
part on the inputs it has, so that at a clock edge each part samples the values from before the
edge, and then passes the nets between parts and evaluates again until none changes. This holds
because every flip-flop and RAM is clocked by the block's clock input directly.
"""

import argparse
import collections
import re

import cell_models


HEADER = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_]\w*)\s*;\s*$")
START = re.compile(r"^  ([A-Za-z_]\w*) (\\\S+|[A-Za-z_][\w$]*)\s+\($")
PIN = re.compile(r"^    \.(\w+)\((.*)\),?$")
CONSTANT = re.compile(r"^\d+'[bB][01]+$")
CROSS_MIN = 65


class Netlist:
    def __init__(self):
        self.name = None
        self.ports = []
        self.types = []
        self.names = []
        self.pins = []
        self.net_ids = {}
        self.net_names = []

    def net(self, text):
        text = text.strip()
        if CONSTANT.match(text):
            return text
        index = self.net_ids.get(text)
        if index is None:
            index = len(self.net_names)
            self.net_ids[text] = index
            self.net_names.append(text)
        return index

    def bits(self, text):
        text = text.strip()
        if text.startswith("{"):
            parts = text[1:-1].split(",")
            if not text.endswith("}") or any("{" in part or "}" in part for part in parts):
                raise SystemExit(f"unparsed connection {text[:60]}")
            return [self.net(part) for part in parts]
        if not text:
            return []
        return [self.net(text)]


def read(path, cells):
    netlist = Netlist()
    current = None
    header = True
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if current is not None:
                match = PIN.match(line)
                if match:
                    current[2].append((match.group(1), netlist.bits(match.group(2))))
                    continue
                if line.rstrip() == "  );":
                    netlist.types.append(current[0])
                    netlist.names.append(current[1])
                    netlist.pins.append(current[2])
                    current = None
                    continue
                raise SystemExit(f"{path}:{number}: unparsed instance line")
            match = START.match(line)
            if match:
                header = False
                current = (match.group(1), match.group(2), [])
                continue
            if header:
                module = re.match(r"^module\s+(\w+)", line)
                if module:
                    netlist.name = module.group(1)
                port = HEADER.match(line)
                if port:
                    width = int(port.group(2)) + 1 if port.group(2) else 0
                    if port.group(3) not in (None, "0"):
                        raise SystemExit(f"{path}:{number}: a port that does not end at bit 0")
                    netlist.ports.append((port.group(1), port.group(4), width))
                continue
            if line.strip() in ("", "endmodule"):
                continue
            raise SystemExit(f"{path}:{number}: unparsed line")
    if current is not None or netlist.name is None:
        raise SystemExit(f"{path}: the netlist ends inside an instance or has no module")
    return netlist


def direction(cells, kind, pin):
    """Whether a pin is an output: from the Liberty file, or by the RAM macros' naming."""
    cell = cells.get(kind)
    if cell is not None:
        attrs = cell.pins.get(pin)
        if attrs is None:
            raise SystemExit(f"{kind} has no pin {pin}")
        return attrs.get("direction") == "output"
    if not kind.startswith(("fakeram", "fakeregfile")):
        raise SystemExit(f"no Liberty cell or RAM macro {kind}")
    return pin.endswith("_out")


def clock_pins(cells, kind):
    """Pins that clock a cell or macro, which must be driven by a block input."""
    cell = cells.get(kind)
    if cell is None:
        return {"clk", "rclk", "wclk"}
    if cell.state is None:
        return set()
    attrs = cell.state["attrs"]
    return set(re.findall(r"\w+", attrs.get("clocked_on", "") + " " + attrs.get("enable", "")))


def unit_of(name):
    name = name.lstrip("\\")
    if name.startswith("_") and name.endswith("_") and name[1:-1].isdigit():
        return None
    return name.split(".", 1)[0] if "." in name else "top"


def partition(netlist, cells, parts):
    count = len(netlist.types)
    inputs_of_block = {name for kind, name, _ in netlist.ports if kind == "input"}
    for index in range(count):
        clocks = clock_pins(cells, netlist.types[index])
        for pin, nets in netlist.pins[index]:
            if pin in clocks and not all(
                    isinstance(net, int) and re.sub(r"\[\d+\]$", "", netlist.net_names[net]) in inputs_of_block
                    for net in nets):
                raise SystemExit(f"{netlist.names[index]}: clock pin {pin} is not a block input, so the "
                                 f"parts cannot be joined")
    driver = {}
    inputs = []
    outputs = []
    for index in range(count):
        reads = []
        drives = []
        for pin, nets in netlist.pins[index]:
            out = direction(cells, netlist.types[index], pin)
            for net in nets:
                if isinstance(net, int):
                    (drives if out else reads).append(net)
        for net in drives:
            if net in driver:
                raise SystemExit(f"net {netlist.net_names[net]} has two drivers")
            driver[net] = index
        inputs.append(reads)
        outputs.append(drives)

    # Labels from instance paths, then back through the cells that feed them
    label = [unit_of(name) for name in netlist.names]
    queue = collections.deque(index for index in range(count) if label[index] is not None)
    while queue:
        index = queue.popleft()
        for net in inputs[index]:
            source = driver.get(net)
            if source is not None and label[source] is None:
                label[source] = label[index]
                queue.append(source)
    readers = collections.defaultdict(list)
    for index in range(count):
        for net in inputs[index]:
            readers[net].append(index)
    queue = collections.deque(index for index in range(count) if label[index] is not None)
    while queue:
        index = queue.popleft()
        for net in outputs[index]:
            for reader in readers[net]:
                if label[reader] is None:
                    label[reader] = label[index]
                    queue.append(reader)
    for index in range(count):
        if label[index] is None:
            label[index] = "top"

    # Units dealt out, largest first, each to the smallest part
    sizes = collections.Counter(label)
    load = [0] * parts
    part_of_unit = {}
    for unit, size in sorted(sizes.items(), key=lambda item: -item[1]):
        part = load.index(min(load))
        part_of_unit[unit] = part
        load[part] += size
    part = [part_of_unit[unit] for unit in label]
    return part, driver, inputs, readers, sizes, part_of_unit


def write_parts(netlist, cells, parts, prefix, folder):
    part, driver, inputs, readers, sizes, part_of_unit = partition(netlist, cells, parts)

    ports = {name: (kind, width) for kind, name, width in netlist.ports}
    top_inputs = [(name, width) for kind, name, width in netlist.ports if kind == "input"]
    top_outputs = [(name, width) for kind, name, width in netlist.ports if kind == "output"]

    def port_bit(text):
        """(port, bit) when a net is a bit of a block port."""
        match = re.fullmatch(r"([A-Za-z_]\w*)(?:\[(\d+)\])?", text)
        if match and match.group(1) in ports:
            return match.group(1), int(match.group(2) or 0)
        return None

    # Nets that leave a part: read by another part, or a bit of a block output
    cross_out = [dict() for _ in range(parts)]
    cross_in = [dict() for _ in range(parts)]
    links = []
    top_links = []
    for net, source in driver.items():
        source_part = part[source]
        bit = port_bit(netlist.net_names[net])
        sinks = sorted({part[reader] for reader in readers.get(net, [])} - {source_part})
        if bit is not None:
            if ports[bit[0]][0] != "output":
                raise SystemExit(f"block input {netlist.net_names[net]} is driven by a cell")
        if not sinks and bit is None:
            continue
        out_index = cross_out[source_part].setdefault(net, len(cross_out[source_part]))
        for sink in sinks:
            in_index = cross_in[sink].setdefault(net, len(cross_in[sink]))
            links.append((source_part, out_index, sink, in_index))
        if bit is not None:
            top_links.append((bit[0], bit[1], source_part, out_index))

    # Reads of nets that nothing drives
    undriven = set()
    for index in range(len(netlist.types)):
        for net in inputs[index]:
            if net not in driver and port_bit(netlist.net_names[net]) is None:
                undriven.add(net)
    if undriven:
        raise SystemExit(f"{len(undriven)} nets are read but not driven, such as "
                         f"{netlist.net_names[next(iter(undriven))]}")
    driven_outputs = {(name, bit) for name, bit, _, _ in top_links}
    open_outputs = [f"{name}[{bit}]" for name, width in top_outputs
                    for bit in range(max(width, 1)) if (name, bit) not in driven_outputs]
    if open_outputs:
        raise SystemExit(f"block outputs without a driver: {', '.join(open_outputs[:8])}")

    widths = [(max(len(cross_in[k]), CROSS_MIN), max(len(cross_out[k]), CROSS_MIN)) for k in range(parts)]
    for k in range(parts):
        with open(f"{folder}/{prefix}{k}.v", "w") as out:
            names = [name for name, _ in top_inputs] + ["cross_i", "cross_o"]
            out.write(f"// Generated by dv/gate/split_netlist.py: part {k} of {netlist.name}\n")
            out.write(f"module {prefix}{k} ({', '.join(names)});\n")
            for name, width in top_inputs:
                out.write(f"  input {f'[{width - 1}:0] ' if width else ''}{name};\n")
            out.write(f"  input [{widths[k][0] - 1}:0] cross_i;\n")
            out.write(f"  output [{widths[k][1] - 1}:0] cross_o;\n")
            local = set()
            text = []

            def name_of(net):
                if not isinstance(net, int):
                    return net
                if net in cross_out[k]:
                    return f"cross_o[{cross_out[k][net]}]"
                if net in cross_in[k]:
                    return f"cross_i[{cross_in[k][net]}]"
                bit = port_bit(netlist.net_names[net])
                if bit is not None:
                    return netlist.net_names[net]
                local.add(net)
                return f"n{net}"

            for index in range(len(netlist.types)):
                if part[index] != k:
                    continue
                connections = []
                for pin, nets in netlist.pins[index]:
                    if len(nets) == 1:
                        connections.append(f".{pin}({name_of(nets[0])})")
                    else:
                        connections.append(f".{pin}({{{', '.join(name_of(net) for net in nets)}}})")
                name = netlist.names[index]
                text.append(f"  {netlist.types[index]} {name}{' ' if name.startswith(chr(92)) else ''}"
                            f"({', '.join(connections)});\n")
            for net in sorted(local):
                out.write(f"  wire n{net};\n")
            # Unused bits of the buses
            if len(cross_out[k]) < widths[k][1]:
                out.write(f"  assign cross_o[{widths[k][1] - 1}:{len(cross_out[k])}] = '0;\n")
            out.writelines(text)
            out.write("endmodule\n")

    write_model(netlist, parts, prefix, folder, top_inputs, top_outputs, widths, links, top_links)
    summary = ", ".join(f"{unit} {size} in {part_of_unit[unit]}" for unit, size in sizes.most_common())
    counts = collections.Counter(part)
    print(f"split netlist: {parts} parts of {', '.join(str(counts[k]) for k in range(parts))} instances, "
          f"{len(links)} links between parts; units {summary}")


def ctype(width):
    width = max(width, 1)
    if width <= 8:
        return "CData"
    if width <= 16:
        return "SData"
    if width <= 32:
        return "IData"
    if width <= 64:
        return "QData"
    return f"VlWide<{(width + 31) // 32}>"


def write_model(netlist, parts, prefix, folder, top_inputs, top_outputs, widths, links, top_links):
    top = netlist.name
    with open(f"{folder}/V{top}.h", "w") as out:
        out.write(f"// Generated by dv/gate/split_netlist.py: {top} joined from {parts} parts\n")
        out.write(f"#pragma once\n\n#include <cstdint>\n#include \"verilated.h\"\n\n")
        for k in range(parts):
            out.write(f"class V{prefix}{k};\n")
        out.write(f"\nclass V{top} {{\n public:\n")
        for name, width in top_inputs + top_outputs:
            out.write(f"  {ctype(width)} {name}{{}};\n")
        out.write(f"\n  explicit V{top}(VerilatedContext* context, const char* name = \"TOP\");\n")
        out.write(f"  ~V{top}();\n  void eval();\n  void final();\n\n private:\n")
        for k in range(parts):
            out.write(f"  V{prefix}{k}* part{k}_;\n")
        out.write("};\n")

    with open(f"{folder}/V{top}.cpp", "w") as out:
        out.write(f"// Generated by dv/gate/split_netlist.py: {top} joined from {parts} parts\n")
        out.write(f"#include \"V{top}.h\"\n\n#include <cstdio>\n#include <cstdlib>\n\n")
        for k in range(parts):
            out.write(f"#include \"V{prefix}{k}.h\"\n")
        out.write("\nnamespace {\n\n")
        out.write("struct Link {\n  uint32_t from_part, from_bit, to_part, to_bit;\n};\n\n")
        out.write("const Link kLinks[] = {\n")
        for link in links:
            out.write("    {%d, %d, %d, %d},\n" % link)
        out.write("};\n\n")
        out.write("template <typename T> uint32_t bit_of(const T& value, uint32_t bit) {\n"
                  "  return (value >> bit) & 1;\n}\n"
                  "template <std::size_t N> uint32_t bit_of(const VlWide<N>& value, uint32_t bit) {\n"
                  "  return (value[bit >> 5] >> (bit & 31)) & 1;\n}\n"
                  "template <typename T> void set_bit(T& value, uint32_t bit, uint32_t on) {\n"
                  "  value = (value & ~(T(1) << bit)) | (T(on) << bit);\n}\n"
                  "template <std::size_t N> void set_bit(VlWide<N>& value, uint32_t bit, uint32_t on) {\n"
                  "  value[bit >> 5] = (value[bit >> 5] & ~(1u << (bit & 31))) | (on << (bit & 31));\n}\n\n")
        out.write("}  // namespace\n\n")
        out.write(f"V{top}::V{top}(VerilatedContext* context, const char* name)\n")
        out.write("    : " + ",\n      ".join(f"part{k}_(new V{prefix}{k}(context, name))" for k in range(parts)))
        out.write(" {}\n\n")
        out.write(f"V{top}::~V{top}() {{\n")
        for k in range(parts):
            out.write(f"  delete part{k}_;\n")
        out.write("}\n\n")
        out.write(f"void V{top}::final() {{\n")
        for k in range(parts):
            out.write(f"  part{k}_->final();\n")
        out.write("}\n\n")

        out.write(f"void V{top}::eval() {{\n")
        out.write("  // Block inputs to every part\n")
        for k in range(parts):
            for name, _ in top_inputs:
                out.write(f"  part{k}_->{name} = {name};\n")
        out.write("\n  // Every part on the values it has, then the links until they settle\n")
        out.write("  for (int round = 0;; round++) {\n")
        for k in range(parts):
            out.write(f"    part{k}_->eval();\n")
        out.write("    bool changed = false;\n")
        out.write("    for (const Link& link : kLinks) {\n      uint32_t value = 0;\n")
        out.write("      switch (link.from_part) {\n")
        for k in range(parts):
            out.write(f"        case {k}: value = bit_of(part{k}_->cross_o, link.from_bit); break;\n")
        out.write("      }\n      switch (link.to_part) {\n")
        for k in range(parts):
            out.write(f"        case {k}:\n"
                      f"          if (bit_of(part{k}_->cross_i, link.to_bit) != value) {{\n"
                      f"            set_bit(part{k}_->cross_i, link.to_bit, value);\n"
                      f"            changed = true;\n          }}\n          break;\n")
        out.write("      }\n    }\n")
        out.write("    if (!changed) break;\n")
        out.write("    if (round > 1000) {\n"
                  "      std::fprintf(stderr, \"%Error: the links between the parts do not settle\\n\");\n"
                  "      std::abort();\n    }\n  }\n\n")
        out.write("  // Block outputs\n")
        by_port = collections.defaultdict(list)
        for name, bit, source_part, source_bit in top_links:
            by_port[name].append((bit, source_part, source_bit))
        for name, width in top_outputs:
            for bit, source_part, source_bit in sorted(by_port[name]):
                if width:
                    out.write(f"  set_bit({name}, {bit}, bit_of(part{source_part}_->cross_o, {source_bit}));\n")
                else:
                    out.write(f"  {name} = bit_of(part{source_part}_->cross_o, {source_bit});\n")
        out.write("}\n")


def write_comparison(netlist, path, cycles):
    """A C++ main that runs the whole netlist (class Vwhole) beside the joined parts on random inputs.

    Both start from zero state, so every output must agree in every cycle.
    """
    top = netlist.name
    inputs = [(name, width) for kind, name, width in netlist.ports if kind == "input"]
    outputs = [(name, width) for kind, name, width in netlist.ports if kind == "output"]
    with open(path, "w") as out:
        out.write(f"// Generated by dv/gate/split_netlist.py: the parts of {top} against the whole netlist\n")
        out.write(f"#include <cstdio>\n#include <random>\n\n#include \"V{top}.h\"\n#include \"Vwhole.h\"\n\n")
        out.write("int main(int argc, char** argv) {\n")
        out.write("  VerilatedContext* context = new VerilatedContext;\n  context->commandArgs(argc, argv);\n")
        out.write(f"  Vwhole* whole = new Vwhole(context, \"whole\");\n  V{top}* parts = new V{top}(context, \"parts\");\n")
        out.write("  std::mt19937 random(1);\n  unsigned long errors = 0;\n  unsigned long changes = 0;\n")
        out.write(f"  for (int cycle = 0; cycle < {cycles}; cycle++) {{\n")
        for name, width in inputs:
            if name == "clk_i":
                continue
            if width > 64:
                out.write(f"    for (unsigned word = 0; word < {(width + 31) // 32}; word++) "
                          f"whole->{name}[word] = parts->{name}[word] = random() & "
                          f"(word == {(width - 1) // 32} ? 0x{(1 << ((width - 1) % 32 + 1)) - 1:x}u : ~0u);\n")
            else:
                mask = (1 << max(width, 1)) - 1
                value = "cycle >= 4 && (random() % 64) != 0" if name == "rst_ni" else \
                    f"((uint64_t(random()) << 32) | random()) & 0x{mask:x}ull"
                out.write(f"    whole->{name} = parts->{name} = {value};\n")
        out.write("    for (int level = 0; level < 2; level++) {\n")
        out.write("      whole->clk_i = parts->clk_i = level;\n      whole->eval();\n      parts->eval();\n")
        for name, width in outputs:
            if width > 64:
                out.write(f"      for (unsigned word = 0; word < {(width + 31) // 32}; word++)\n"
                          f"        if (whole->{name}[word] != parts->{name}[word] && errors++ < 10)\n"
                          f"          std::printf(\"ERROR: cycle %d {name} word %u differs\\n\", cycle, word);\n")
            else:
                out.write(f"      if (whole->{name} != parts->{name} && errors++ < 10)\n"
                          f"        std::printf(\"ERROR: cycle %d {name} differs\\n\", cycle);\n")
        out.write("    }\n")
        sample = outputs[0][0]
        out.write(f"    static auto last = whole->{sample};\n    if (!(last == whole->{sample})) changes++;\n"
                  f"    last = whole->{sample};\n")
        out.write("  }\n")
        out.write(f"  std::printf(\"parts against the whole netlist: {cycles} cycles, %lu errors, "
                  f"{sample} changed %lu times\\n\", errors, changes);\n")
        out.write("  whole->final();\n  parts->final();\n")
        out.write("  if (errors == 0 && changes > 0) std::printf(\"split check: PASS\\n\");\n")
        out.write("  return errors == 0 && changes > 0 ? 0 : 1;\n}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--liberty", action="append", required=True, help="a cell library")
    parser.add_argument("--parts", type=int, default=4)
    parser.add_argument("--prefix", default="dm_tbr_part")
    parser.add_argument("--out", required=True, help="folder of the parts and the joining model")
    parser.add_argument("--compare", help="also write a C++ main that checks the parts against the whole")
    parser.add_argument("--cycles", type=int, default=2000, help="cycles of that check")
    parser.add_argument("netlist")
    args = parser.parse_args()

    cells = {}
    for path in args.liberty:
        cell_models.read_liberty(path, cells)
    netlist = read(args.netlist, cells)
    write_parts(netlist, cells, args.parts, args.prefix, args.out)
    if args.compare:
        write_comparison(netlist, args.compare, args.cycles)


if __name__ == "__main__":
    main()
