#!/usr/bin/env python3
"""Writes the RAM shapes of the elaborated design, and a few odd ones, for ram_check.sv."""
import argparse
import json
import re
import sys
from pathlib import Path

FLOP_ARRAY_BITS = 4096
WRAPPER = re.compile(r"(qh_ram_1p|qh_ram_1r1w|qh_ram_1r1w_be)\$")

# Shapes no unit uses: a narrow packed word, depths that are not a power of two, odd byte-enable
# widths, and one array small enough to stay in flops
ODD_SHAPES = [(3, 2048, 0), (20, 1000, 0), (100, 100, 0), (24, 300, 1), (47, 77, 0)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("rams", help="elaborated design, JSON from Yosys")
    parser.add_argument("out", help="SystemVerilog include to write")
    args = parser.parse_args()

    data = json.loads(Path(args.rams).read_text())
    shapes = set()
    problems = []
    for module, info in data["modules"].items():
        kind = WRAPPER.match(module)
        if not kind:
            continue
        for cell, body in info["cells"].items():
            if not body["type"].startswith("$mem"):
                continue
            params = body["parameters"]
            depth = int(params["SIZE"], 2)
            width = int(params["WIDTH"], 2)
            if depth * width <= FLOP_ARRAY_BITS:
                continue
            if kind.group(1) == "qh_ram_1p":
                problems.append(f"{module}: qh_ram_1p maps to fakeram7_256x256, which has no model here")
                continue
            shapes.add((width, depth, int(kind.group(1) == "qh_ram_1r1w_be")))
    if problems:
        for problem in problems:
            print(f"shapes.py: {problem}", file=sys.stderr)
        sys.exit(1)
    if not shapes:
        print(f"shapes.py: no RAM wrapper over {FLOP_ARRAY_BITS} bits in {args.rams}", file=sys.stderr)
        sys.exit(1)

    design = sorted(shapes)
    every = design + [shape for shape in ODD_SHAPES if shape not in shapes]
    print(f"shapes.py: {len(design)} shapes of the design, {len(every) - len(design)} odd ones")
    for width, depth, byte_enable in design:
        print(f"  {depth} x {width}{' bytes' if byte_enable else ''}")

    def array(name, kind, values):
        body = ",\n".join(f"    {value}" for value in values)
        return f"localparam {kind} {name}[SHAPES] = '{{\n{body}\n}};\n"

    text = f"localparam int SHAPES = {len(every)};\n"
    text += array("SHAPE_W", "int unsigned", [shape[0] for shape in every])
    text += array("SHAPE_D", "int unsigned", [shape[1] for shape in every])
    text += array("SHAPE_BYTES", "bit", [shape[2] for shape in every])
    Path(args.out).write_text(text)


if __name__ == "__main__":
    main()
