#!/usr/bin/env python3
# Units of a hierarchical block run

import argparse
import hashlib
import os
import re
import sys

AUTO_NAME = re.compile(r"(?<=\s)\$\S*\d\S*")


def parse(path):
    header = []
    modules = {}
    order = []
    attributes = []
    current = None
    for line in open(path).read().split("\n"):
        if current is None:
            match = re.match(r"^module \\(\S+)$", line)
            if match:
                current = match.group(1)
                modules[current] = {"attributes": attributes, "lines": []}
                order.append(current)
                attributes = []
            elif line.startswith("attribute "):
                attributes.append(line)
            elif line.startswith("autoidx "):
                header.append(line)
            continue
        if line == "end":
            current = None
            continue
        modules[current]["lines"].append(line)
    for name, module in modules.items():
        module["blackbox"] = any(line in module["attributes"]
                                 for line in ("attribute \\blackbox 1", "attribute \\whitebox 1"))
        module["cells"] = []
        for line in module["lines"]:
            cell = re.match(r"^  cell \\(\S+) \\(\S+)$", line)
            if cell:
                module["cells"].append((cell.group(1), cell.group(2)))
    return header, modules, order


def subtree(modules, name):
    found = [name]
    for module in found:
        for kind, _ in modules[module]["cells"]:
            if kind in modules and kind not in found:
                found.append(kind)
    return found


def module_text(name, module, renames):
    lines = [*module["attributes"], f"module \\{name}", *module["lines"], "end"]
    text = "\n".join(lines)
    for old, new in renames:
        text = re.sub(re.escape(old) + r"(?=[\s.]|$)", lambda _: new, text)
    return text


# Number the generated names of a module in order of appearance
# The front end numbers them across the whole design, so two instances of
# one parameter set differ only there.
def normalized(text):
    numbers = {}
    return AUTO_NAME.sub(lambda match: "$" + str(numbers.setdefault(match.group(0), len(numbers))), text)


# Rename the ports whose names hold brackets
# An interface array gives ports such as "ctl[0].node_addr", which the timing
# model writes as a bus type that no liberty reader takes.
def port_renames(module):
    wires = set()
    renames = {}
    for line in module["lines"]:
        wire = re.match(r"^  wire .*\\(\S+)$", line)
        if wire:
            wires.add(wire.group(1))
            if re.match(r"^  wire (width \d+ )?(input|output|inout) ", line) and re.search(r"[\[\]]", wire.group(1)):
                renames[wire.group(1)] = re.sub(r"\[(\d+)\]", r"_\1", wire.group(1))
    if len(set(renames.values()) | (wires - set(renames))) != len(wires):
        sys.exit("hier_units: a renamed port clashes with another wire")
    return renames


