#!/usr/bin/env python3
"""Loss and latency of several load runs taken together, from the latency
files that the testbench writes with +latency_file."""
import argparse
import sys

KEYS = ("loss_limit_ppm", "latency_limit", "expected_hits", "missing_hits", "latencies")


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


# Same rank as the testbench's own percentile
def percentile(ordered, percent):
    index = max((len(ordered) * percent + 99) // 100 - 1, 0)
    return ordered[index]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--min-validations", type=int, required=True)
    parser.add_argument("--min-hits", type=int, required=True)
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    def result(passed, text):
        print(f"{'PASS' if passed else 'FAIL'} {args.name} runs={len(args.files)} {text}")
        return 0 if passed else 1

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
    if loss_limit < 0 or latency_limit < 0:
        return result(False, "a run has no loss or latency limit")

    expected = sum(fields["expected_hits"] for fields, _ in dumps)
    missing = sum(fields["missing_hits"] for fields, _ in dumps)
    latencies = sorted(value for _, values in dumps for value in values)
    if not latencies or expected == 0:
        return result(False, f"nothing measured: {len(latencies)} validations, {expected} hits")

    p99 = percentile(latencies, 99)
    text = (f"loss={missing}/{expected} ({100.0 * missing / expected:.4f}%)"
            f" latency_p50={percentile(latencies, 50)} latency_p99={p99}"
            f" latency_max={latencies[-1]} samples={len(latencies)}")
    if len(latencies) < args.min_validations:
        return result(False, f"fewer than {args.min_validations} validations: {text}")
    if expected < args.min_hits:
        return result(False, f"fewer than {args.min_hits} in-window hits: {text}")
    if missing * 1000000 >= expected * loss_limit:
        return result(False, f"loss not below {loss_limit} ppm: {text}")
    if p99 >= latency_limit:
        return result(False, f"99th-percentile latency not below {latency_limit} cycles: {text}")
    return result(True, text)


if __name__ == "__main__":
    sys.exit(main())
