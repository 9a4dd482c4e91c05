#!/usr/bin/env python3
"""Plant one mutant: replace the old text by the new one on its line."""
import argparse
import re
import subprocess
import sys
from pathlib import Path

NEAR = 40


def git(*args):
    result = subprocess.run(["git", *args], capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else None


def moved_line(file, line, row_id, table):
    """Follow the line from the commit that added the row to the working tree."""
    added = git("log", "--reverse", "--format=%H", "-S", f"{row_id}\t", "--", table)
    if not added:
        return None
    diff = git("diff", "-U0", added.split()[0], "--", file)
    if diff is None:
        return None
    shift = 0
    for hunk in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", diff, re.M):
        old_start, old_len = int(hunk[1]), int(hunk[2] or 1)
        new_len = int(hunk[4] or 1)
        # A zero-length hunk inserts after old_start
        if old_len == 0:
            if old_start < line:
                shift += new_len
            continue
        if old_start + old_len <= line:
            shift += new_len - old_len
        elif old_start <= line:
            return None
    return line + shift


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("path")
    parser.add_argument("line", type=int)
    parser.add_argument("old")
    parser.add_argument("new")
    parser.add_argument("--row", help="row id, to follow the line through the git history")
    parser.add_argument("--file", help="path of the file in the repository")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()

    path = Path(args.path)
    lines = path.read_text().splitlines(keepends=True)

    def holds(index):
        return 0 <= index < len(lines) and lines[index].strip() == args.old

    index = None

    # Where the history puts the line, if the line itself was not edited
    if args.row and args.file:
        moved = moved_line(args.file, args.line, args.row, args.table)
        if moved is not None and holds(moved - 1):
            index = moved - 1

    # Otherwise the text must stand on exactly one line near the drawn one,
    # or failing that on exactly one line of the file. Two copies nearby are
    # refused, because an edit above them can swap which one is meant.
    if index is None:
        near = [i for i in range(args.line - 1 - NEAR, args.line + NEAR) if holds(i)]
        anywhere = [i for i in range(len(lines)) if holds(i)]
        if len(near) == 1:
            index = near[0]
        elif len(near) > 1:
            print(f"ambiguous: {len(near)} lines hold {args.old}", file=sys.stderr)
            sys.exit(2)
        elif len(anywhere) == 1:
            index = anywhere[0]
        elif len(anywhere) > 1:
            print(f"ambiguous: {len(anywhere)} lines hold {args.old}", file=sys.stderr)
            sys.exit(2)
        else:
            print(f"line gone: {args.old}", file=sys.stderr)
            sys.exit(1)

    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + args.new + "\n"
    path.write_text("".join(lines))
    print(f"{path}:{index + 1}")


if __name__ == "__main__":
    main()
