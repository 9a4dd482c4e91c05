#!/usr/bin/env python3
"""RTL line and branch coverage from an lcov file, and the testbench's cover
points from the Verilator coverage data files of the runs."""
import sys

TARGET = 90.0

# Bins of the test plan's cover points, which must be in the data as well as hit
REQUIRED_BINS = (
    "cg_event.cp_mode.validated", "cg_event.cp_mode.self_validation", "cg_event.cp_mode.triggerless",
    "cg_event.cp_lanes.one", "cg_event.cp_lanes.two", "cg_event.cp_lanes.three", "cg_event.cp_lanes.four",
    "cg_event.cp_wrap.window_across_wrap", "cg_event.cp_first_edge.hit_on_first_tick",
    "cg_event.cp_last_edge.hit_on_last_tick", "cg_event.cp_same_tick.same_v_as_previous",
    "cg_event.cp_open_switch.claims_two_epochs", "cg_event.cp_hit_epochs.hits_of_both_epochs",
    "cg_event.cp_full_buffer.double_column", "cg_event.cp_full_buffer.strip_group",
    "cg_event.cp_truncated.truncated",
    "cg_refusal.cp_run_full.table_full", "cg_refusal.cp_run_lost.lost_on_line",
    "cg_refusal.cp_run_no_epoch.no_epoch", "cg_refusal.cp_run_rejected.rejected",
    "cg_counters.cp_switch_refused.refused_switch", "cg_counters.cp_access_refused.refused_access",
    "cg_reject.cp_outcome.taken", "cg_reject.cp_outcome.late", "cg_reject.cp_outcome.unmatched",
    "cg_reject.cp_when.before_ready", "cg_reject.cp_when.taken_after_ready", "cg_reject.cp_when.late_after_ready",
    "cg_reject.cp_runs.rejected_then_own_runs", "cg_reject.cp_two_slots.tag_in_two_slots",
    "cg_hot.cp_boundary.hit_before_boundary", "cg_hot.cp_boundary.hit_on_boundary",
    "cg_hot.cp_boundary.hit_before_restart", "cg_hot.cp_boundary.hit_on_restart",
    "cg_hot.cp_set.hot_set", "cg_hot.cp_discard.hot_discard", "cg_hot.cp_old_epoch.old_epoch_discard",
    "cg_hot.cp_set_wins_clear.clear_left_hot", "cg_hot.cp_access.nonzero_read",
    "cg_hot.cp_access.strip_group_read", "cg_hot.cp_access.strip_group_write",
    "cg_fine.cp_fine_code.zero", "cg_fine.cp_fine_code.fifteen", "cg_fine.cp_crossed.corrected_across_tick",
    "cg_fine.cp_offset_refused.refused_while_locked", "cg_fine.cp_offset_read.bank_0",
    "cg_fine.cp_offset_read.bank_1", "cg_fine.cp_strip_group.offset_read", "cg_fine.cp_strip_group.offset_write",
    "cg_fine.cp_both_bits.read", "cg_fine.cp_both_bits.write", "cg_fine.cp_fine_en_switch.turned_off",
    "cg_fine.cp_fine_en_switch.turned_on",
    "cg_fine.cp_stamp_tick.accepted_in_stamp_tick",
    "cg_fine.cp_stamp_tick.corrected_past_acceptance",
)


def covergroup_bins(paths):
    """Hit count of every covergroup bin, summed over the runs."""
    bins = {}
    for path in paths:
        for raw in open(path, encoding="utf-8", errors="replace"):
            if not raw.startswith("C '"):
                continue
            key, _, count = raw.rstrip("\n").rpartition(" ")
            fields = dict(item.split("\x02", 1) for item in key[3:-1].split("\x01") if "\x02" in item)
            if fields.get("t") != "covergroup" or "cross" in fields:
                continue
            name = fields.get("h", "")
            bins[name] = bins.get(name, 0) + int(count)
    return bins


def report_cover_points(paths):
    bins = covergroup_bins(paths)
    if not bins:
        print("cover points: no covergroup bin in the coverage data")
        return False
    width = max(len(name) for name in bins)
    print()
    print(f"{'cover point bin':{width}} {'hits':>10}")
    for name in sorted(bins):
        print(f"{name:{width}} {bins[name]:>10}")
    missed = [name for name in sorted(bins) if bins[name] == 0]
    print(f"cover points: {len(bins) - len(missed)} of {len(bins)} bins hit"
          + (f", not hit: {' '.join(missed)}" if missed else ""))
    absent = [name for name in REQUIRED_BINS if name not in bins]
    if absent:
        print(f"cover points: not in the coverage data: {' '.join(absent)}")
    return not missed and not absent


def main():
    line_ok = report_lines(sys.argv[1])
    points_ok = report_cover_points(sys.argv[2:])
    return 0 if line_ok and points_ok else 1


def report_lines(info):
    files = {}
    current = None
    for raw in open(info):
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
        return False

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
    return met


if __name__ == "__main__":
    sys.exit(main())
