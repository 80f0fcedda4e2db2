#!/usr/bin/env python3
# Tile-group shapes of a block

import argparse
import math
import re
import sys

# Tile areas of the macro models, for the size estimate of kept modules
RF_TILE_AREA = 275.188
SP_TILE_AREA = 3353.857
NAND2_AREA = 0.05832

SHAPE_PARAMS = {
    "gr_ram_rf_group": ["ROWS", "COLS", "MASKED", "OUT_REG"],
    "gr_ram_sp_group": ["ROWS", "COLS", "OUT_REG"],
}


def ports(kind, values):
    rows = values["ROWS"]
    cols = values["COLS"]
    row_w = math.ceil(math.log2(rows)) if rows > 1 else 1
    if kind == "gr_ram_rf_group":
        return [("input", "clk", 1), ("input", "rst", 1), ("input", "read_hit", 1),
                ("input", "read_miss", 1), ("input", "read_row", row_w), ("input", "read_addr", 7),
                ("input", "write", cols), ("input", "write_row", row_w), ("input", "write_addr", 7),
                ("input", "wdata", 64 * cols), ("input", "wmask", 64 * cols),
                ("output", "rdata", 64 * cols)]
    return [("input", "clk", 1), ("input", "rst", 1), ("input", "read_hit", 1),
            ("input", "read_miss", 1), ("input", "write_hit", 1), ("input", "row", row_w),
            ("input", "addr", 11), ("input", "wdata", 39 * cols), ("output", "rdata", 39 * cols)]


def value_of(text):
    if "'" in text:
        bits = text.split("'", 1)[1]
        if not re.fullmatch(r"[01]+", bits):
            sys.exit(f"block_shapes: parameter value {text} is not a constant")
        return int(bits, 2)
    return int(text)


def shape_name(kind, values):
    return kind + "".join(f"_{name.lower()}{values[name]}" for name in SHAPE_PARAMS[kind])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("design", help="RTLIL of the elaborated block")
    parser.add_argument("out", help="RTLIL with one black box per shape")
    parser.add_argument("shapes", help="list of shapes and their instance counts")
    parser.add_argument("kept", nargs="*", help="modules kept as shapes of their own")
    args = parser.parse_args()

    lines = open(args.design).read().split("\n")
    shapes = {}
    out = []
    kind = None
    values = {}
    held = []
    kept_params = {}

    # Rename every group cell to its shape and drop its parameters
    for line in lines:
        cell = re.match(r"^(\s*)cell \\(\S+) (\S+)$", line)
        if cell and (cell.group(2) in SHAPE_PARAMS or cell.group(2) in args.kept):
            indent, kind, name = cell.groups()
            values = {}
            held = [indent, name]
            continue
        if kind is not None:
            param = re.match(r"^\s*parameter \\(\S+) (\S+)$", line)
            if param:
                if kind in args.kept or param.group(1) in SHAPE_PARAMS[kind]:
                    values[param.group(1)] = param.group(2)
                continue

            # Check that every instance of a kept module elaborated alike
            # Its local parameters stay on the cell, so a module whose
            # instances differ would need a shape per parameter set.
            if kind in args.kept:
                if kept_params.setdefault(kind, values) != values:
                    sys.exit(f"block_shapes: instances of {kind} differ in their parameters")
                values = {}
                shape = kind
            else:
                missing = [name for name in SHAPE_PARAMS[kind] if name not in values]
                if missing:
                    sys.exit(f"block_shapes: cell {held[1]} has no parameter {missing[0]}")
                values = {name: value_of(text) for name, text in values.items()}
                shape = shape_name(kind, values)
            if shape not in shapes:
                shapes[shape] = [kind, dict(values), 0]
            shapes[shape][2] += 1
            out.append(f"{held[0]}cell \\{shape} {held[1]}")
            kind = None
        out.append(line)

    # Declare each group shape as a black box with its own port widths
    # A kept module has its black box from the read already.
    for shape, (kind, values, _) in sorted(shapes.items()):
        if kind in args.kept:
            continue
        tile_area = RF_TILE_AREA if kind == "gr_ram_rf_group" else SP_TILE_AREA
        out.append("attribute \\blackbox 1")
        area = tile_area * values["ROWS"] * values["COLS"]
        out.append(f'attribute \\area "{area:.3f}"')
        out.append(f"attribute \\gate_cost_equivalent {int(area / NAND2_AREA)}")
        out.append(f"module \\{shape}")
        for index, (direction, name, width) in enumerate(ports(kind, values), start=1):
            out.append(f"  wire width {width} {direction} {index} \\{name}")
        out.append("end")

    open(args.out, "w").write("\n".join(out) + "\n")
    with open(args.shapes, "w") as listing:
        for shape, (kind, values, count) in sorted(shapes.items()):
            params = " ".join(f"{name} {values[name]}" for name in SHAPE_PARAMS.get(kind, []))
            listing.write(f"{shape} {kind} {count} {params}".rstrip() + "\n")
    groups = sum(entry[2] for entry in shapes.values() if entry[0] in SHAPE_PARAMS)
    kept = sum(entry[2] for entry in shapes.values() if entry[0] in args.kept)
    print(f"block_shapes: {groups} groups and {kept} kept instances in {len(shapes)} shapes")


if __name__ == "__main__":
    main()
