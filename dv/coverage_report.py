#!/usr/bin/env python3
"""Line, branch and cover-point figures of the RTL from Verilator's merged coverage files."""
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0


def unit_of(path):
    match = re.search(r"(?:^|/)rtl/([^/]+)/", path)
    if not match or match.group(1) == "chk":
        return None
    return match.group(1)


def read_info(path):
    """Per-unit line and branch counts from the lcov file written by verilator_coverage."""
    lines = defaultdict(lambda: [0, 0])
    branches = defaultdict(lambda: [0, 0])
    unit = None
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        tag, _, value = text.partition(":")
        if tag == "SF":
            unit = unit_of(value)
        elif tag == "DA":
            if unit:
                count = int(value.split(",")[1])
                lines[unit][0] += 1
                lines[unit][1] += count > 0
        elif tag == "BRDA":
            if unit:
                count = value.split(",")[3]
                branches[unit][0] += 1
                branches[unit][1] += count not in ("-", "0")
        elif tag in ("TN", "FN", "FNDA", "FNF", "FNH", "LF", "LH", "BRF", "BRH", "end_of_record") or not text:
            continue
        else:
            raise SystemExit(f"{path}:{number}: line not understood: {text}")
    return lines, branches


def read_user_points(path):
    """Cover properties, summed over the instances of their checker."""
    points = defaultdict(int)
    for number, text in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if not text.startswith("C '"):
            continue
        match = re.match(r"C '(.*)' (\d+)$", text)
        if not match:
            raise SystemExit(f"{path}:{number}: line not understood")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        if not fields.get("page", "").startswith("v_user"):
            continue
        name = fields.get("o", "?").split(".")[-1]
        points[(fields.get("f", "?"), int(fields.get("l", 0)), name)] += int(match.group(2))
    return points


def point_fields(text):
    match = re.match(r"C '(.*)' (\d+)$", text)
    if not match:
        return None, None
    items = [item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item]
    return items, match.group(2)


def unit_top(path, unit):
    """Hierarchy of a unit's own module in one data file, the lowest name if there are several."""
    # A unit testbench may drive one module of a unit (qh_sq_lists of rtl/sq)
    own = f"/qh_{unit}.sv"
    found = set()
    for text in Path(path).read_text(errors="replace").splitlines():
        if not text.startswith("C '") or own not in text:
            continue
        items, _ = point_fields(text)
        fields = dict(items or [])
        if fields.get("f", "").endswith(own) and "h" in fields:
            found.add(fields["h"])
    return min(found) if found else None


def remap(paths, outdir):
    """Writes each unit testbench's data under the hierarchy of that unit in the top-level runs.
    Verilator keys a point by its hierarchy too, so without this the unit runs and the top-level
    runs of a unit count as separate instances, and a branch taken in only one of them is a miss."""
    outdir = Path(outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    top_runs = [p for p in paths if not Path(p).name.startswith("unit_")]
    if not top_runs:
        raise SystemExit("no top-level coverage data to map the unit runs onto")
    targets = {}
    for path in paths:
        name = Path(path).name
        if not name.startswith("unit_"):
            continue
        unit = name[len("unit_"):].split(".")[0]
        if unit not in targets:
            targets[unit] = unit_top(top_runs[0], unit)
            if targets[unit] is None:
                raise SystemExit(f"{top_runs[0]}: no instance of qh_{unit} to map its unit runs onto")
        source = unit_top(path, unit)
        if source is None:
            raise SystemExit(f"{path}: no points of qh_{unit}")
        lines = []
        for number, text in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
            if not text.startswith("C '"):
                lines.append(text)
                continue
            items, count = point_fields(text)
            if items is None:
                raise SystemExit(f"{path}:{number}: line not understood")
            for item in items:
                if item[0] == "h" and (item[1] == source or item[1].startswith(source + ".")):
                    item[1] = targets[unit] + item[1][len(source):]
            lines.append("C '" + "".join("\x01" + k + "\x02" + v for k, v in items) + "' " + count)
        (outdir / name).write_text("\n".join(lines) + "\n")
        print(f"{name}: {source} mapped onto {targets[unit]}")
    return 0


def percent(pair):
    total, hit = pair
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info")
    parser.add_argument("--dat")
    parser.add_argument("--remap", metavar="OUTDIR",
                        help="write the unit runs among DATA under the top-level hierarchy and stop")
    parser.add_argument("data", nargs="*", metavar="DATA")
    args = parser.parse_args()
    if args.remap:
        return remap(args.data, args.remap)
    if not args.info or not args.dat:
        parser.error("--info and --dat are required")

    lines, branches = read_info(args.info)
    if not lines:
        print("no RTL lines in the coverage data")
        return 1
    failed = []
    print(f"{'unit':10} {'lines':>16} {'branches':>16}")
    overall_lines, overall_branches = [0, 0], [0, 0]
    for unit in sorted(set(lines) | set(branches)):
        for total, pair in ((overall_lines, lines[unit]), (overall_branches, branches[unit])):
            total[0] += pair[0]
            total[1] += pair[1]
        row = [unit]
        for kind, pair in (("lines", lines[unit]), ("branches", branches[unit])):
            row.append(f"{pair[1]:6}/{pair[0]:<6} {percent(pair):5.1f} %")
            if pair[0] and percent(pair) < TARGET:
                failed.append(f"{unit} {kind}")
        print(f"{row[0]:10} {row[1]} {row[2]}")
    print(f"{'design':10} {overall_lines[1]:6}/{overall_lines[0]:<6} {percent(overall_lines):5.1f} % "
          f"{overall_branches[1]:6}/{overall_branches[0]:<6} {percent(overall_branches):5.1f} %")
    for kind, pair in (("lines", overall_lines), ("branches", overall_branches)):
        if percent(pair) < TARGET:
            failed.append(f"design {kind}")

    points = read_user_points(args.dat)
    unhit = sorted(key for key, count in points.items() if count == 0)
    print(f"{len(points) - len(unhit)} of {len(points)} cover points hit")
    for path, line, name in unhit:
        print(f"unhit cover point {name} ({path}:{line})")
    if not points:
        failed.append("no cover points in the coverage data")
    elif unhit:
        failed.append(f"{len(unhit)} cover points unhit")

    if failed:
        print(f"coverage fails, {TARGET:.0f} % wanted: {', '.join(failed)}")
        return 1
    print("coverage passes")
    return 0


if __name__ == "__main__":
    sys.exit(main())
