#!/usr/bin/env python3
"""Write an SV expression that is true when every register and memory word of two instances of
one design match, from a Yosys JSON netlist of a top that holds the design as instance `inst`."""
import argparse
import json
import re
from pathlib import Path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--inst", default="dut")
    parser.add_argument("--gold", default="u_gold")
    parser.add_argument("--gate", default="u_gate")
    parser.add_argument("--skip", nargs="*", default=[], help="registers compared by hand")
    args = parser.parse_args()

    module = next(iter(m for m in json.loads(Path(args.netlist).read_text())["modules"].values()
                       if any(n.startswith(args.inst + ".") for n in m["netnames"])))
    # A register bit can carry several names (a port of a child, a merged copy), and each is kept
    owner = {}
    for name, net in module["netnames"].items():
        if net.get("hide_name"):
            continue
        for bit in net["bits"]:
            owner.setdefault(bit, set()).add(name)

    registers = set()
    words = set()
    for cell in module["cells"].values():
        if re.search(r"dff|\$ff$|dlatch", cell["type"]):
            for bit in cell["connections"]["Q"]:
                registers |= owner.get(bit, set())
        elif cell["type"].startswith("$mem") and "SIZE" in cell["parameters"]:
            memid = cell["parameters"]["MEMID"].lstrip("\\")
            size = int(cell["parameters"]["SIZE"], 2) if isinstance(cell["parameters"]["SIZE"], str) \
                else cell["parameters"]["SIZE"]
            offset = cell["parameters"].get("OFFSET", 0)
            offset = int(offset, 2) if isinstance(offset, str) else offset
            for k in range(offset, offset + size):
                words.add(f"{memid}[{k}]")

    # Names that only alias the bits of a skipped register, such as the port it drives in a child,
    # are skipped with it
    prefix = args.inst + "."
    nets = module["netnames"]
    skipped = {bit for path in args.skip if prefix + path in nets for bit in nets[prefix + path]["bits"]}
    terms = []
    for name in sorted(registers) + sorted(words):
        if not name.startswith(prefix):
            continue
        path = name[len(prefix):]
        if path.split("[")[0] in args.skip or (name in nets and set(nets[name]["bits"]) <= skipped):
            continue
        terms.append(f"({args.gold}.{path} == {args.gate}.{path})")
    # One bit per term, so that a failing trace shows which register differs
    Path(args.output).write_text(f"logic [{len(terms) - 1}:0] same_parts;\n\n" + "".join(
        f"assign same_parts[{i}] = {term};\n" for i, term in enumerate(terms)) + "assign same_state = &same_parts;\n")
    print(f"{len(terms)} registers and memory words compared")


if __name__ == "__main__":
    main()
