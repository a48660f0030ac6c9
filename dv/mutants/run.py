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
# Verilator numbers the temporaries of its DFG pass across the whole design, which would change
# every C++ file when one line changes. Its grouping of small C++ files follows the job count unless
# fixed, so every copy gets the same eight groups whatever its job count.
STABLE = "-fno-dfg --output-groups 8"
UNIT_TIMEOUT = 300
TOP_TIMEOUT = 1200
PROOF_TIMEOUT = 900


def read_table(path):
    lines = [line for line in Path(path).read_text().splitlines() if line and not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:]]


def known_failures():
    path = Path("dv/tests/cases/known_fail.list")
    if not path.exists():
        return set()
    return {line.split()[0] for line in path.read_text().splitlines() if line.strip() and not line.startswith("#")}


def top_runs(test):
    """Runs of dv/tests/cases/top.list named by test: a name, name.seed, or all."""
    name_wanted, _, seed_wanted = test.partition(".")
    skipped = known_failures()
    runs = []
    for line in Path("dv/tests/cases/top.list").read_text().splitlines():
        fields = line.split()
        if not fields or line.startswith("#"):
            continue
        name, seed, extra = fields[0], fields[1], fields[2:]
        if name_wanted not in ("all", name) or seed_wanted not in ("", seed):
            continue
        # A run that already fails would kill every row it is given
        if f"{name}.{seed}" in skipped:
            continue
        runs.append((f"{name}.{seed}", [f"+test={name}", f"+verilator+seed+{seed}"] + extra))
    return runs


def plan(row, order):
    """Simulator target and the runs that make up the row's test, shortest first when timed."""
    scope, name = row["test"].split("-", 1)
    if scope == "unit":
        return f"build/dv/unit/{name}/sim", [(f"unit_{name}", ["+verilator+seed+1"])], UNIT_TIMEOUT
    runs = sorted(top_runs(name), key=lambda run: order.get(run[0], float("inf")))
    return "build/dv/top/sim", runs, TOP_TIMEOUT


def read_order(path):
    """Seconds each top-level run takes on the unmodified tree (name.seed, tab, seconds)."""
    if not path:
        return {}
    order = {}
    for line in Path(path).read_text().splitlines():
        if line and not line.startswith("#"):
            name, seconds = line.split("\t")[:2]
            order[name] = float(seconds)
    return order


def apply(row, copy):
    """Place the new text on the row's line, or on the one line of the file that holds the old text."""
    path = copy / row["file"]
    if not path.exists():
        return "line gone: file removed"
    lines = path.read_text().split("\n")
    drawn = int(row["line"]) - 1
    if 0 <= drawn < len(lines) and lines[drawn].strip() == row["old"]:
        number = drawn
    else:
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return "line gone: old text not in file"
        if len(matches) > 1:
            return f"line gone: old text on {len(matches)} lines"
        number = matches[0]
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
    status = apply(row, copy) or ""
    return ("line-gone", status) if status.startswith("line gone") else ("applies", status)


def read_runs(path):
    """The one test each row runs instead of the broad test of its table line."""
    tests = {}
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if fields and not line.startswith("#"):
            tests[fields[0]] = fields[1]
    return tests


def read_reasons(path):
    """Row id, tab, reason or command; a missing file is an empty list."""
    reasons = {}
    if Path(path).exists():
        for line in Path(path).read_text().splitlines():
            if line and not line.startswith("#"):
                identifier, reason = line.split("\t", 1)
                reasons[identifier] = reason
    return reasons


