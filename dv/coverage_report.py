#!/usr/bin/env python3
"""Line and branch coverage of the RTL files from an lcov file, per file and in total."""
import sys

TARGET = 90.0


def main():
    files = {}
    current = None
    for raw in open(sys.argv[1]):
        line = raw.strip()
        if line.startswith("SF:"):
            current = line[3:]
            files.setdefault(current, {"lines": {}, "branches": {}})
        elif line.startswith("DA:") and current:
            number, count = line[3:].split(",")[:2]
            files[current]["lines"][int(number)] = max(int(count), files[current]["lines"].get(int(number), 0))
        elif line.startswith("BRDA:") and current:
            number, block, branch, count = line[5:].split(",")
            key = (int(number), block, branch)
            hits = 0 if count == "-" else int(count)
            files[current]["branches"][key] = max(hits, files[current]["branches"].get(key, 0))

    rtl = {name: data for name, data in files.items() if "/rtl/" in name or name.startswith("rtl/")}
    if not rtl:
        print("coverage: no RTL file in the coverage data")
        return 1

    total_lines = total_hit = total_branches = total_branch_hit = 0
    print(f"{'file':40} {'lines':>12} {'branches':>12}")
    for name in sorted(rtl):
        lines = rtl[name]["lines"]
        branches = rtl[name]["branches"]
        hit = sum(1 for c in lines.values() if c > 0)
        branch_hit = sum(1 for c in branches.values() if c > 0)
        total_lines += len(lines)
        total_hit += hit
        total_branches += len(branches)
        total_branch_hit += branch_hit
        line_pct = 100.0 * hit / len(lines) if lines else 100.0
        branch_pct = 100.0 * branch_hit / len(branches) if branches else 100.0
        print(f"{name.split('/')[-1]:40} {line_pct:11.1f}% {branch_pct:11.1f}%")

    line_pct = 100.0 * total_hit / total_lines if total_lines else 0.0
    branch_pct = 100.0 * total_branch_hit / total_branches if total_branches else 0.0
    print(f"{'total':40} {line_pct:11.1f}% {branch_pct:11.1f}%")
    met = line_pct >= TARGET and (total_branches == 0 or branch_pct >= TARGET)
    print(f"coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, target {TARGET:.0f}%: "
          f"{'met' if met else 'not met'}")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
