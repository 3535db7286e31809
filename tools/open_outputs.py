#!/usr/bin/env python3
"""Outputs of a kept module that nothing in the routed netlist reads."""

import argparse
import os
import re
import sys

TOKEN = re.compile(r"\s*(?://[^\n]*|/\*.*?\*/|\\(\S+)|([A-Za-z_][\w$]*)"
                   r"|(\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d+)|(\S))", re.S)
PLAIN = re.compile(r"^[A-Za-z_][\w$]*$")
MODULE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
DIRECTIONS = ("input", "output", "inout")
SKIPPED = ("supply0", "supply1", "tri", "reg", "specify", "parameter", "localparam")


class NetlistError(Exception):
    pass


def tokens(text):
    """(kind, text) for each token: name, number or symbol."""
    out = []
    for match in TOKEN.finditer(text):
        escaped, name, number, symbol = match.groups()
        if escaped is not None:
            out.append(("name", escaped))
        elif name is not None:
            out.append(("name", name))
        elif number is not None:
            out.append(("number", number))
        elif symbol is not None:
            out.append(("symbol", symbol))
    return out


class Module:
    def __init__(self, name):
        self.name = name
        self.ports = []
        self.nets = {}
        self.direction = {}
        self.instances = []
        self.assigns = []

    def bits(self, name):
        if name not in self.nets:
            return [(name, None)]
        span = self.nets[name]
        if span is None:
            return [(name, None)]
        left, right = span
        step = -1 if left >= right else 1
        return [(name, index) for index in range(left, right + step, step)]


class Parser:
    """Structural Verilog as written by synthesis and the router."""

    def __init__(self, items, where):
        self.items = items
        self.at = 0
        self.where = where

    def fail(self, what):
        near = " ".join(text for _, text in self.items[self.at:self.at + 8])
        raise NetlistError(f"{self.where}: {what} near '{near}'")

    def peek(self, offset=0):
        index = self.at + offset
        return self.items[index] if index < len(self.items) else (None, None)

    def take(self, text=None):
        if self.at >= len(self.items):
            self.fail("unexpected end")
        item = self.items[self.at]
        if text is not None and item[1] != text:
            self.fail(f"expected '{text}'")
        self.at += 1
        return item

    def name(self):
        kind, text = self.take()
        if kind != "name":
            self.at -= 1
            self.fail("expected a name")
        return text

    def integer(self):
        kind, text = self.take()
        if kind != "number" or "'" in text:
            self.at -= 1
            self.fail("expected an integer")
        return int(text)

    def span(self):
        if self.peek()[1] != "[":
            return None
        self.take("[")
        left = self.integer()
        self.take(":")
        right = self.integer()
        self.take("]")
        return left, right

    def expression(self):
        """A list of parts: ('net', name, select) or ('const', width)."""
        kind, text = self.peek()
        if text == "{":
            self.take("{")
            if self.peek()[0] == "number" and self.peek(1)[1] == "{":
                count = self.integer()
                inner = self.expression()
                self.take("}")
                return inner * count
            parts = self.expression()
            while self.peek()[1] == ",":
                self.take(",")
                parts += self.expression()
            self.take("}")
            return parts
        if kind == "number":
            self.take()
            width = int(text.split("'")[0]) if "'" in text and text.split("'")[0] else 32
            return [("const", width)]
        name = self.name()
        if self.peek()[1] == "[":
            self.take("[")
            left = self.integer()
            right = left
            if self.peek()[1] == ":":
                self.take(":")
                right = self.integer()
            self.take("]")
            return [("net", name, (left, right))]
        return [("net", name, None)]

    def module(self):
        self.take("module")
        module = Module(self.name())
        if self.peek()[1] == "#":
            self.fail("module parameters")
        self.take("(")
        while self.peek()[1] != ")":
            if self.peek()[1] in DIRECTIONS:
                self.fail("ports declared in the header")
            module.ports.append(self.name())
            if self.peek()[1] == ",":
                self.take(",")
        self.take(")")
        self.take(";")
        while True:
            kind, text = self.peek()
            if text == "endmodule":
                self.take()
                return module
            if text in DIRECTIONS or text == "wire":
                self.take()
                if self.peek()[1] == "wire":
                    self.take()
                span = self.span()
                while True:
                    net = self.name()
                    module.nets[net] = span
                    if text != "wire":
                        module.direction[net] = text
                    if self.peek()[1] != ",":
                        break
                    self.take(",")
                self.take(";")
            elif text == "assign":
                self.take()
                left = self.expression()
                self.take("=")
                right = self.expression()
                self.take(";")
                module.assigns.append((left, right))
            elif text in SKIPPED:
                self.fail(f"'{text}' in a netlist")
            elif kind == "name":
                cell = self.name()
                if self.peek()[1] == "#":
                    self.take("#")
                    self.take("(")
                    depth = 1
                    while depth:
                        depth += {"(": 1, ")": -1}.get(self.take()[1], 0)
                instance = self.name()
                self.take("(")
                pins = {}
                while self.peek()[1] != ")":
                    if self.peek()[1] != ".":
                        self.fail("a connection by position")
                    self.take(".")
                    pin = self.name()
                    self.take("(")
                    pins[pin] = [] if self.peek()[1] == ")" else self.expression()
                    self.take(")")
                    if self.peek()[1] == ",":
                        self.take(",")
                self.take(")")
                self.take(";")
                module.instances.append((cell, instance, pins))
            else:
                self.fail("unknown statement")