def rename_signals(lines, renames, keep_cell_ports):
    if not renames:
        return lines
    pattern = re.compile(r"(?<=\s)\\(" + "|".join(re.escape(name) for name in renames) + r")(?=\s|$)")
    renamed = []
    in_cell = False
    for line in lines:
        if line.startswith("  cell "):
            in_cell = True
        elif line == "  end":
            in_cell = False
        if in_cell and keep_cell_ports and line.startswith("    connect "):
            port, _, signal = line[len("    connect "):].partition(" ")
            line = "    connect " + port + " " + pattern.sub(lambda match: "\\" + renames[match.group(1)], " " + signal)[1:]
        else:
            line = pattern.sub(lambda match: "\\" + renames[match.group(1)], line)
        renamed.append(line)
    return renamed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("design", help="RTLIL of the elaborated block")
    parser.add_argument("top", help="top module")
    parser.add_argument("out", help="folder for the unit and top RTLIL")
    args = parser.parse_args()

    header, modules, order = parse(args.design)
    if args.top not in modules:
        sys.exit(f"hier_units: no module {args.top}")

    # Group the unit instances by their elaborated contents
    units = {}
    instances = []
    for kind, cell in modules[args.top]["cells"]:
        if kind not in modules or modules[kind]["blackbox"]:
            continue
        prefix, _, path = kind.partition("$")
        if path != f"{args.top}.{cell}":
            sys.exit(f"hier_units: cell {cell} has an unexpected module name {kind}")
        members = subtree(modules, kind)
        inner = [name for name in members if not modules[name]["blackbox"]]
        renames = [("\\" + kind, "\\@unit"), ("$" + path, "$@unit")]
        key = hashlib.sha1("\n".join(
            normalized(module_text(name, modules[name], renames)) for name in inner).encode()).hexdigest()
        if key not in units:
            units[key] = {"kind": prefix, "module": kind, "members": members, "cells": []}
        units[key]["cells"].append(cell)
        instances.append((cell, key))

    # Name every distinct unit by its module and a number
    kinds = {}
    for unit in units.values():
        kinds.setdefault(unit["kind"], []).append(unit)
    for kind, same in kinds.items():
        for index, unit in enumerate(same):
            unit["name"] = kind if len(same) == 1 else f"{kind}_{index}"
    names = {unit["name"] for unit in units.values()}
    if len(names) != len(units) or any(name in modules for name in names - set(kinds)):
        sys.exit("hier_units: a unit name is taken by another module")

    # Write each unit with its submodules and black boxes
    # Every file keeps the cells of the liberty read, which synthesis takes
    # its reference cells from.
    library = [name for name in order if "attribute \\liberty_cell 1" in modules[name]["attributes"]]
    os.makedirs(args.out, exist_ok=True)
    for unit in units.values():
        path = unit["module"].partition("$")[2]
        renames = [("\\" + unit["module"], "\\" + unit["name"]), ("$" + path, "$" + unit["name"])]
        unit["ports"] = port_renames(modules[unit["module"]])
        with open(os.path.join(args.out, unit["name"] + ".rtlil"), "w") as out:
            out.write("\n".join(header) + "\n")
            for name in library:
                if name not in unit["members"]:
                    out.write(module_text(name, modules[name], []) + "\n")
            for name in unit["members"]:
                module = modules[name]
                if name == unit["module"]:
                    module = dict(module, lines=rename_signals(module["lines"], unit["ports"], True))
                out.write(module_text(name, module, renames) + "\n")

    # Write the top with a black box per unit
    retype = {cell: units[key] for cell, key in instances}
    top = modules[args.top]
    lines = []
    ports = {}
    for line in top["lines"]:
        cell = re.match(r"^  cell \\(\S+) \\(\S+)$", line)
        if cell:
            ports = {}
            if cell.group(2) in retype:
                unit = retype[cell.group(2)]
                line = f"  cell \\{unit['name']} \\{cell.group(2)}"
                ports = unit["ports"]
        connect = re.match(r"^    connect \\(\S+) (.*)$", line)
        if connect and connect.group(1) in ports:
            line = f"    connect \\{ports[connect.group(1)]} {connect.group(2)}"
        lines.append(line)
    used = {kind for kind, _ in top["cells"] if kind in modules and modules[kind]["blackbox"]}
    shapes = [kind for kind in used if "liberty_cell" not in " ".join(modules[kind]["attributes"])]
    if shapes:
        sys.exit(f"hier_units: the top holds the shape {shapes[0]}, which no unit model covers")
    with open(os.path.join(args.out, args.top + ".rtlil"), "w") as out:
        out.write("\n".join(header) + "\n")
        for name in order:
            if name in used or name in library:
                out.write(module_text(name, modules[name], []) + "\n")
        for unit in units.values():
            ports = [line for line in modules[unit["module"]]["lines"]
                     if re.match(r"^  wire (width \d+ )?(input|output|inout) \d+ ", line)]
            ports = rename_signals(ports, unit["ports"], False)
            out.write("attribute \\blackbox 1\nattribute \\keep_hierarchy 1\n")
            out.write(f"module \\{unit['name']}\n" + "\n".join(ports) + "\nend\n")
        out.write("\n".join([*top["attributes"], f"module \\{args.top}", *lines, "end"]) + "\n")

    # List the units, their instances and the shapes they hold
    with open(os.path.join(args.out, "units.txt"), "w") as listing:
        for unit in units.values():
            shapes = sorted({name for name in unit["members"] if modules[name]["blackbox"]
                             and "liberty_cell" not in " ".join(modules[name]["attributes"])
                             and not name.startswith("fake")})
            listing.write(f"{unit['name']} {unit['kind']} {len(unit['cells'])} "
                          f"{','.join(unit['cells'])} {','.join(shapes) or '-'}\n")
    print(f"hier_units: {len(instances)} unit instances in {len(units)} distinct units")


if __name__ == "__main__":
    main()
