#!/usr/bin/env python3
"""Loss and latency of several load runs taken together, from the latency
files that the testbench writes with +latency_file and the stimulus beside
each of them."""
import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "tb"))
from mel_crc import crc4  # noqa: E402

KEYS = ("loss_limit_ppm", "latency_limit", "expected_hits", "missing_hits", "latencies")
OP_REG_WRITE = 4
OP_REJECT = 6
OP_DATA = 7
REG_L2_HOLD = 0x06


def read_dump(path):
    fields = {}
    values = []
    with open(path, encoding="utf-8") as dump:
        for number, raw in enumerate(dump, 1):
            parts = raw.split()
            if len(parts) == 2 and parts[0] in KEYS and parts[0] not in fields and not values:
                fields[parts[0]] = int(parts[1])
            elif len(parts) == 1 and len(fields) == len(KEYS):
                values.append(int(parts[0]))
            else:
                raise ValueError(f"line {number} not understood: {raw.strip()!r}")
    if len(fields) != len(KEYS):
        raise ValueError("header incomplete")
    if len(values) != fields["latencies"]:
        raise ValueError(f"{len(values)} latencies, header says {fields['latencies']}")
    return fields, values


# L2_HOLD writes, the VALIDATE count and every REJECT's delay after the last
# VALIDATE of its tag (first bit to first bit), from the good frames of a stimulus
def read_commands(path):
    holds = []
    validates = 0
    delays = []
    last_validate = {}
    write = []
    with open(path, encoding="utf-8") as stimulus:
        for raw in stimulus:
            parts = raw.split()
            if len(parts) != 3 or parts[0] != "F":
                continue
            tick, value = int(parts[1]), int(parts[2], 16)
            if crc4(value >> 4) != value & 0xF:
                write = []
                continue
            payload = (value >> 4) & 0xFF
            if value >> 15:
                validates += 1
                last_validate[payload & 0x3F] = tick
                write = []
                continue
            opcode = (value >> 12) & 7
            if opcode == OP_DATA and write:
                write.append(payload)
                if len(write) == 3:
                    holds.append((write[1] << 8 | write[2]) & 0xFFF)
                    write = []
                continue
            write = [payload] if opcode == OP_REG_WRITE and payload == REG_L2_HOLD else []
            if opcode == OP_REJECT and payload < 64:
                if payload not in last_validate:
                    raise ValueError(f"REJECT of tag {payload} at tick {tick} follows no VALIDATE")
                delays.append(tick - last_validate[payload])
    return holds, validates, delays


# Same rank as the testbench's own percentile
def percentile(ordered, percent):
    index = max((len(ordered) * percent + 99) // 100 - 1, 0)
    return ordered[index]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--runs", type=int, required=True)
    parser.add_argument("--min-validations", type=int, required=True)
    parser.add_argument("--min-hits", type=int, required=True)
    parser.add_argument("files", nargs="*")
    args = parser.parse_args()

    def result(passed, text):
        print(f"{'PASS' if passed else 'FAIL'} {args.name} runs={len(args.files)} {text}")
        return 0 if passed else 1

    # A pool that lost a run would still measure something, so it fails
    if len(args.files) != args.runs:
        return result(False, f"the pool has {args.runs} runs")

    dumps = []
    for path in args.files:
        try:
            dumps.append(read_dump(path))
        except (OSError, ValueError) as error:
            return result(False, f"{path}: {error}")

    # The limits come from the stimulus of every run and must agree
    limits = {(fields["loss_limit_ppm"], fields["latency_limit"]) for fields, _ in dumps}
    if len(limits) != 1:
        return result(False, f"runs disagree on the limits: {sorted(limits)}")
    loss_limit, latency_limit = limits.pop()

    # So must L2_HOLD, read from the stimulus beside each latency file
    holds = set()
    validates = 0
    delays = []
    for path in args.files:
        stimulus = os.path.splitext(path)[0] + ".stim"
        try:
            written, count, run_delays = read_commands(stimulus)
        except (OSError, ValueError) as error:
            return result(False, f"{stimulus}: {error}")
        if len(set(written)) > 1:
            return result(False, f"{stimulus}: L2_HOLD changes during the run: {written}")
        holds.add(written[0] if written else 0)
        validates += count
        delays += run_delays
    if len(holds) != 1:
        return result(False, f"runs disagree on L2_HOLD: {sorted(holds)}")
    hold = holds.pop()

    # The latency target is stated with the hold off, so a run with the hold only reports it
    if loss_limit < 0 or (hold == 0 and latency_limit < 0):
        return result(False, "a run has no loss or latency limit")

    expected = sum(fields["expected_hits"] for fields, _ in dumps)
    missing = sum(fields["missing_hits"] for fields, _ in dumps)
    latencies = sorted(value for _, values in dumps for value in values)
    if not latencies or expected == 0:
        return result(False, f"nothing measured: {len(latencies)} validations, {expected} hits")

    p99 = percentile(latencies, 99)
    inside = sum(delay < hold for delay in delays)
    setting = ""
    if hold or delays:
        setting = f"l2_hold={hold} rejects={len(delays)}/{validates} rejects_in_hold={inside} "
    text = (f"{setting}loss={missing}/{expected} ({100.0 * missing / expected:.4f}%)"
            f" latency_p50={percentile(latencies, 50)} latency_p99={p99}"
            f" latency_max={latencies[-1]} samples={len(latencies)}")
    if len(latencies) < args.min_validations:
        return result(False, f"fewer than {args.min_validations} validations: {text}")
    if expected < args.min_hits:
        return result(False, f"fewer than {args.min_hits} in-window hits: {text}")
    if missing * 1000000 >= expected * loss_limit:
        return result(False, f"loss not below {loss_limit} ppm: {text}")
    if delays and (inside == 0 or inside == len(delays)):
        return result(False, f"REJECTs not both inside and beyond the hold: {text}")
    if latency_limit >= 0 and p99 >= latency_limit:
        return result(False, f"99th-percentile latency not below {latency_limit} cycles: {text}")
    return result(True, text)


if __name__ == "__main__":
    sys.exit(main())
