#!/usr/bin/env python3
"""Synthesize one unit at its layout parameters and list cells per instance."""

import argparse
import os
import re
import subprocess
import sys

from synth_report import Design, load_stat

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CONFIG = os.path.join(ROOT, "syn", "pnr", "config.mk")


class StatError(Exception):
    pass


def layout_setup(unit):
    """Top parameters and source files that the layout config gives the unit."""
    query = "unit-setup: ; @echo '$(VERILOG_TOP_PARAMS)'; echo '$(VERILOG_FILES)'"
    result = subprocess.run(
        ["make", "-s", "--no-print-directory", "-f", CONFIG, f"UNIT={unit}",
         f"PROJECT_ROOT={ROOT}", "--eval", query, "unit-setup"],
        capture_output=True, text=True, check=False)
    lines = result.stdout.splitlines()
    if result.returncode != 0 or len(lines) != 2 or not lines[1].split():
        raise StatError(f"cannot read the setup of {unit} from {CONFIG}: {result.stderr.strip()}")
    return lines[0].strip(), lines[1].split()


def run_yosys(unit, params, files, parent):
    """synth.sh writes the unit's netlist and stat to parent/unit."""
    result = subprocess.run(
        [os.path.join(ROOT, "syn", "synth.sh"), "unit", parent, unit, params] + files,
        stdout=subprocess.DEVNULL, check=False)
    if result.returncode != 0:
        raise StatError(f"synthesis failed, see {os.path.join(parent, unit, 'yosys.log')}")


def load_modules(path):
    try:
        stat = load_stat(path)
        modules = {name.lstrip("\\"): data for name, data in stat["modules"].items()}
        design_cells = stat["design"]["num_cells"]
        for name, data in modules.items():
            for key in ("num_cells", "num_cells_by_type", "area"):
                if key not in data:
                    raise StatError(f"module {name} has no {key} in {path}")
    except (ValueError, KeyError, TypeError) as error:
        raise StatError(f"cannot parse {path}: {error}") from error
    if not modules:
        raise StatError(f"no module in {path}")
    return stat, modules, design_cells


def load_instances(netlist, modules):
    """Instance names of every submodule, per parent module, from the netlist."""
    children = {}
    parent = None
    cell = re.compile(r"^\s+(\\\S+|[\w$]+)\s+(\\\S+|[\w$]+)\s*\($")
    with open(netlist, encoding="utf-8") as text:
        for line in text:
            start = re.match(r"^module\s+(\\\S+|\w+)\s*\(", line)
            if start:
                parent = start.group(1).lstrip("\\")
                children[parent] = []
                continue
            found = cell.match(line) if parent else None
            if found and found.group(1).lstrip("\\") in modules:
                children[parent].append((found.group(2).lstrip("\\"), found.group(1).lstrip("\\")))
    return children


class Unit(Design):
    def __init__(self, stat, children):
        super().__init__(stat)
        self.children = children

    def own(self, module):
        """Cells, flops and area of the module alone."""
        data = self.modules[module]
        cells, flops, children = self.split(module)
        area = data["area"]
        for child, count in children:
            # Yosys counts the area of submodules in the parent's area
            area -= count * self.modules[child]["area"]
        if cells != data["num_cells"]:
            raise StatError(f"{module}: {cells} cells by type, stat gives {data['num_cells']}")
        return cells, flops, area

    def check_instances(self, module):
        """The netlist holds as many submodule instances as stat counts."""
        submodules = sum(count for _, count in self.split(module)[2])
        listed = len(self.children.get(module, []))
        if listed != submodules:
            raise StatError(f"{module}: stat lists {submodules} submodules, the netlist {listed}")

    def rows(self, module, path, depth):
        self.check_instances(module)
        own_cells, own_flops, own_area = self.own(module)
        cells, flops, area = self.totals(module)
        yield (depth, path, module, own_cells, cells, own_flops, flops, own_area, area)
        for instance, child in sorted(self.children.get(module, [])):
            yield from self.rows(child, instance, depth + 1)


def print_table(title, rows):
    print(title)
    header = (f"  {'instance':<34} {'own cells':>9} {'total':>8} {'own flops':>9} {'total':>7}"
              f" {'own um2':>9} {'total':>9}")
    print(header)
    for depth, path, _, own_cells, cells, own_flops, flops, own_area, area in rows:
        name = "  " * depth + path
        print(f"  {name:<34} {own_cells:>9} {cells:>8} {own_flops:>9} {flops:>7}"
              f" {own_area:>9.1f} {area:>9.1f}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("out")
    args = parser.parse_args()
    out = os.path.abspath(os.path.join(args.out, args.unit))

    try:
        params, files = layout_setup(args.unit)
        run_yosys(args.unit, params, files, os.path.abspath(args.out))
        stat, modules, design_cells = load_modules(os.path.join(out, "stat.json"))
        if args.unit not in modules:
            raise StatError(f"{args.unit} is not in the stat of {out}")
        unit = Unit(stat, load_instances(os.path.join(out, "netlist.v"), modules))
        rows = list(unit.rows(args.unit, args.unit, 0))
    except (StatError, OSError) as error:
        print(f"synth-unit {args.unit}: {error}", file=sys.stderr)
        return 1

    if rows[0][4] != design_cells:
        print(f"synth-unit {args.unit}: {rows[0][4]} cells summed, stat gives {design_cells}",
              file=sys.stderr)
        return 1

    title = f"{args.unit} ({params or 'default parameters'}), hierarchy kept, ASAP7 SS"
    print_table(title, rows)
    return 0


if __name__ == "__main__":
    sys.exit(main())
