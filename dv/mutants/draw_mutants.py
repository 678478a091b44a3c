#!/usr/bin/env python3
import argparse
import re
import subprocess
from pathlib import Path

OPERATORS = [
    ("eq-ne", re.compile(r"(?<![=!<>])==(?!=)"), "!="),
    ("ne-eq", re.compile(r"!=(?!=)"), "=="),
    ("and-or", re.compile(r"&&"), "||"),
    ("or-and", re.compile(r"\|\|"), "&&"),
    ("one-zero", re.compile(r"1'b1"), "1'b0"),
    ("zero-one", re.compile(r"1'b0"), "1'b1"),
    ("plus-minus", re.compile(r"(?<=\s)\+(?=\s)"), "-"),
    ("minus-plus", re.compile(r"(?<=\s)-(?=\s)"), "+"),
    ("xor-or", re.compile(r"(?<=\s)\^(?=\s)"), "|"),
    ("bitand-bitor", re.compile(r"(?<=\s)&(?=\s)"), "|"),
    ("bitor-bitand", re.compile(r"(?<=\s)\|(?=\s)"), "&"),
    ("lt-ge", re.compile(r"(?<=\s)<(?=\s)"), ">="),
    ("gt-le", re.compile(r"(?<=\s)>(?=\s)"), "<="),
    ("not-drop", re.compile(r"!(?=[a-z_(])"), ""),
    ("if-invert", re.compile(r"\bif \((.*)\)"), None),
]

ASSERTION_WORDS = re.compile(r"\|->|\|=>|\$stable|\$past|\$error|\$fatal|assert|property")

CONTROL_WORDS = re.compile(
    r"state|valid|ready|pop|count|level|ptr|pending|apply|drain|first|last|start|"
    r"sync|srst|rst|enable|commit|wait|full|empty|busy|stall|loss|hunt|irq|sel\b")


def candidate(text):
    body = text.split("//")[0].strip()
    if not body or body.startswith(("assert", "cover", "assume", "$", "`", "import", "module", "end",
                                    "localparam", "parameter", "typedef", "input", "output")):
        return False
    return any(op[1].search(body) for op in OPERATORS)


def mutate(text):
    code, sep, comment = text.partition("//")
    for name, pattern, new in OPERATORS:
        match = pattern.search(code)
        if not match:
            continue
        if new is None:
            mutated = code[:match.start()] + f"if (!({match.group(1)}))" + code[match.end():]
        else:
            mutated = code[:match.start()] + new + code[match.end():]
        return name, mutated + sep + comment
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="dv/mutants/units.txt")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="messina")
    parser.add_argument("--unit", nargs="*", help="draw from these units only")
    parser.add_argument("--work", default="build/mutants")
    args = parser.parse_args()

    units = {}
    for line in Path(args.units).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            unit, test, *files = line.split()
            if not args.unit or unit in args.unit:
                units[unit] = (test, files)
    missing = set(args.unit or []) - set(units)
    if missing:
        parser.error(f"not in {args.units}: {' '.join(sorted(missing))}")

    table = Path(args.table)
    taken = set()
    next_id = 1
    if table.exists():
        for row in table.read_text().splitlines()[2:]:
            cols = row.split("\t")
            taken.add((cols[2], cols[3]))
            next_id = max(next_id, int(cols[0][1:]) + 1)

    pools = {"control": [], "data": []}
    for unit, (test, files) in units.items():
        for name in files:
            checks = False
            lines = Path(name).read_text().splitlines()
            for number, text in enumerate(lines, 1):
                # Assertions and elaboration checks are not design logic
                if text.strip().startswith("`ifndef SYNTHESIS"):
                    checks = True
                elif checks and text.strip().startswith("`endif"):
                    checks = False
                if checks or ASSERTION_WORDS.search(text):
                    continue
                # Parameter checks are not design logic either
                following = next((line.strip() for line in lines[number:] if line.strip()), "")
                if following.startswith(("$error", "$fatal", "$warning", "$info")):
                    continue
                if (name, str(number)) in taken or not candidate(text):
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                pools[kind].append(f"{unit}:{name}:{number}")

    rows = []
    for kind in ("control", "data"):
        want = args.count // 2 if kind == "control" else args.count - args.count // 2
        source = b"".join(args.seed.encode() + b"\n" for _ in range(100000))
        pool_file = Path(args.work) / "pool.txt"
        pool_file.parent.mkdir(parents=True, exist_ok=True)
        pool_file.write_text("\n".join(pools[kind]) + "\n")
        seed_file = Path(args.work) / "seed.bin"
        seed_file.write_bytes(source)
        drawn = subprocess.run(["shuf", "-n", str(want), f"--random-source={seed_file}", str(pool_file)],
                               capture_output=True, text=True, check=True).stdout.split()
        for entry in drawn:
            unit, name, number = entry.split(":")
            text = Path(name).read_text().splitlines()[int(number) - 1]
            operator, mutated = mutate(text)
            rows.append((unit, name, number, kind, operator, text.strip(), mutated.strip(), units[unit][0]))

    header = "# Deliberate test bugs: each row is a fault planted in a copy of the RTL by run_mutants.py.\n"
    header += "id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n"
    with table.open("a" if table.exists() else "w") as out:
        if out.tell() == 0:
            out.write(header)
        for row in rows:
            out.write(f"M{next_id:02d}\t" + "\t".join(row) + "\n")
            next_id += 1


if __name__ == "__main__":
    main()
