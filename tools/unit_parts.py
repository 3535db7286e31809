#!/usr/bin/env python3
"""Parts of a unit for its proof sub-module by sub-module."""

import argparse
import os
import re
import shutil
import sys

import open_outputs

MODULE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)\s*[(;#]")
INSTANCE = re.compile(r"^(\s*)(\\\S+|[A-Za-z_][\w$]*)(\s+)(\\\S+\s|[A-Za-z_][\w$]*)(\s*\()")
BOX_NOTE = re.compile(r"^//\s*(\S+):\s*(\S+)\s*#\((.*)\)\s*$")
VALUE = re.compile(r"\.(\w+)\((\d+)'[hH]([0-9a-fA-F_]+)\)")


def plain(name):
    return name.strip().lstrip("\\")


def modules(path):
    """Module name to its (first, last) line index."""
    spans = {}
    name = None
    with open(path) as netlist:
        for number, line in enumerate(netlist):
            if name is None:
                match = MODULE.match(line)
                if match:
                    name = plain(match.group(1))
                    start = number
            elif line.strip().startswith("endmodule"):
                spans[name] = (start, number)
                name = None
    return spans


def instances(path, top, span):
    """Instance name to module name for the instances in module top."""
    found = {}
    with open(path) as netlist:
        for number, line in enumerate(netlist):
            if number < span[0]:
                continue
            if number > span[1]:
                break
            match = INSTANCE.match(line)
            if match and match.group(2) not in ("module", "input", "output", "inout", "wire", "assign"):
                found[plain(match.group(4))] = plain(match.group(2))
    if not found:
        sys.exit(f"unit_parts: no instances in module {top} of {path}")
    return found


def header_ports(path, span):
    """Port names of the module at span, from its header alone."""
    words = []
    with open(path) as netlist:
        for number, line in enumerate(netlist):
            if number < span[0]:
                continue
            words.append(line)
            if ";" in line or number >= span[1]:
                break
    header = "".join(words)
    header = header[header.index("(") + 1:header.index(";")]
    return {plain(name) for name in re.findall(r"\\\S+|[A-Za-z_][\w$]*", header)}


def boxes(path):
    """Box name to (RTL module, -G words) from the notes of a .boxes file."""
    table = {}
    with open(path) as listing:
        for line in listing:
            note = BOX_NOTE.match(line)
            if note:
                words = []
                for param, _, digits in VALUE.findall(note.group(3)):
                    words.append(f"{param}={int(digits.replace('_', ''), 16)}")
                if len(words) != note.group(3).count("."):
                    sys.exit(f"unit_parts: parameters of {note.group(1)} not read: {note.group(3)}")
                table[note.group(1)] = (note.group(2), words)
                continue
            match = MODULE.match(line)
            if match and plain(match.group(1)) not in table:
                table[plain(match.group(1))] = (plain(match.group(1)), [])
    return table


def pairing(args):
    """Instance name to (netlist module, box name) for every part of the unit.

    Synthesis names the variants of a kept module by a hash of its own and the
    router may rename modules, so parts are paired by instance name alone.
    """
    net_modules = modules(args.netlist)
    if args.unit not in net_modules:
        sys.exit(f"unit_parts: no module {args.unit} in {args.netlist}")
    ref_modules = modules(args.reference)
    if args.unit not in ref_modules:
        sys.exit(f"unit_parts: no module {args.unit} in {args.reference}")
    table = boxes(args.reference + ".boxes")

    ref_parts = {inst: box for inst, box in
                 instances(args.reference, args.unit, ref_modules[args.unit]).items()
                 if box in table and table[box][0] in args.parts}
    if not ref_parts:
        sys.exit(f"unit_parts: none of {' '.join(args.parts)} is a box of {args.reference}")
    net_instances = instances(args.netlist, args.unit, net_modules[args.unit])
    missing = sorted(inst for inst in ref_parts if net_instances.get(inst) not in net_modules)
    if missing:
        sys.exit(f"unit_parts: part instances of {args.unit} not kept in {args.netlist}: {' '.join(missing)}")
    net_parts = {inst: net_instances[inst] for inst in ref_parts}
    return {inst: (net_parts[inst], ref_parts[inst]) for inst in ref_parts}, table, net_modules


def list_parts(args):
    """A line for each part to prove alone. A part whose module has not the
    ports of its box (the router gave it a port) can only be proved with the
    unit's top level, so its RTL module is written to --merged instead, and
    so is a part named by --merge, whose proof alone failed."""
    pairs, table, net_modules = pairing(args)
    box_modules = modules(args.reference + ".boxes")
    merged = set(args.merge)
    for module, box in pairs.values():
        if header_ports(args.netlist, net_modules[module]) != \
                header_ports(args.reference + ".boxes", box_modules[box]):
            merged.add(table[box][0])
    if args.merged:
        with open(args.merged, "w") as out:
            out.writelines(f"{rtl}\n" for rtl in sorted(merged))
    elif merged:
        sys.exit(f"unit_parts: parts with ports of their own, and no --merged: {' '.join(sorted(merged))}")
    proofs = {}
    for module, box in pairs.values():
        rtl, words = table[box]
        if rtl not in merged:
            proofs.setdefault((module, rtl, tuple(words)), None)
    for module, rtl, words in sorted(proofs):
        tag = module.replace("$", "-")
        print(" ".join([tag, module, rtl] + [f"-G {word}" for word in words]))


def read_module(path, span):
    with open(path) as source:
        text = "".join(line for number, line in enumerate(source) if span[0] <= number <= span[1])
    try:
        return open_outputs.parse(text, path)
    except open_outputs.NetlistError as error:
        sys.exit(f"unit_parts: {error}")


def box_inputs(args, pairs, net_modules):
    """Rewrite the .boxes file so that each box leaves out the input bits that
    none of its routed parts reads, and list them in --left-out.

    The router leaves such bits open or on an undriven net, and the top
    level's proof would compare them at the box. The parts' own proofs show
    that their RTL does not read them either."""
    boxes_path = args.reference + ".boxes"
    box_spans = modules(boxes_path)
    unread = {}
    for instance, (module, box) in sorted(pairs.items()):
        bits = set(open_outputs.unread_inputs(read_module(args.netlist, net_modules[module])))
        unread[box] = unread[box] & bits if box in unread else bits
    with open(boxes_path) as source:
        lines = source.readlines()
    shutil.copy(boxes_path, boxes_path + ".orig")
    listing = []
    wrappers = []
    for box, bits in sorted(unread.items(), key=lambda item: box_spans[item[0]], reverse=True):
        if not bits:
            continue
        span = box_spans[box]
        interface = read_module(boxes_path, span)
        start = span[0] - 1 if lines[span[0] - 1].strip() == "(* blackbox *)" else span[0]
        box_text, wrapper_text = open_outputs.reduced_box(interface, bits)
        lines[start:span[1] + 1] = [box_text]
        wrappers.append(wrapper_text)
        order = [bit for port in interface.ports for bit in interface.bits(port) if bit in bits]
        for instance, (module, paired) in sorted(pairs.items()):
            if paired == box:
                listing += [f"{instance}.{open_outputs.show(bit)}  input of box {box}, unread in {module}\n"
                            for bit in order]
    with open(boxes_path, "w") as out:
        out.writelines(lines)
    if wrappers:
        with open(os.path.join(os.path.dirname(boxes_path), "box_wrappers.v"), "w") as out:
            out.writelines(wrappers)
    with open(args.left_out, "w") as out:
        out.writelines(listing)


def write_top(args):
    """The netlist with the unit's parts as boxes: their instances take the
    box names of the reference and their own modules are left out."""
    pairs, _, net_modules = pairing(args)
    if args.left_out:
        box_inputs(args, pairs, net_modules)
    dropped = {module for module, _ in pairs.values()}
    keep_out = sorted(net_modules[module] for module in dropped)
    unit_span = net_modules[args.unit]
    with open(args.netlist) as netlist, open(args.output, "w") as out:
        skip = iter(keep_out)
        span = next(skip, None)
        for number, line in enumerate(netlist):
            while span and number > span[1]:
                span = next(skip, None)
            if span and span[0] <= number <= span[1]:
                continue
            if unit_span[0] <= number <= unit_span[1]:
                match = INSTANCE.match(line)
                if match and plain(match.group(4)) in pairs:
                    box = pairs[plain(match.group(4))][1]
                    line = match.group(1) + box + match.group(3) + line[match.start(4):]
            out.write(line)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("command", choices=["list", "top"])
    parser.add_argument("--reference", required=True, help="reference of the unit with its parts as boxes")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--output", help="netlist written by top")
    parser.add_argument("--merged", help="list gets the RTL modules of parts to prove with the top level")
    parser.add_argument("--merge", action="append", default=[],
                        help="RTL module of a part to prove with the top level in any case")
    parser.add_argument("--left-out", help="top rewrites the .boxes file without the box inputs that no part reads, "
                        "and lists them here")
    parser.add_argument("parts", nargs="+", help="RTL modules of the parts")
    args = parser.parse_args()
    if args.command == "list":
        list_parts(args)
    elif not args.output:
        parser.error("top needs --output")
    else:
        write_top(args)


if __name__ == "__main__":
    main()
