#!/usr/bin/env python3
"""Units to time in a netlist, and the setup table from the sta.tcl reports."""

import argparse
import json
import re
import sys

PATH_COUNT = 5

# Primitives below the top that are timed only as part of it
PRIMITIVES = {"mel_reset_sync"}

UNIT_LINE = re.compile(r"^unit (\S+) module (\S+)$")
WORST_LINE = re.compile(r"^worst (-?\d+\.\d)$")
PATH_LINE = re.compile(r"^path (\d+) (-?\d+\.\d) (\d+) (\S+) (\S+)$")
END_LINE = re.compile(r"^end (\S+)$")


def units(stat_path, top):
    """Print "unit module" for the whole top and for one instance of each unit below it."""
    text = open(stat_path, encoding="utf-8").read()
    modules = json.loads(text[text.index("{"):])["modules"]
    names = {name.lstrip("\\"): data for name, data in modules.items()}
    chosen = {}
    for cell_type in sorted(names[top]["num_cells_by_type"]):
        child = cell_type.lstrip("\\")
        if child in names and child.split("$")[0] not in PRIMITIVES:
            chosen.setdefault(child.split("$")[0], child)
    print(top, top)
    for unit in sorted(chosen):
        print(unit, chosen[unit])
    return 0


def parse(path, build, sections, errors):
    unit = None
    for number, line in enumerate(open(path, encoding="utf-8"), 1):
        line = line.rstrip("\n")
        where = f"{path}:{number}"
        start = UNIT_LINE.match(line)
        worst = WORST_LINE.match(line)
        row = PATH_LINE.match(line)
        end = END_LINE.match(line)
        if start and unit is None:
            unit = {"name": start.group(1), "module": start.group(2), "worst": None,
                    "paths": []}
        elif worst and unit is not None and unit["worst"] is None:
            unit["worst"] = float(worst.group(1))
        elif row and unit is not None:
            rank, slack, depth, begin, finish = row.groups()
            if int(rank) != len(unit["paths"]) + 1:
                errors.append(f"{where}: path {rank} out of order")
            unit["paths"].append((float(slack), int(depth), begin, finish))
        elif end and unit is not None and end.group(1) == unit["name"]:
            sections[(build, unit["name"])] = unit
            unit = None
        else:
            errors.append(f"{where}: unparsed line: {line}")
    if unit is not None:
        errors.append(f"{path}: section of {unit['name']} has no end")


def check(args):
    sections = {}
    errors = []
    for item in args.report:
        build, path = item.split(":", 1)
        try:
            parse(path, build, sections, errors)
        except OSError as error:
            errors.append(f"{path}: {error}")

    expected = []
    for item in args.expect:
        build, path = item.split(":", 1)
        for line in open(path, encoding="utf-8"):
            if line.strip():
                expected.append((build, line.split()[0]))

    print("Setup timing at the slow corner (ASAP7 RVT SS, 3.0 ns, project SDC)")
    print("Data pins only, ideal clock, no wires and no buffering before placement.")
    print(f"  {'build':<8} {'unit':<22} {'worst ps':>9}  five worst paths: slack ps, depth, start -> end")
    for key in expected:
        unit = sections.get(key)
        if unit is None:
            errors.append(f"no timing section for {key[1]} of the {key[0]} build")
            continue
        if unit["worst"] is None:
            errors.append(f"{key[1]} of the {key[0]} build: no worst slack, no constrained path")
            continue
        if len(unit["paths"]) != PATH_COUNT:
            errors.append(f"{key[1]} of the {key[0]} build: {len(unit['paths'])} paths, "
                          f"need {PATH_COUNT}")
        state = "met" if unit["worst"] >= 0 else "VIOLATED"
        print(f"  {key[0]:<8} {key[1]:<22} {unit['worst']:>9.1f}  {state}")
        for slack, depth, begin, finish in unit["paths"]:
            print(f"  {'':<8} {'':<22} {slack:>9.1f}  depth {depth:>3}  {begin} -> {finish}")

    for error in errors:
        print(f"timing: {error}")
    if errors:
        print("timing: FAIL")
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    listing = commands.add_parser("units")
    listing.add_argument("stat")
    listing.add_argument("top")
    table = commands.add_parser("check")
    table.add_argument("--report", nargs="+", required=True, help="BUILD:sta report")
    table.add_argument("--expect", nargs="+", required=True, help="BUILD:unit list")
    args = parser.parse_args()
    if args.command == "units":
        return units(args.stat, args.top)
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