def module_texts(path):
    """Module name to its text, without parsing it."""
    texts = {}
    outside = []
    name = None
    with open(path) as netlist:
        for line in netlist:
            if name is None:
                match = MODULE.match(line)
                if match:
                    name, lines = match.group(1).lstrip("\\"), [line]
                else:
                    outside.append(line)
                continue
            lines.append(line)
            if line.strip().startswith("endmodule"):
                if name in texts:
                    raise NetlistError(f"{path}: module {name} written twice")
                texts[name] = "".join(lines)
                name = None
    if name is not None:
        raise NetlistError(f"{path}: module {name} has no end")
    stray = tokens("".join(outside))
    if stray:
        raise NetlistError(f"{path}: text outside a module: {' '.join(text for _, text in stray[:8])}")
    return texts


def parse(text, where):
    parser = Parser(tokens(text), where)
    module = parser.module()
    if parser.at != len(parser.items):
        parser.fail("text after endmodule")
    return module


def read_netlist(path, top, module):
    """The module, the top and every module that names one of them or their
    parents, and the text of every module. Any other module names none of
    them, so it holds no instance of them."""
    texts = module_texts(path)
    for name in (top, module):
        if name not in texts:
            raise NetlistError(f"no module {name} in {path}")
    modules = {}
    wanted = [module, top]
    while wanted:
        name = wanted.pop()
        if name in modules:
            continue
        modules[name] = parse(texts[name], f"{path}, module {name}")
        word = re.compile(r"(?<![\w$])" + re.escape(name) + r"(?![\w$])")
        wanted += [other for other, text in texts.items()
                   if other != name and other not in modules and word.search(text)]
    return modules, texts


def expand(module, parts):
    """Bits of an expression, leftmost first: (name, index) or None for a constant."""
    bits = []
    for part in parts:
        if part[0] == "const":
            bits += [None] * part[1]
            continue
        _, name, select = part
        if select is None:
            bits += module.bits(name)
        else:
            left, right = select
            step = -1 if left >= right else 1
            bits += [(name, index) for index in range(left, right + step, step)]
    return bits


def unread_inputs(module):
    """Input bits of a module that nothing in its body reads."""
    seen = set()
    for _, _, pins in module.instances:
        for parts in pins.values():
            seen.update(expand(module, parts))
    for left, right in module.assigns:
        seen.update(expand(module, left) + expand(module, right))
    return [bit for port in module.ports if module.direction.get(port) == "input"
            for bit in module.bits(port) if bit not in seen]


