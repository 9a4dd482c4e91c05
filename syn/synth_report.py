#!/usr/bin/env python3
"""Cells and flops per unit from Yosys stat -json, and the TMR copy check."""

import argparse
import json
import re
import sys
from collections import defaultdict

# Size budget of the 8 + 2 build
BUDGET_MIN = 75000
BUDGET_MAX = 100000
BUDGET_BITS = 28000


def load_stat(path):
    text = open(path, encoding="utf-8").read()
    # stat prints liberty loading messages ahead of the JSON
    return json.loads(text[text.index("{"):])


def unit_name(module):
    return module.lstrip("\\").split("$")[0]


class Design:
    def __init__(self, stat):
        self.modules = {name.lstrip("\\"): data for name, data in stat["modules"].items()}
        self.memo = {}

    def split(self, module):
        """Cells and flops of the module's own cells, and its submodules with counts."""
        cells = 0
        flops = 0
        children = []
        for cell_type, count in self.modules[module]["num_cells_by_type"].items():
            name = cell_type.lstrip("\\")
            if name in self.modules:
                children.append((name, count))
                continue
            cells += count
            if name.startswith("DFF"):
                flops += count
        return cells, flops, children

    def totals(self, module):
        """Cells, flops and area of a module with everything below it."""
        if module in self.memo:
            return self.memo[module]
        cells, flops, children = self.split(module)
        for child, count in children:
            sub_cells, sub_flops, _ = self.totals(child)
            cells += count * sub_cells
            flops += count * sub_flops
        # Yosys already counts the area of submodules in a module's area
        self.memo[module] = (cells, flops, self.modules[module]["area"])
        return self.memo[module]

    def units(self, top):
        """Per unit name: instances, cells, flops, area, for the children of top."""
        rows = defaultdict(lambda: [0, 0, 0, 0.0])
        for child, count in self.split(top)[2]:
            cells, flops, area = self.totals(child)
            row = rows[unit_name(child)]
            row[0] += count
            row[1] += count * cells
            row[2] += count * flops
            row[3] += count * area
        return rows


def print_table(title, rows, total):
    print(title)
    print(f"  {'unit':<22} {'inst':>5} {'cells':>9} {'flops':>8} {'area um2':>10}")
    for name in sorted(rows, key=lambda n: -rows[n][1]):
        inst, cells, flops, area = rows[name]
        print(f"  {name:<22} {inst:>5} {cells:>9} {flops:>8} {area:>10.0f}")
    inst, cells, flops, area = total
    print(f"  {'total':<22} {'':>5} {cells:>9} {flops:>8} {area:>10.0f}")


def tmr_check(netlist):
    """Flops and voted width of every mel_tmr_reg module in a netlist."""
    results = []
    module = None
    for line in open(netlist, encoding="utf-8"):
        start = re.match(r"^module \\?(mel_tmr_reg\S*)", line)
        if start:
            module = start.group(1)
            flops = 0
            width = None
            continue
        if module is None:
            continue
        port = re.match(r"^\s*output (?:\[(\d+):(\d+)\] )?q_o;", line)
        if port:
            width = int(port.group(1)) - int(port.group(2)) + 1 if port.group(1) else 1
        if re.match(r"^\s*DFF\w+ ", line):
            flops += 1
        if line.startswith("endmodule"):
            results.append((module, width, flops))
            module = None
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--small", required=True, help="stat.json of the 8 + 2 top")
    parser.add_argument("--title", default="8 + 2 build (mel_top, NUM_DC 8, NUM_SG 2)")
    parser.add_argument("--budget", action="store_true", help="compare with the 8 + 2 budget")
    parser.add_argument("--small-netlist", required=True)
    parser.add_argument("--full-units", nargs="*", default=[],
                        help="UNIT:stat.json of each unit synthesized alone at full size")
    parser.add_argument("--full-dc", type=int, default=64)
    parser.add_argument("--full-sg", type=int, default=8)
    args = parser.parse_args()
    ok = True

    # 8 + 2 build
    design = Design(load_stat(args.small))
    top = "mel_top"
    rows = design.units(top)
    total = design.totals(top)
    glue = [1, total[0], total[1], total[2]]
    for row in rows.values():
        for index in range(1, 4):
            glue[index] -= row[index]
    rows["mel_top glue"] = glue
    print_table(args.title, rows, (1,) + total)
    if args.budget:
        verdict = "within" if BUDGET_MIN <= total[0] <= BUDGET_MAX else "outside"
        print(f"  budget {BUDGET_MIN} to {BUDGET_MAX} cells: {verdict}")
        print(f"  budget about {BUDGET_BITS} storage bits: {total[1]} flops")
    print()

    # Full size, from the units that grow with the source count and the
    # per-instance figures of the 8 + 2 run
    if args.full_units:
        full_rows = {}
        for item in args.full_units:
            name, path = item.split(":", 1)
            cells, flops, area = Design(load_stat(path)).totals(name)
            full_rows[name] = [1, cells, flops, area]
        instances = {"mel_dc_buffer": args.full_dc, "mel_strip_group": args.full_sg}
        for name, row in rows.items():
            if name in full_rows:
                continue
            count = instances.get(name, row[0])
            full_rows[name] = [count] + [value * count / row[0] for value in row[1:]]
            full_rows[name][1] = round(full_rows[name][1])
            full_rows[name][2] = round(full_rows[name][2])
        full_total = [sum(row[index] for row in full_rows.values()) for index in range(1, 4)]
        print_table(f"Full size (NUM_DC {args.full_dc}, NUM_SG {args.full_sg}), composed per unit",
                    full_rows, (1,) + tuple(full_total))
        print()

    # Triplicated registers
    checks = tmr_check(args.small_netlist)
    if not checks:
        print("TMR: no mel_tmr_reg module in the netlist")
        ok = False
    for module, width, flops in checks:
        if width is None:
            print(f"TMR: {module} has no q_o port in the netlist")
            ok = False
            continue
        state = "ok" if flops == 3 * width else "FAIL"
        print(f"TMR {module}: {width} voted bits, {flops} copy flops (need {3 * width}) {state}")
        ok = ok and flops == 3 * width

    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
