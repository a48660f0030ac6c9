#!/usr/bin/env python3
"""Run every formal/*/*.sby, each task with a wall-clock limit, and fail on anything but PASS."""
import argparse
import concurrent.futures
import re
import subprocess
import sys
import time
from pathlib import Path


def read_sby(path):
    """Tasks, and the mode and depth of each task, from the [tasks] and [options] sections."""
    section = None
    tasks = []
    options = []
    for text in path.read_text().splitlines():
        text = text.split("#", 1)[0].strip()
        if not text:
            continue
        match = re.fullmatch(r"\[(\w+)\]", text)
        if match:
            section = match.group(1)
        elif section == "tasks":
            tasks.append(text.split()[0].rstrip(":"))
        elif section == "options":
            options.append(text)
    plans = {}
    for task in tasks or [""]:
        mode, depth = None, None
        for text in options:
            label, _, rest = text.partition(":")
            if rest and label.strip() not in (task, ""):
                continue
            fields = (rest if rest else text).split()
            if fields[0] == "mode":
                mode = fields[1]
            elif fields[0] == "depth":
                depth = int(fields[1])
        plans[task] = (mode, depth)
    return plans


def kind(mode, depth):
    if mode == "prove":
        return f"full, induction depth {depth}"
    if mode == "bmc":
        return f"bounded to depth {depth}"
    if mode == "cover":
        return f"cover to depth {depth}"
    return f"mode {mode}, depth {depth}"


def run_task(sby, task, build, limit):
    name = f"{sby.parent.name}/{sby.stem}" + (f"_{task}" if task else "")
    workdir = build / name
    log = build / f"{name}.log"
    workdir.parent.mkdir(parents=True, exist_ok=True)
    command = ["sby", "-f", "-d", str(workdir.resolve()), sby.name] + ([task] if task else [])
    start = time.time()
    try:
        with open(log, "wb") as out:
            subprocess.run(command, cwd=sby.parent, stdin=subprocess.DEVNULL, stdout=out,
                           stderr=subprocess.STDOUT, timeout=limit)
    except subprocess.TimeoutExpired:
        return name, f"TIMEOUT after {limit} s", time.time() - start
    status = workdir / "status"
    result = status.read_text().split()[0] if status.exists() and status.read_text().strip() else "ERROR"
    return name, result, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--limit", type=int, default=900, help="seconds per task")
    parser.add_argument("files", nargs="*", type=Path)
    args = parser.parse_args()

    files = args.files or sorted(Path("formal").glob("*/*.sby"))
    if not files:
        print("no proofs in formal/")
        return 1
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)

    jobs = []
    for sby in files:
        for task, (mode, depth) in read_sby(sby).items():
            jobs.append((sby, task, kind(mode, depth)))
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_task, sby, task, build, args.limit): label for sby, task, label in jobs}
        for future in concurrent.futures.as_completed(futures):
            name, result, seconds = future.result()
            failed += result != "PASS"
            print(f"{name:24} {result:8} {futures[future]:28} {seconds:5.0f} s", flush=True)
    print(f"{len(jobs) - failed} proofs passed, {failed} not passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