class Design:
    def __init__(self, modules, top, texts=None):
        if top not in modules:
            raise NetlistError(f"no module {top}")
        self.modules = modules
        self.top = top
        self.texts = texts or {}
        self.uses = {}
        self.cells = {}
        self.parents = {}
        self.port_memo = {}
        for module in modules.values():
            self.index(module)

    def kept(self, name):
        """A module of the netlist, parsed when first asked for; None for a cell."""
        if name not in self.modules:
            if name not in self.texts:
                return None
            self.modules[name] = parse(self.texts[name], f"module {name}")
            self.index(self.modules[name])
        return self.modules[name]

    def index(self, module):
        """Where each net bit of a module appears, and the instances of each module."""
        uses = {}
        pin_bits = {}
        self.cells[module.name] = {instance: cell for cell, instance, _ in module.instances}
        for cell, instance, pins in module.instances:
            for pin, parts in pins.items():
                bits = expand(module, parts)
                pin_bits[(instance, pin)] = bits
                for position, bit in enumerate(bits):
                    if bit is not None:
                        uses.setdefault(bit, []).append(("pin", instance, pin, position))
            if cell in self.modules:
                self.parents.setdefault(cell, []).append((module.name, instance, pins))
        assigns = []
        for number, (left, right) in enumerate(module.assigns):
            left_bits, right_bits = expand(module, left), expand(module, right)
            right_bits = right_bits[-len(left_bits):] if len(right_bits) >= len(left_bits) \
                else [None] * (len(left_bits) - len(right_bits)) + right_bits
            assigns.append((left_bits, right_bits))
            for position, bit in enumerate(left_bits):
                if bit is not None:
                    uses.setdefault(bit, []).append(("driven", number, position))
            for position, bit in enumerate(right_bits):
                if bit is not None:
                    uses.setdefault(bit, []).append(("assign", number, position))
        self.uses[module.name] = (uses, assigns, pin_bits)

    def pin_bit(self, parent, instance, pin, port_module, port, index):
        """The parent's net bit at one bit of an instance pin, None if open."""
        bits = self.uses[parent][2].get((instance, pin))
        if not bits:
            return None, None
        port_bits = self.modules[port_module].bits(port)
        if len(bits) > len(port_bits):
            raise NetlistError(f"{parent}: {instance}.{pin} has {len(bits)} bits for a port of {len(port_bits)}")
        offset = len(port_bits) - len(bits)
        position = port_bits.index((port, index)) - offset
        if position < 0:
            return None, None
        return bits[position], position

    def pin_reads(self, module_name, use, seen):
        """Whether an instance pin reads its bit. A cell's pin does, and an
        input of a kept module does if that module's body reads the bit."""
        _, instance, pin, position = use
        child = self.kept(self.cells[module_name].get(instance, ""))
        if child is None or child.direction.get(pin) != "input":
            return True
        bits = self.uses[module_name][2][(instance, pin)]
        port_bits = child.bits(pin)
        if len(bits) > len(port_bits):
            raise NetlistError(f"{module_name}: {instance}.{pin} has {len(bits)} bits for a port of {len(port_bits)}")
        return self.net_read(child.name, port_bits[len(port_bits) - len(bits) + position], None, seen,
                             ports=False)

    def net_read(self, module_name, bit, skip, seen, ports=True):
        """Whether anything but the use skip reads a net bit of a module. A
        cell's pin counts as a load, a kept module's input only if its body
        reads the bit, and an assign only if its target is read. Without
        ports, only the module's body counts, as for one of its inputs."""
        if (module_name, bit) in seen:
            return False
        seen = seen | {(module_name, bit)}
        module = self.modules[module_name]
        uses, assigns, _ = self.uses[module_name]
        for use in uses.get(bit, []):
            if use == skip:
                continue
            if use[0] == "assign":
                _, number, position = use
                target = assigns[number][0][position]
                if target is None or self.net_read(module_name, target, ("driven", number, position), seen):
                    return True
                continue
            if use[0] == "pin" and not self.pin_reads(module_name, use, seen):
                continue
            return True
        if not ports:
            return False
        name, index = bit
        direction = module.direction.get(name)
        if direction == "output":
            return self.port_read(module_name, name, index, seen)
        return direction is not None

    def port_read(self, module_name, port, index, seen=frozenset()):
        """Whether any parent reads an output bit of a module; the top's
        outputs are read."""
        key = (module_name, port, index)
        if key in self.port_memo:
            return self.port_memo[key]
        if module_name == self.top or module_name not in self.parents:
            read = True
        else:
            read = False
            for parent, instance, _ in self.parents[module_name]:
                bit, position = self.pin_bit(parent, instance, port, module_name, port, index)
                if bit is not None and self.net_read(parent, bit, ("pin", instance, port, position), seen):
                    read = True
                    break
        if not seen:
            self.port_memo[key] = read
        return read

    def open_bits(self, module_name):
        """Output bits of a module that no parent reads, with where they end."""
        module = self.modules[module_name]
        found = []
        for port in module.ports:
            if module.direction.get(port) != "output":
                continue
            for _, index in module.bits(port):
                if not self.port_read(module_name, port, index):
                    found.append((port, index, self.ends(module_name, port, index)))
        return found

    def ends(self, module_name, port, index):
        places = []
        for parent, instance, _ in self.parents.get(module_name, []):
            bit, _ = self.pin_bit(parent, instance, port, module_name, port, index)
            if bit is None:
                places.append(f"{parent}/{instance}: open")
            else:
                places.append(f"{parent}/{instance}: net {show(bit)}")
        return "; ".join(places)


def show(bit):
    name, index = bit
    name = name if PLAIN.match(name) else f"\\{name} "
    return name if index is None else f"{name}[{index}]"


