#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original unit with eqy."""
import argparse
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).parent))
from run import apply, read_table  # noqa: E402



def sources(unit, root):
    """The unit's file list with every path made absolute under root."""
    files = []
    for listing in ("rtl/common/common.f", f"rtl/{unit}/{unit}.f"):
        files += [str(root / line.strip()) for line in Path(listing).read_text().splitlines()
                  if line.strip().endswith(".sv")]
    return " ".join(files)


def induct(row, top, work, nomatch):
    """Flatten both sides, pair their registers by name and prove every output and next state equal.

    Both copies start from the same state, so a proof that one step keeps every paired signal equal
    holds for every cycle after it.
    """
    read = "read_slang --allow-toplevel-iface-ports --top " + top
    sides = {"gold": Path.cwd(), "gate": (work / "gate").resolve()}
    script = []
    for side, root in sides.items():
        # read_slang inlines the RAM wrappers, so their arrays become flops on both sides. Kept as black
        # boxes they would stop equiv_induct, which has no SAT model for them.
        script += [f"{read} {sources(row['unit'], root)}", f"hierarchy -top {top}", "proc", "flatten",
                   "memory_map", "opt_clean", f"rename {top} {side}", "design -stash " + side]
    # The nets the fault changes are left unpaired, so that only what reads them is compared
    (work / "nomatch.txt").write_text("".join(f"{name}\n" for name in nomatch))
    script += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
               f"equiv_make -blacklist {work / 'nomatch.txt'} gold gate equiv", "hierarchy -top equiv",
               "async2sync", "equiv_struct -icells", "equiv_simple -seq 2", "equiv_induct -seq 2",
               "equiv_status -assert"]
    (work / "induct.ys").write_text("\n".join(script) + "\n")
    result = subprocess.run(["yosys", "-q", "-l", str(work / "induct.log"), "-s", str(work / "induct.ys")])
    print(f"{row['id']}: {'equivalent' if result.returncode == 0 else 'not proved'} ({work / 'induct.log'})")
    return result.returncode


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("id")
    parser.add_argument("--top", help="module to compare (default qh_<unit>)")
    parser.add_argument("--nomatch", nargs="*", default=[],
                        help="nets the mutant changes only where nothing reads them")
    parser.add_argument("--method", choices=["eqy", "induct"], default="eqy",
                        help="eqy partitions, or one Yosys equivalence induction over the whole unit")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants")
    args = parser.parse_args()

    row = next(row for row in read_table(args.table) if row["id"] == args.id)
    top = args.top or f"qh_{row['unit']}"
    work = Path(args.build) / f"{row['id']}-eqy"
    shutil.rmtree(work, ignore_errors=True)
    (work / "gate").mkdir(parents=True)
    shutil.copytree("rtl", work / "gate" / "rtl")
    status = apply(row, work / "gate") or ""
    if status.startswith("line gone"):
        print(f"{row['id']}: {status}")
        return 1

    if args.method == "induct":
        return induct(row, top, work, args.nomatch)

    read = "read_slang --keep-hierarchy --allow-toplevel-iface-ports --top " + top
    # The RAM wrappers never carry a mutant, so both sides keep them as the same black boxes
    prep = f"blackbox qh_ram*\nprep -top {top}"
    nomatch = "".join(f"gold-nomatch {name}\ngate-nomatch {name}\n" for name in args.nomatch)
    (work / "mutant.eqy").write_text(
        f"[gold]\n{read} {sources(row['unit'], Path.cwd())}\n{prep}\n\n"
        f"[gate]\n{read} {sources(row['unit'], (work / 'gate').resolve())}\n{prep}\n\n"
        f"[match *]\n{nomatch}\n"
        # One partition per net rather than per bit keeps the job count near the number of nets
        "[collect *]\njoin *\n\n"
        "[strategy sat]\nuse sat\ndepth 5\n\n"
        "[strategy sby]\nuse sby\ndepth 10\nengine smtbmc bitwuzla\n")
    result = subprocess.run(["eqy", "-f", "-j", "8", "-d", str(work / "run"), str(work / "mutant.eqy")])
    print(f"{row['id']}: {'equivalent' if result.returncode == 0 else 'not proved'}")
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
