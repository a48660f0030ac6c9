#!/usr/bin/env python3
"""SRAM macro bits, cells and worst path of each unit from the synthesis reports."""
import argparse
import re
import sys
from pathlib import Path

UNITS = ["host", "ctx", "sq", "tx", "link", "rx", "tpt", "place", "reseq", "rel", "cq"]
SRAM_LIMIT = 1_572_864
MACRO = re.compile(r"fake(?:ram7|ram|regfile)_(\d+)x(\d+)$")


def read_stat(path):
    """Cell count and cell types of each module, from the local counts of Yosys stat."""
    modules = {}
    name = None
    for line in Path(path).read_text().splitlines():
        header = re.match(r"=== (.+) ===$", line.strip())
        if header:
            name = header.group(1).lstrip("\\")
            if name == "design hierarchy":
                break
            modules[name] = {"cells": None, "types": {}}
            continue
        if name is None:
            continue
        # The area column is there only when stat was given the libraries
        total = re.match(r"\s+(\d+)(?:\s+[\d.]+|\s+-)? cells$", line)
        kind = re.match(r"\s+(\d+)(?:\s+[\d.]+|\s+-)?\s{3}(\S+)$", line)
        if total:
            modules[name]["cells"] = int(total.group(1))
        elif kind and modules[name]["cells"] is not None:
            modules[name]["types"][kind.group(2).lstrip("\\")] = int(kind.group(1))
    return modules


def read_arrays(path):
    """Flop arrays Yosys inferred outside the RAM wrappers, from the memory table of its log."""
    text = Path(path).read_text()
    if "Memories found in the design:" not in text:
        return None
    table = text.split("Memories found in the design:", 1)[1].split("Summary:", 1)[0]
    arrays = []
    for line in table.splitlines():
        fields = [field.strip() for field in line.split("|")]
        if len(fields) == 5 and fields[0].isdigit():
            arrays.append((fields[4], int(fields[0]), int(fields[1]), int(fields[2])))
    return arrays


def fail(message):
    print(f"tables.py: {message}", file=sys.stderr)
    sys.exit(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--stat", required=True)
    parser.add_argument("--paths", required=True)
    parser.add_argument("--log", required=True, help="Yosys synthesis log")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    for path in (args.stat, args.paths, args.log):
        if not Path(path).exists():
            fail(f"{path} is missing")
    modules = read_stat(args.stat)
    arrays = read_arrays(args.log)
    if arrays is None:
        fail(f"no memory table in {args.log}")

    # Unit sections
    rows = []
    for unit in UNITS + ["top"]:
        name = "qh_rnic" if unit == "top" else f"qh_{unit}$qh_rnic.u_{unit}"
        if name not in modules or modules[name]["cells"] is None:
            fail(f"no cell count for {name} in {args.stat}")
        types = modules[name]["types"]
        macros = {kind: count for kind, count in types.items() if MACRO.match(kind)}
        bits = sum(count * int(MACRO.match(kind).group(1)) * int(MACRO.match(kind).group(2))
                   for kind, count in macros.items())
        cells = modules[name]["cells"]
        listing = ", ".join(f"{count} x {kind}" for kind, count in sorted(macros.items()))
        rows.append((f"qh_{unit}" if unit != "top" else "top level", bits, cells, listing))

    # Worst paths
    paths = {}
    lines = Path(args.paths).read_text().splitlines()
    if not lines or not lines[0].startswith("unit\t"):
        fail(f"{args.paths} has no header")
    for line in lines[1:]:
        unit, start, end, arrival, slack, failing = line.split("\t")
        paths[unit] = (start, end, int(arrival), int(slack), int(failing))
    for unit in UNITS:
        if f"u_{unit}" not in paths:
            fail(f"no path for u_{unit} in {args.paths}")

    total_bits = sum(row[1] for row in rows)
    total_cells = sum(row[2] for row in rows)
    out = ["| Unit | SRAM macro bits | Macros | Cells |", "|---|---:|---|---:|"]
    out += [f"| {unit} | {bits:,} | {listing} | {cells:,} |" for unit, bits, cells, listing in rows]
    out.append(f"| Total | {total_bits:,} of {SRAM_LIMIT:,} | | {total_cells:,} |")
    out += ["", "| Unit | Start | End | Arrival (ps) | Slack (ps) | Failing endpoints |",
            "|---|---|---|---:|---:|---:|"]
    for unit in UNITS:
        start, end, arrival, slack, failing = paths[f"u_{unit}"]
        out.append(f"| qh_{unit} | `{start}` | `{end}` | {arrival} | {slack} | {failing} |")
    out += ["", "| Flop array over 4,096 bits | Rows | Width | Bits |", "|---|---:|---:|---:|"]
    out += [f"| {place} | {rows} | {width} | {bits:,} |" for place, rows, width, bits in arrays if bits > 4096]
    Path(args.out).write_text("\n".join(out) + "\n")
    print("\n".join(out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