def wrapper(module, inner, dropped, name):
    """Module name around inner, with the ports of module but the dropped
    output bits."""
    kept = {}
    for port in module.ports:
        bits = [bit for bit in module.bits(port) if bit not in dropped]
        if bits:
            kept[port] = bits
    cut = [port for port in module.ports if kept.get(port) != module.bits(port)]
    for port in cut:
        if port + "_all" in module.nets:
            raise NetlistError(f"{module.name} has a port {port}_all")
    lines = [f"module {show((name, None))}({', '.join(show((port, None)) for port in kept)});"]
    lines += [declaration(module, port, len(bits)) for port, bits in kept.items()]
    for port in cut:
        span = module.nets[port]
        lines.append(f"  wire {'' if span is None else '[{}:{}] '.format(*span)}{show((port + '_all', None))};")
    connections = [f".{show((port, None))}({show((port + '_all' if port in cut else port, None))})"
                   for port in module.ports]
    lines.append(f"  {show((inner, None))} unit ({', '.join(connections)});")
    for port in cut:
        if port in kept:
            parts = ", ".join(show((port + "_all", index)) for _, index in kept[port])
            lines.append(f"  assign {show((port, None))} = {{{parts}}};")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def declaration(module, port, width=None):
    span = module.nets[port]
    if span is None:
        range_text = ""
    elif width is None or width == len(module.bits(port)):
        range_text = "[{}:{}] ".format(*span)
    else:
        range_text = f"[{width - 1}:0] "
    return f"  {module.direction[port]} {range_text}{show((port, None))};"


def reduced_box(module, dropped):
    """A black box without the dropped input bits, and the box of the old
    name around it, whose dropped bits go nowhere: the texts of both."""
    inner = module.name + "_read"
    if any(module.direction.get(port) != "input" for port, _ in dropped):
        raise NetlistError(f"box {module.name}: only inputs can be left out")
    kept = {}
    for port in module.ports:
        bits = [bit for bit in module.bits(port) if bit not in dropped]
        if bits:
            kept[port] = bits
    lines = ["(* blackbox *)", f"module {show((inner, None))}({', '.join(show((port, None)) for port in kept)});"]
    lines += [declaration(module, port, len(bits)) for port, bits in kept.items()]
    box = "\n".join(lines + ["endmodule"]) + "\n"
    lines = [f"module {show((module.name, None))}({', '.join(show((port, None)) for port in module.ports)});"]
    lines += [declaration(module, port) for port in module.ports]
    connections = []
    for port, bits in kept.items():
        if bits == module.bits(port):
            connections.append(f".{show((port, None))}({show((port, None))})")
        else:
            connections.append(f".{show((port, None))}({{{', '.join(show(bit) for bit in bits)}}})")
    lines += [f"  {show((inner, None))} inner ({', '.join(connections)});", "endmodule"]
    return box, "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", help="proof folder: gets left_out.txt and, if bits are left out, in/*_read.v")
    parser.add_argument("--netlist", required=True, help="routed netlist with the design's top")
    parser.add_argument("--top", required=True)
    parser.add_argument("--golden", required=True, help="the reference's top module")
    parser.add_argument("--candidate", required=True, help="the module of the netlist under proof")
    args = parser.parse_args()

    try:
        modules, texts = read_netlist(args.netlist, args.top, args.candidate)
        design = Design(modules, args.top, texts)
        module = design.modules[args.candidate]
        found = design.open_bits(args.candidate)
    except NetlistError as error:
        sys.exit(f"open_outputs: {error}")

    with open(os.path.join(args.folder, "left_out.txt"), "w") as listing:
        for port, index, ends in found:
            listing.write(f"{show((port, index))}  {ends}\n")

    golden_files, candidate_files = "'in/ref.v', ", "'in/routed.v', "
    if os.path.exists(os.path.join(args.folder, "in", "box_wrappers.v")):
        golden_files += "'in/box_wrappers.v', "
        candidate_files += "'in/box_wrappers.v', "
    golden_top, candidate_top = args.golden, args.candidate
    if found:
        dropped = {(port, index) for port, index, _ in found}
        name = args.golden + "_read"
        for inner, file in ((args.golden, "ref_read.v"), (args.candidate, "routed_read.v")):
            with open(os.path.join(args.folder, "in", file), "w") as out:
                out.write(wrapper(module, inner, dropped, name))
        golden_files += "'in/ref_read.v', "
        candidate_files += "'in/routed_read.v', "
        golden_top = candidate_top = name

    print("input_paths:")
    print(f"  - [{golden_files}'in/ref.v.boxes']")
    print(f"  - [{candidate_files}'in/ref.v.boxes']")
    print(f"verilog_design1_top: '{golden_top}'")
    print(f"verilog_design2_top: '{candidate_top}'")


if __name__ == "__main__":
    main()
