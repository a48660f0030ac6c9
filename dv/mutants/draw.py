#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/mutants.tsv; a later draw only adds rows."""
import argparse
import re
import subprocess
import sys
from pathlib import Path

HEADER = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
NOTICE = "# Deliberate test bugs. Each row is applied by dv/mutants/run.py to a copy of the tree, never to the product."

# Fixed operator list, in order of preference
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" >= ", " > "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"!(?=[\w(])", ""),
    (r"~(?=[\w(])", ""),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![\w'])'0(?!\w)", "'1"),
    (r"(?<![\w'])'1(?!\w)", "'0"),
    (r"\bif \(", "if (!"),
]

# Right-hand side forced to zero, for plain moves that carry none of the operators above
STUCK = re.compile(r"^(\s*(?:assign\s+)?[\w.\[\]: +-]+?\s*<?=\s*)([^;]+)(;.*)$")

CONTROL_WORDS = (
    "valid|ready|state|busy|full|empty|count|credit|grant|gnt|pin|pins|req|ack|nak|head|tail|ptr|"
    "pending|stall|done|start|go|enable|en|retry|replay|free|alloc|hit|miss|up|sel|wait|issue|timer|"
    "lock|flush|running|active|owner|err|error|drop|fire|push|pop|wr|rd|we|re|hold|kill|abort")
