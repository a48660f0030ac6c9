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


def percent(pair):
    total, hit = pair
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--dat", required=True)
    args = parser.parse_args()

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
