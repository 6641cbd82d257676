#!/usr/bin/env python3
"""Sequential cell trace comparison"""

import argparse
import collections
import sys


def read_trace(path):
    steps = []
    names = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("step "):
                steps.append(line.split())
            elif line.startswith("outputs "):
                names.append(line.split()[1:])
    return steps, names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("reference")
    parser.add_argument("traces", nargs="+")
    parser.add_argument("--min-compared", type=int, default=100000)
    args = parser.parse_args()

    reference, names = read_trace(args.reference)
    print(f"cells: reference {args.reference}, {len(reference)} steps")
    status = 0
    for path in args.traces:
        trace, _ = read_trace(path)
        compared = 0
        mismatches = []
        per_output = collections.Counter()

        # Compare the outputs the reference knows
        for expected, seen in zip(reference, trace):
            if expected[:4] != seen[:4]:
                mismatches.append(f"step {expected[1]}: inputs {expected[3]}, seen {seen[3]}")
                continue
            for position in range(5, len(expected)):
                group = position - 5
                for bit, (want, got) in enumerate(zip(expected[position], seen[position])):
                    if want not in "01":
                        continue
                    compared += 1
                    if want != got:
                        label = f"{group}.{bit}"
                        if group < len(names) and bit < len(names[group]):
                            label = names[group][bit]
                        per_output[label] += 1
                        mismatches.append(f"step {expected[1]}: {label} expected {want}, seen {got}")

        # Fail on a short trace or a thin comparison
        if len(trace) != len(reference):
            mismatches.append(f"{len(trace)} steps, expected {len(reference)}")
        if compared < args.min_compared:
            mismatches.append(f"only {compared} output bits compared")
        for line in mismatches[:10]:
            print(f"cells: {path}: {line}")
        for label, count in sorted(per_output.items()):
            print(f"cells: {path}: {label} differs in {count} steps")
        if mismatches:
            print(f"FAIL {path}: {len(mismatches)} mismatches in {compared} bits")
            status = 1
        else:
            print(f"PASS {path}: {compared} bits equal to the reference")
    return status


if __name__ == "__main__":
    sys.exit(main())