def run_proof(row, command, build):
    """A row proved equivalent by a tool: its command must exit zero within the limit."""
    log = build / f"{row['id']}-proof.log"
    start = time.time()
    try:
        with open(log, "wb") as out:
            result = subprocess.run(command, shell=True, stdin=subprocess.DEVNULL, stdout=out,
                                    stderr=subprocess.STDOUT, timeout=PROOF_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "timeout", f"proof over {PROOF_TIMEOUT} s"
    if result.returncode != 0:
        return "not-proved", f"exit {result.returncode}, see {log}"
    return "proved", f"{time.time() - start:.0f} s"


def copy_tree(copy):
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for name in TREE:
        if Path(name).is_dir():
            shutil.copytree(name, copy / name)
        elif Path(name).exists():
            shutil.copy2(name, copy / name)


def prune(copy):
    """A finished copy keeps only its logs: every copy with its objects takes over half a gigabyte."""
    for path in copy.iterdir() if copy.is_dir() else []:
        if path.is_dir():
            shutil.rmtree(path, ignore_errors=True)
        elif not path.name.endswith(".log"):
            path.unlink(missing_ok=True)


def make_env(build, cache):
    """The copy gets its own make, free of any flags or build folder of the caller."""
    env = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    if cache and shutil.which("ccache"):
        # Every copy sits at the same depth under the build folder and gets the same flags, so a
        # C++ file that the row's fault leaves alone hits the cache that the unmodified copy filled.
        # The caller's store is used when it names one (CI keeps one for all its builds).
        root = build.resolve()
        store = Path(os.environ.get("CCACHE_DIR") or root / "ccache").resolve()
        env.update(OBJCACHE="ccache", CCACHE_DIR=str(store), CCACHE_BASEDIR=str(root),
                   CCACHE_NOHASHDIR="1", CCACHE_TEMPDIR=str(store / "tmp"))
        env.setdefault("CCACHE_MAXSIZE", "8G")
    return env


def make_sim(copy, sim, jobs, opt, env):
    # No coverage counters in the copies, which only need to pass or fail
    make = ["make", "-C", str(copy), "BUILD=build", f"JOBS={jobs}", f"DV_OPT={opt}", f"DV_EXTRA={STABLE}",
            "DV_COV=", sim]
    if Path("/usr/bin/time").exists():
        make = ["/usr/bin/time", "-f", "build cpu %U s user %S s system, %M KB peak"] + make
    built = subprocess.run(make, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, env=env)
    (copy / f"build-{Path(sim).parent.name}.log").write_bytes(built.stdout)
    return built.returncode == 0 and (copy / sim).exists()


def build_base(sim, build, jobs, opt, env):
    """Unmodified copy of the tree, built first so that the rows find its objects in the cache."""
    start = time.time()
    ok = make_sim(build / "base", sim, jobs, opt, env)
    return ok, time.time() - start


def run_row(row, build, jobs, order_file, opt, env, all_runs):
    try:
        return run_copy(row, build, jobs, order_file, opt, env, all_runs)
    finally:
        prune(build / row["id"])


def run_copy(row, build, jobs, order_file, opt, env, all_runs):
    copy = build / row["id"]
    copy_tree(copy)
    note = apply(row, copy) or ""
    if note.startswith("line gone"):
        return "line-gone", note

    sim, runs, limit = plan(row, {})
    if not runs:
        return "no-run", f"no runs for {row['test']}"
    if row["test"] == "top-all" and not all_runs:
        return "no-run", "no named run in runs.txt"
    start = time.time()
    if not make_sim(copy, sim, jobs, opt, env):
        return "no-build", note
    note = f"{note} build {time.time() - start:.0f} s".strip()

    # Run times are read only now, so that they can be measured while the rows build
    sim, runs, limit = plan(row, read_order(order_file))
    timed_out = []
    for name, args in runs:
        outcome = run_test(copy, sim, name, args, limit)
        if outcome == "timeout":
            # Not a kill, but a later run of the row may still kill it
            timed_out.append(name)
        elif outcome == "fail":
            return "killed", f"{name} {note}".strip()
    if timed_out:
        return "timeout", f"{' '.join(timed_out)} {note}".strip()
    return "survived", note


def run_test(copy, sim, name, args, limit):
    """One run of a built copy: pass, fail (FAIL printed, no PASS or a non-zero exit) or timeout."""
    log = copy / f"{name}.log"
    try:
        with open(log, "wb") as out:
            result = subprocess.run([f"./{sim}", "+verilator+rand+reset+2"] + args, cwd=copy,
                                    stdin=subprocess.DEVNULL, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=limit)
    except subprocess.TimeoutExpired:
        return "timeout"
    text = log.read_text(errors="replace")
    if result.returncode != 0 or not re.search(r"^PASS", text, re.M) or re.search(r"^FAIL", text, re.M):
        return "fail"
    return "pass"


def timed(function, *args):
    start = time.time()
    status, note = function(*args)
    return status, f"{note} {time.time() - start:.0f} s".strip()


def test_results(logs):
    """Results that make test left for the unmodified tree, kept only when newer than every source."""
    logs = Path(logs)
    results = {}
    if not logs.is_dir():
        return results
    sources = [path for name in TREE for path in ([Path(name)] if Path(name).is_file() else Path(name).rglob("*"))
               if path.is_file() and Path("dv/mutants") not in path.parents]
    newest = max(path.stat().st_mtime for path in sources)
    for path in logs.glob("*.result"):
        if path.stat().st_mtime > newest:
            results[path.stem] = "pass" if path.read_text().strip() == "PASS" else "fail"
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--units", nargs="*", help="only the rows of these units (default: every row)")
    parser.add_argument("--ids", nargs="*", help="only these rows")
    parser.add_argument("--runs", default="dv/mutants/runs.txt")
    parser.add_argument("--proofs", default="dv/mutants/proofs.tsv")
    parser.add_argument("--known", default="dv/mutants/known_survivors.tsv")
    parser.add_argument("--jobs", type=int, default=os.cpu_count(),
                        help="rows, base runs and base compile jobs at once (default: every core)")
    parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs of each row's build")
    parser.add_argument("--opt", default="-O0",
                        help="C++ optimization of the row builds; compile time dominates a short test")
    parser.add_argument("--no-cache", action="store_true",
                        help="build every row from scratch, without ccache or the unmodified copy")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--test-logs", default="build/dv/logs",
                        help="logs of make test, whose results for the unmodified tree are used when newer "
                        "than the sources")
    parser.add_argument("--check", action="store_true", help="only check that each row still applies")
    parser.add_argument("--all-runs", action="store_true",
                        help="let a row without a named run try every run of top.list (to find its killing run)")
    parser.add_argument("--order", help="run times of the top-level runs, so that a row's runs go shortest "
                        "first and the first run that kills it is the shortest that does")
    args = parser.parse_args()

    rows = read_table(args.table)
    tests = read_runs(args.runs)
    for row in rows:
        row["test"] = tests.get(row["id"], row["test"])
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    elif args.units is not None:
        rows = [row for row in rows if row["unit"] in args.units]
    if not rows:
        print("no mutant rows selected")
        return 1

    waivers = read_reasons(args.waivers)
    proofs = read_reasons(args.proofs)
    known = read_reasons(args.known)
    if len(waivers) > 2:
        print(f"{len(waivers)} waivers in {args.waivers}, at most two are allowed")
        return 1

    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    start = time.time()
    env = make_env(build, not args.no_cache)
    cached = not args.check and "OBJCACHE" in env
    tested = {} if args.check else test_results(args.test_logs)
    results = {}

    proof_runs = {}

    def report(row, status, note, base_runs):
        if status == "survived" and row["id"] in proofs and not args.check:
            status, proof_note = proof_runs[row["id"]]() if row["id"] in proof_runs else \
                run_proof(row, proofs[row["id"]], build)
            note = f"{note}, {proof_note}"
        if status == "survived" and row["id"] in waivers:
            status = "waived"
        elif status == "survived" and row["id"] in known:
            status = "known"
        first_run = note.split()[0] if note else ""
        if status == "killed" and first_run in base_runs and base_runs[first_run]() != "pass":
            status, note = "no-run", f"{first_run} does not pass on the unmodified tree"
        results[row["id"]] = (status, note)
        print(f"{row['id']} {row['unit']:6} {status:9} {row['test']:12} "
              f"{row['file']}:{row['line']} {note}".rstrip(), flush=True)

    if args.check:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = {pool.submit(check_row, row, build): row for row in rows}
            for future in concurrent.futures.as_completed(futures):
                report(futures[future], *future.result(), {})
    else:
        # Rows wait only for the unmodified build of their own simulator, so the unit rows run
        # while the top-level copy still compiles. Every row, base run and base build takes from
        # one pool of cores.
        by_sim = {}
        for row in rows:
            by_sim.setdefault(plan(row, {})[0], []).append(row)
        base_runs = {}
        row_futures = {}
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool, \
                concurrent.futures.ThreadPoolExecutor(max_workers=len(by_sim) + len(proofs)) as base_pool:

            def start_rows(sim):
                # A row's one named run must pass on the unmodified tree, or its kill would mean
                # nothing. What make test already ran there is not run again.
                for row in by_sim[sim]:
                    _, runs, limit = plan(row, {})
                    if len(runs) != 1 or runs[0][0] in base_runs:
                        continue
                    name = runs[0][0]
                    if name in tested:
                        base_runs[name] = (lambda outcome: lambda: outcome)(tested[name])
                    elif cached:
                        future = pool.submit(run_test, build / "base", sim, *runs[0], limit)
                        base_runs[name] = future.result
                for row in by_sim[sim]:
                    future = pool.submit(timed, run_row, row, build, args.build_jobs, args.order, args.opt,
                                         env, args.all_runs)
                    row_futures[future] = row

            # A proof takes minutes, so it starts at once and its result is used if the row survives
            for row in rows:
                if row["id"] in proofs:
                    proof_runs[row["id"]] = base_pool.submit(run_proof, row, proofs[row["id"]], build).result

            if cached:
                copy_tree(build / "base")
                # Top-level build first with every core, the unit builds alongside it
                base_futures = {base_pool.submit(build_base, sim, build,
                                                 args.jobs if "top" in sim else args.build_jobs,
                                                 args.opt, env): sim
                                for sim in sorted(by_sim, key=lambda sim: "unit" in sim)}
                for future in concurrent.futures.as_completed(base_futures):
                    ok, seconds = future.result()
                    sim = base_futures[future]
                    print(f"base   {'built' if ok else 'no-build':9} {sim} {seconds:.0f} s", flush=True)
                    if not ok:
                        print("the unmodified tree does not build")
                        for pending in row_futures:
                            pending.cancel()
                        return 1
                    start_rows(sim)
            else:
                for sim in by_sim:
                    start_rows(sim)

            for future in concurrent.futures.as_completed(list(row_futures)):
                row = row_futures[future]
                try:
                    status, note = future.result()
                except Exception as error:
                    status, note = "no-run", str(error)
                report(row, status, note, base_runs)
        # After the pools have closed, so that no base run is still using the copy
        prune(build / "base")

    summary = build / "results.tsv"
    summary.write_text("".join(f"{row['id']}\t{row['unit']}\t{results[row['id']][0]}\t{row['test']}\t"
                               f"{results[row['id']][1]}\n" for row in rows))
    if args.check:
        gone = sum(1 for status, _ in results.values() if status == "line-gone")
        print(f"{len(rows) - gone} rows apply, {gone} lines gone")
        return 1 if gone else 0
    counts = {name: sum(1 for status, _ in results.values() if status == name)
              for name in ("killed", "proved", "waived", "known")}
    passed = counts["killed"] + counts["proved"] + counts["waived"]
    failed = len(rows) - passed - counts["known"]
    print(f"{len(rows)} rows: {counts['killed']} killed, {counts['proved']} proved equivalent, "
          f"{counts['waived']} waived, {counts['known']} surviving as listed known issues, {failed} failed "
          f"({time.time() - start:.0f} s)")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
