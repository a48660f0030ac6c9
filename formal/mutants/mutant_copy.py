#!/usr/bin/env python3
"""Write a copy of one mutant table row's file with the fault in place and its module renamed."""
import argparse
import re
import sys
from pathlib import Path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("id")
    parser.add_argument("source", help="the row's file")
    parser.add_argument("output")
    parser.add_argument("--suffix", default="_mutant", help="added to the module name")
    args = parser.parse_args()

    lines = [line for line in Path(args.table).read_text().splitlines() if line and not line.startswith("#")]
    header = lines[0].split("\t")
    rows = [dict(zip(header, line.split("\t"))) for line in lines[1:]]
    row = next((r for r in rows if r["id"] == args.id), None)
    if row is None:
        sys.exit(f"no row {args.id}")

    # Like the mutant runner, the fault goes on the one line that holds the old text
    text = Path(args.source).read_text().split("\n")
    matches = [i for i, line in enumerate(text) if line.strip() == row["old"]]
    if len(matches) != 1:
        sys.exit(f"{args.id}: old text on {len(matches)} lines of {args.source}")
    number = matches[0]
    text[number] = re.match(r"\s*", text[number]).group(0) + row["new"]

    source = "\n".join(text)
    source, renamed = re.subn(r"^module (\w+)", rf"module \g<1>{args.suffix}", source, count=1, flags=re.M)
    if not renamed:
        sys.exit(f"no module in {args.source}")
    Path(args.output).write_text(source)
    print(f"{args.id}: line {number + 1} of {args.source} is now '{row['new']}'")


if __name__ == "__main__":
    main()
