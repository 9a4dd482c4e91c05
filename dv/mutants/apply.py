#!/usr/bin/env python3
"""Plant one mutant: replace the old text by the new one on its line."""
import argparse
import functools
import re
import subprocess
import sys
from pathlib import Path

NEAR = 40


def git(*args):
    result = subprocess.run(["git", *args], capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else None


@functools.lru_cache(maxsize=None)
def table_at(commit, table):
    return git("show", f"{commit}:{table}") or ""


def row_place(commit, row_id, table):
    """File, line and old text of the row in the table of a commit, or None."""
    for text in table_at(commit, table).splitlines():
        fields = text.split("\t")
        if fields[0] == row_id and len(fields) > 4:
            return fields[1], fields[2], fields[4]
    return None


def placed_at(row_id, table):
    """Newest commit that added the row or changed its file, line or old text."""
    commits = git("log", "--format=%H", "-G", f"^{row_id}\t", "--", table) or ""
    for commit in commits.split():
        place = row_place(commit, row_id, table)
        if place is not None and place != row_place(f"{commit}^", row_id, table):
            return commit
    return None


def moved_line(file, line, row_id, table):
    """Follow the line from the commit that last placed the row to the working tree."""
    placed = placed_at(row_id, table)
    if not placed:
        return None
    diff = git("diff", "-U0", placed, "--", file)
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


class LineError(Exception):
    """The row's line cannot be found: status 1 when gone, 2 when ambiguous."""

    def __init__(self, status, message):
        super().__init__(message)
        self.status = status


def find_line(lines, line, old, row=None, file=None, table="dv/mutants/mutants.tsv"):
    """Index of the row's line in lines, or LineError."""

    def holds(index):
        return 0 <= index < len(lines) and lines[index].strip() == old

    # Where the history puts the line, if the line itself was not edited
    if row and file:
        moved = moved_line(file, line, row, table)
        if moved is not None and holds(moved - 1):
            return moved - 1

    # Otherwise the text must stand on exactly one line near the drawn one,
    # or failing that on exactly one line of the file. Two copies nearby are
    # refused, because an edit above them can swap which one is meant.
    near = [i for i in range(line - 1 - NEAR, line + NEAR) if holds(i)]
    anywhere = [i for i in range(len(lines)) if holds(i)]
    if len(near) == 1:
        return near[0]
    if len(near) > 1:
        raise LineError(2, f"ambiguous: {len(near)} lines hold {old}")
    if len(anywhere) == 1:
        return anywhere[0]
    if len(anywhere) > 1:
        raise LineError(2, f"ambiguous: {len(anywhere)} lines hold {old}")
    raise LineError(1, f"line gone: {old}")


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
    try:
        index = find_line(lines, args.line, args.old, args.row, args.file, args.table)
    except LineError as error:
        print(error, file=sys.stderr)
        sys.exit(error.status)

    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + args.new + "\n"
    path.write_text("".join(lines))
    print(f"{path}:{index + 1}")


if __name__ == "__main__":
    main()