CONTROL_NAME = re.compile(rf"(^|_)({CONTROL_WORDS})(_|$|\d)")
CONDITION = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?(?:if|unique\s+case|priority\s+case|case[zx]?)\s*\(")
# Reset conditions are left alone, because a design held in reset fails every test at once
SKIP = re.compile(r"\b(assert|assume|cover|property|disable|for|foreach|while|repeat|rst_n|por_n)\b|\$\w+")

# Every unit tested at the top level runs the whole top list until a single test is known to cover it
TESTS = {
    "ctx": "unit-ctx",
    "link": "unit-link",
    "host": "unit-host",
    "cq": "unit-host",
    "rel": "unit-rel",
    "tpt": "unit-tpt",
    "reseq": "unit-reseq",
    "resp": "unit-resp",
    "sq": "top-all",
    "tx": "top-all",
    "rx": "top-all",
    "place": "top-all",
}


def unit_files(unit):
    listing = Path("rtl", unit, f"{unit}.f")
    return [Path(line.strip()) for line in listing.read_text().splitlines()
            if line.strip().endswith(".sv")]


def logic_lines(path):
    """Yield (number, text) for single-line statements inside always blocks, functions and assigns."""
    depth = None
    in_function = False
    in_ifdef = 0
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = text.split("//")[0].rstrip()
        if re.match(r"\s*`if(n)?def\b", code):
            in_ifdef += 1
        if re.match(r"\s*`endif\b", code):
            in_ifdef -= 1
            continue
        if in_ifdef:
            continue

        starts = bool(re.match(r"\s*(always_ff|always_comb|always_latch|always)\b", code))
        if re.match(r"\s*function\b", code):
            in_function = True
        if starts:
            depth = 0
        inside = depth is not None or in_function
        if depth is not None:
            depth += len(re.findall(r"\b(begin|case[zx]?)\b", code))
            depth -= len(re.findall(r"\b(end|endcase)\b", code))
            if depth <= 0 and (not starts or code.endswith(";") or depth < 0):
                depth = None
        if re.match(r"\s*endfunction\b", code):
            in_function = False
            continue

        if re.match(r"\s*assign\b", code) and code.endswith(";"):
            yield number, text
        elif inside and not starts:
            stripped = code.strip()
            complete = stripped.endswith(";") or (CONDITION.match(code) and stripped.endswith("begin"))
            if complete and not re.match(r"(return|function|automatic|logic|int|end\b|else\s*begin)", stripped):
                yield number, text


def enum_names(paths):
    """Variables and struct fields of enum type, which Verilator refuses to assign from '0."""
    texts = [path.read_text() for path in paths if path.exists()]
    types = {name for text in texts for name in re.findall(r"typedef\s+enum\b[^;{]*{[^}]*}\s*(\w+)\s*;", text)}
    if not types:
        return set()
    pattern = re.compile(rf"\b(?:{'|'.join(sorted(types))})\s+(\w+)")
    return {name for text in texts for name in pattern.findall(text)}


def mutate(code, enums):
    for pattern, replacement in OPERATORS:
        if len(re.findall(pattern, code)) == 1:
            return re.sub(pattern, lambda _: replacement, code, count=1)
    match = STUCK.match(code)
    if not match or match.group(2).strip() in ("'0", "0") or re.fullmatch(r"[A-Z][A-Z0-9_]*", match.group(2).strip()):
        return None
    if set(re.findall(r"\w+", match.group(1))) & enums:
        return None
    return match.group(1) + "'0" + match.group(3)


def flag_names(path):
    """Names declared as one bit, or as arrays of one bit: such targets are flags."""
    names = set()
    for line in path.read_text().splitlines():
        match = re.match(r"\s*(?:(?:input|output)\s+)?(?:logic|bit)\s+(?!\[)([^;=/]*)", line)
        if match:
            declared = re.sub(r"\[[^\]]*\]", "", match.group(1))
            names.update(name.strip() for name in declared.split(",") if name.strip().isidentifier())
    return names


def kind_of(code, flags):
    if CONDITION.match(code) or " ? " in code:
        return "control"
    target = re.split(r"<?=", code.replace("assign", "", 1), maxsplit=1)[0]
    base = re.sub(r"\[.*", "", target).strip()
    if base in flags:
        return "control"
    names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", target))
    return "control" if any(CONTROL_NAME.search(name.lower()) for name in names) else "data"


def candidates(units, taken):
    pool = {"control": [], "data": []}
    packages = sorted(Path("rtl").glob("*/*.sv"))
    enums = enum_names(packages)
    for unit in units:
        for path in unit_files(unit):
            if not path.exists():
                print(f"{path} is listed in rtl/{unit}/{unit}.f but missing", file=sys.stderr)
                continue
            flags = flag_names(path)
            for number, text in logic_lines(path):
                code = text.split("//")[0].rstrip()
                if SKIP.search(code) or (str(path), str(number)) in taken:
                    continue
                mutated = mutate(code, enums)
                if mutated is None:
                    continue
                pool[kind_of(code, flags)].append((f"{path}:{number}", unit, path, number, code, mutated))
    return pool


def shuffle(keys, count, seed):
    # A fixed key stream makes shuf repeatable while it stays ordinary shuf
    source = f"<(openssl enc -aes-256-ctr -pass pass:{seed} -nosalt < /dev/zero 2> /dev/null)"
    result = subprocess.run(["bash", "-c", f"shuf -n {count} --random-source={source}"],
                            input="\n".join(keys) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", required=True)
    args = parser.parse_args()

    table = Path(args.table)
    lines = table.read_text().splitlines() if table.exists() else [NOTICE, "\t".join(HEADER)]
    rows = [line.split("\t") for line in lines if line and not line.startswith("#")][1:]
    taken = {(row[2], row[3]) for row in rows}
    next_id = 1 + max((int(row[0][1:]) for row in rows), default=0)

    pool = candidates(args.units, taken)
    added = [f"# Drawn with seed {args.seed} from units {' '.join(args.units)}"]
    for kind in ("control", "data"):
        want = (args.count + (kind == "control")) // 2
        entries = {entry[0]: entry for entry in pool[kind]}
        for key in shuffle(sorted(entries), want, args.seed + "-" + kind):
            _, unit, path, number, code, mutated = entries[key]
            added.append("\t".join([f"M{next_id:02d}", unit, str(path), str(number), kind,
                                    code.strip(), mutated.strip(), TESTS[unit]]))
            next_id += 1

    table.write_text("\n".join(lines + added) + "\n")
    print(f"{len(added) - 1} rows added to {table} "
          f"(pool: {len(pool['control'])} control, {len(pool['data'])} data)", file=sys.stderr)


if __name__ == "__main__":
    main()
