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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("id")
    parser.add_argument("--top", help="module to compare (default qh_<unit>)")
    parser.add_argument("--nomatch", nargs="*", default=[],
                        help="nets the mutant changes only where nothing reads them")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants")
    args = parser.parse_args()

    row = next(row for row in read_table(args.table) if row["id"] == args.id)
    top = args.top or f"qh_{row['unit']}"
    work = Path(args.build) / f"{row['id']}-eqy"
    shutil.rmtree(work, ignore_errors=True)
    (work / "gate").mkdir(parents=True)
    shutil.copytree("rtl", work / "gate" / "rtl")
    if apply(row, work / "gate") == "line gone":
        print(f"{row['id']}: line gone")
        return 1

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
