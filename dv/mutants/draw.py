#!/usr/bin/env python3
"""Draw the mutant table: RTL lines picked once with shuf, one fault each."""
import argparse
import re
import subprocess
import sys
from pathlib import Path

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + 1'b1", " + 1'b0"),
    (" - 1'b1", " - 1'b0"),
    ("1'b1;", "1'b0;"),
    ("1'b0;", "1'b1;"),
    (" & ", " | "),
    (" | ", " & "),
    (" >= ", " > "),
    (" > ", " >= "),
    ("(!", "("),
    ("= !", "= "),
]

CONTROL = re.compile(
    r"valid|ready|state|ptr|count|credit|full|empty|lock|pop|push|start|done|"
    r"toggle|release|head|tail|busy|live|claim|dead|marker|active|lock|sel|"
    r"overdue|squash|pend|take")
SKIP = re.compile(r"^\s*(//|`|assert|assume|cover|a_\w+\s*:|import|module|endmodule|localparam|parameter)")


def candidates(files):
    rows = []
    for path in files:
        in_assert = False
        in_reset = False
        for number, text in enumerate(Path(path).read_text().splitlines(), 1):
            # Reset branches only load constants, skip them and the reset test
            if "rst_n" in text:
                in_reset = "if (!rst_n)" in text
                continue
            if in_reset:
                if "end else" in text:
                    in_reset = False
                continue
            if "`ifndef SYNTHESIS" in text:
                in_assert = True
            if in_assert:
                if "`endif" in text:
                    in_assert = False
                continue
            if SKIP.match(text):
                continue
            for old, new in OPERATORS:
                if old in text:
                    kind = "control" if CONTROL.search(text) else "data"
                    rows.append((path, number, text, old, new, kind))
                    break
    return rows


def shuffled(rows, seed):
    keys = "\n".join(f"{i}" for i in range(len(rows))) + "\n"
    out = subprocess.run(
        ["shuf", "--random-source=/dev/zero" if seed is None else f"--random-source={seed}"],
        input=keys, capture_output=True, text=True, check=True).stdout.split()
    return [rows[int(k)] for k in out]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed-file", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--table", required=True)
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    table = Path(args.table)
    taken = set()
    existing = []
    if table.exists():
        for line in table.read_text().splitlines()[1:]:
            fields = line.split("\t")
            existing.append(fields)
            taken.add((fields[1], fields[2]))

    rows = [r for r in candidates(args.files) if (r[0], str(r[1])) not in taken]
    rows = shuffled(rows, args.seed_file)
    half = args.count // 2
    picked = [r for r in rows if r[5] == "control"][:half]
    picked += [r for r in rows if r[5] == "data"][:args.count - half]

    with table.open("a" if existing else "w") as out:
        if not existing:
            out.write("id\tfile\tline\tkind\told\tnew\ttest\n")
        for index, (path, number, text, old, new, kind) in enumerate(picked, len(existing) + 1):
            mutated = text.replace(old, new, 1)
            out.write(f"M{index:02d}\t{path}\t{number}\t{kind}\t{text.strip()}\t{mutated.strip()}\t-\n")
    print(f"{len(picked)} rows added to {table}", file=sys.stderr)


if __name__ == "__main__":
    main()
