#!/usr/bin/env python3
"""Apply each mutant row to its own copy of the tree, build its test there and classify the result."""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

TREE = ["rtl", "dv", "syn", "include", "Makefile"]
UNIT_TIMEOUT = 300
TOP_TIMEOUT = 1200


def read_table(path):
    lines = [line for line in Path(path).read_text().splitlines() if line and not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:]]


def top_runs(test):
    runs = []
    for line in Path("dv/tests/cases/top.list").read_text().splitlines():
        fields = line.split()
        if not fields or line.startswith("#"):
            continue
        name, seed, extra = fields[0], fields[1], fields[2:]
        if test in ("all", name):
            runs.append((f"{name}.{seed}", [f"+test={name}", f"+verilator+seed+{seed}"] + extra))
    return runs


def plan(row):
    """Simulator target and the runs that make up the row's test."""
    scope, name = row["test"].split("-", 1)
    if scope == "unit":
        return f"build/dv/unit/{name}/sim", [(f"unit_{name}", ["+verilator+seed+1"])], UNIT_TIMEOUT
    return "build/dv/top/sim", top_runs(name), TOP_TIMEOUT


def apply(row, copy):
    """Place the new text on the row's line; a line that moved is the nearest one holding the old text."""
    path = copy / row["file"]
    if not path.exists():
        return "line gone"
    lines = path.read_text().split("\n")
    drawn = int(row["line"]) - 1
    matches = sorted((abs(i - drawn), i) for i, text in enumerate(lines) if text.strip() == row["old"])
    if not matches or (len(matches) > 1 and matches[0][0] == matches[1][0]):
        return "line gone"
    number = matches[0][1]
    indent = re.match(r"\s*", lines[number]).group(0)
    lines[number] = indent + row["new"]
    path.write_text("\n".join(lines))
    return None if number == drawn else f"moved to line {number + 1}"


def check_row(row, build):
    """Apply the row to a copy of its own file only, to find rows whose line is gone."""
    copy = build / "check" / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    (copy / row["file"]).parent.mkdir(parents=True)
    if Path(row["file"]).exists():
        shutil.copy2(row["file"], copy / row["file"])
    status = apply(row, copy)
    return ("line-gone", "") if status == "line gone" else ("applies", status or "")


def run_row(row, build, jobs):
    copy = build / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for name in TREE:
        if Path(name).is_dir():
            shutil.copytree(name, copy / name)
        elif Path(name).exists():
            shutil.copy2(name, copy / name)

    status = apply(row, copy)
    if status == "line gone":
        return "line-gone", ""
    note = status or ""

    # The copy gets its own make, free of any flags or build folder of the caller
    env = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    sim, runs, limit = plan(row)
    if not runs:
        return "no-run", f"no runs for {row['test']}"
    built = subprocess.run(["make", "-C", str(copy), "BUILD=build", f"JOBS={jobs}", sim],
                           stdout=subprocess.PIPE, stderr=subprocess.STDOUT, env=env)
    (copy / "build.log").write_bytes(built.stdout)
    if built.returncode != 0 or not (copy / sim).exists():
        return "no-build", note

    for name, args in runs:
        log = copy / f"{name}.log"
        try:
            with open(log, "wb") as out:
                result = subprocess.run([f"./{sim}", "+verilator+rand+reset+2"] + args, cwd=copy,
                                        stdin=subprocess.DEVNULL, stdout=out, stderr=subprocess.STDOUT,
                                        timeout=limit)
        except subprocess.TimeoutExpired:
            return "timeout", f"{name} {note}".strip()
        text = log.read_text(errors="replace")
        if result.returncode != 0 or not re.search(r"^PASS", text, re.M) or re.search(r"^FAIL", text, re.M):
            return "killed", f"{name} {note}".strip()
    return "survived", note


def timed(function, *args):
    start = time.time()
    status, note = function(*args)
    return status, f"{note} {time.time() - start:.0f} s".strip()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--units", nargs="*", help="rows of these units (default: dv/mutants/in_ci.txt)")
    parser.add_argument("--ids", nargs="*", help="only these rows")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--check", action="store_true", help="only check that each row still applies")
    args = parser.parse_args()

    rows = read_table(args.table)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    else:
        units = args.units
        if units is None:
            units = [line.strip() for line in Path("dv/mutants/in_ci.txt").read_text().splitlines()
                     if line.strip() and not line.startswith("#")]
        rows = [row for row in rows if row["unit"] in units]
    if not rows:
        print("no mutant rows selected")
        return 1

    waivers = {}
    if Path(args.waivers).exists():
        for line in Path(args.waivers).read_text().splitlines():
            if line and not line.startswith("#"):
                identifier, reason = line.split("\t", 1)
                waivers[identifier] = reason
    if len(waivers) > 2:
        print(f"{len(waivers)} waivers in {args.waivers}, at most two are allowed")
        return 1

    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    start = time.time()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        if args.check:
            futures = {pool.submit(check_row, row, build): row for row in rows}
        else:
            futures = {pool.submit(timed, run_row, row, build, 1): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            try:
                status, note = future.result()
            except Exception as error:
                status, note = "no-run", str(error)
            if status == "survived" and row["id"] in waivers:
                status = "waived"
            results[row["id"]] = (status, note)
            print(f"{row['id']} {row['unit']:6} {status:9} {row['test']:12} "
                  f"{row['file']}:{row['line']} {note}".rstrip(), flush=True)

    summary = build / "results.tsv"
    summary.write_text("".join(f"{row['id']}\t{row['unit']}\t{results[row['id']][0]}\t{row['test']}\t"
                               f"{results[row['id']][1]}\n" for row in rows))
    if args.check:
        gone = sum(1 for status, _ in results.values() if status == "line-gone")
        print(f"{len(rows) - gone} rows apply, {gone} lines gone")
        return 1 if gone else 0
    killed = sum(1 for status, _ in results.values() if status in ("killed", "waived"))
    print(f"{killed} passed, {len(rows) - killed} failed ({time.time() - start:.0f} s)")
    return 0 if killed == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
