#!/usr/bin/env python3
"""Draw the mutant table: RTL lines picked once with shuf, one fault each."""
import argparse
import re
import subprocess
import sys
from collections import Counter
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from apply import LineError, find_line  # noqa: E402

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
    (" < ", " <= "),
    (" - ", " + "),
    (" + ", " - "),
    ("'0;", "'1;"),
    ("if (", "if (!"),
    (" ^ ", " | "),
    ("~", ""),
    (" = ", " = ~"),
]

# The last operator inverts the right-hand side, and only of a continuous
# assignment. On a blocking assignment it would also reach enum and loop
# variables.
ASSIGN_ONLY = {(" = ", " = ~")}

# With --invert-statements, a line that no operator above changes can also
# have the right-hand side of a procedural statement inverted, when that side
# is a cast or a selected signal. A bare name can be an enum or loop variable
# and a literal has its own operators, so neither is taken.
STATEMENT = re.compile(r"^(\s*(?:\w+:\s*)?[\w.]+(?:\[[^\]]*\])*\s*<?=\s*)(\w+'\(|\w+(?:\.\w+)*\[|\w+\.\w)")

# A drawn line must be the only one with its text this close, so that the
# line can still be found after edits above it
NEAR = 40

CONTROL = re.compile(
    r"valid|ready|state|ptr|count|credit|full|empty|lock|pop|push|start|done|"
    r"toggle|release|head|tail|busy|live|claim|dead|marker|active|lock|sel|"
    r"overdue|squash|pend|take")
SKIP = re.compile(r"^\s*(//|`|for\s*\(|assert|assume|cover|a_\w+\s*:|import|module|endmodule|localparam|parameter)")


def unique_near(lines, number):
    text = lines[number - 1].strip()
    near = lines[max(0, number - 1 - NEAR):number + NEAR]
    return sum(1 for other in near if other.strip() == text) == 1


def candidates(files, invert_statements=False):
    rows = []
    for path in files:
        in_assert = False
        in_reset = False
        lines = Path(path).read_text().splitlines()
        for number, text in enumerate(lines, 1):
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
            if SKIP.match(text) or not unique_near(lines, number):
                continue
            for old, new in OPERATORS:
                if (old, new) in ASSIGN_ONLY and not text.lstrip().startswith("assign "):
                    continue
                if old in text:
                    kind = "control" if CONTROL.search(text) else "data"
                    rows.append((path, number, text, old, new, kind))
                    break
            else:
                statement = STATEMENT.match(text) if invert_statements else None
                if statement and text.rstrip().endswith(";"):
                    kind = "control" if CONTROL.search(text) else "data"
                    head = statement[1]
                    rows.append((path, number, text, head, head + "~", kind))
    return rows


def changed_lines(path, commit):
    """Line numbers of path that were added or changed since commit."""
    diff = subprocess.run(["git", "diff", "-U0", commit, "--", path],
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, length = int(hunk[1]), int(hunk[2] or 1)
        numbers.update(range(start, start + length))
    return numbers


def current_line(fields, table):
    """Line of an existing row in the file as it is now, or its recorded line."""
    row_id, path, line, old = fields[0], fields[1], int(fields[2]), fields[4]
    try:
        lines = Path(path).read_text().splitlines()
        return find_line(lines, line, old, row_id, path, table) + 1
    except (LineError, OSError):
        return line


def shuffled(rows, seed):
    keys = "\n".join(f"{i}" for i in range(len(rows))) + "\n"
    out = subprocess.run(
        ["shuf", "--random-source=/dev/zero" if seed is None else f"--random-source={seed}"],
        input=keys, capture_output=True, text=True, check=True).stdout.split()
    return [rows[int(k)] for k in out]


def by_kind(rows, count):
    control = [r for r in rows if r[5] == "control"]
    data = [r for r in rows if r[5] == "data"]
    # Half on control lines, the other kind fills in where one runs short
    take_control = min(len(control), count - count // 2)
    take_data = min(len(data), count - take_control)
    take_control = min(len(control), count - take_data)
    return control[:take_control] + data[:take_data]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed-file", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--table", required=True)
    parser.add_argument("--per-file", type=int, default=0,
                        help="rows for every file, as far as it has candidate lines")
    parser.add_argument("--quota", action="append", default=[], metavar="FILE=N",
                        help="rows for one file, in place of --per-file")
    parser.add_argument("--since", metavar="ID",
                        help="first row of this draw; its rows already in the table count "
                             "toward the quotas")
    parser.add_argument("--until", metavar="ID",
                        help="last row of the draw given by --since, when later draws follow it")
    parser.add_argument("--changed-since", metavar="COMMIT",
                        help="draw only lines added or changed since this commit")
    parser.add_argument("--invert-statements", action="store_true",
                        help="also invert the right-hand side of a procedural statement that "
                             "no other operator changes")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    table = Path(args.table)
    taken = set()
    existing = []
    if table.exists():
        for line in table.read_text().splitlines()[1:]:
            fields = line.split("\t")
            existing.append(fields)
            taken.add((fields[1], current_line(fields, args.table)))

    rows = [r for r in candidates(args.files, args.invert_statements) if (r[0], r[1]) not in taken]
    if args.changed_since:
        changed = {path: changed_lines(path, args.changed_since) for path in args.files}
        rows = [r for r in rows if r[1] in changed[r[0]]]
    rows = shuffled(rows, args.seed_file)

    # Rows of this draw already in the table count toward its quotas and count
    last = max((int(f[0].lstrip("M")) for f in existing), default=0)
    first = int(args.since.lstrip("M")) if args.since else last + 1
    until = int(args.until.lstrip("M")) if args.until else last
    have = Counter(f[1] for f in existing if first <= int(f[0].lstrip("M")) <= until)

    # Per-file quotas first, then the rest of the count over all files
    picked = []
    if args.per_file or args.quota:
        quota = {path: args.per_file for path in args.files}
        for item in args.quota:
            path, count = item.rsplit("=", 1)
            quota[path] = int(count)
        for path in args.files:
            own = [r for r in rows if r[0] == path]
            picked += by_kind(own, max(0, quota[path] - have[path]))
    rest = [r for r in rows if r not in picked]
    picked += by_kind(rest, max(0, args.count - sum(have.values()) - len(picked)))

    with table.open("a" if existing else "w") as out:
        if not existing:
            out.write("id\tfile\tline\tkind\told\tnew\ttest\n")
        for index, (path, number, text, old, new, kind) in enumerate(picked, last + 1):
            mutated = text.replace(old, new, 1)
            out.write(f"M{index:02d}\t{path}\t{number}\t{kind}\t{text.strip()}\t{mutated.strip()}\t-\n")
    print(f"{len(picked)} rows added to {table}", file=sys.stderr)


if __name__ == "__main__":
    main()
